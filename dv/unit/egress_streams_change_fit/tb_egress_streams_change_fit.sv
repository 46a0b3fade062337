// Egress fit of a class's first frame in the preemptible stream against the next hold time
module tb_egress_streams_change_fit;

  tb_egress_streams #(.CASE(6)) u_tb ();

endmodule
