// Egress fit of preemptible frames against the next hold time while preemption is active
module tb_egress_streams_hold_time_fit;

  tb_egress_streams #(.CASE(3)) u_tb ();

endmodule
