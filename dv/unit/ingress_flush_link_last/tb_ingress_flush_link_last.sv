// Receive link falling with the last word of a frame cut by a flush
module tb_ingress_flush_link_last;

  tb_ingress_link_last #(.SCENARIO(1)) u_tb ();

endmodule
