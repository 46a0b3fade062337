// Gate list store with an upset of its register access flag
module tb_gcl_store_busy_flip;

  tb_gcl_store #(.SINGLE_FLOP(2)) u_tb ();

endmodule
