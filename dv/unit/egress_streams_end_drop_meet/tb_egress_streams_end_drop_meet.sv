// Egress with a preemptible frame end in the cycle in which a flush drops a fresh preemptible copy
module tb_egress_streams_end_drop_meet;

  tb_egress_streams #(.CASE(1)) u_tb ();

endmodule
