// Egress discards in a transmit reset with heads of an express and a higher preemptible class
module tb_egress_streams_link_down_order;

  tb_egress_streams #(.CASE(4)) u_tb ();

endmodule
