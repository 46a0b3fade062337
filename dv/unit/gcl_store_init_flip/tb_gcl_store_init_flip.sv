// Gate list store with an upset of its init sequence flag
module tb_gcl_store_init_flip;

  tb_gcl_store #(.SINGLE_FLOP(1)) u_tb ();

endmodule
