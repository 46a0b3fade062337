// Frame cut by a flush whose receive MAC then aborts it for a full receive FIFO
module tb_ingress_flush_abort;

  tb_ingress_link_last #(.SCENARIO(2)) u_tb ();

endmodule
