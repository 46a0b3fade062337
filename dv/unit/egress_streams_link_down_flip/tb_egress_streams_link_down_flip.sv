// Egress discards in a transmit reset when a class changes stream as its heads appear
module tb_egress_streams_link_down_flip;

  tb_egress_streams #(.CASE(5)) u_tb ();

endmodule
