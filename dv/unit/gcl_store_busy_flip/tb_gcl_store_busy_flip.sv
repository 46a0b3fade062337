// Gate list store with upsets of its register response and read tags
module tb_gcl_store_busy_flip;

  tb_gcl_store #(.SINGLE_FLOP(2)) u_tb ();

endmodule
