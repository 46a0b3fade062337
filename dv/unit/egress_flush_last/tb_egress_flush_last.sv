// Egress flush of a copy whose every word is read but whose last word is still short of the FIFO
module tb_egress_flush_last;

  tb_egress #(.FLUSH_LAST(1'b1)) u_tb ();

endmodule
