// Stream table with match recovery, read back after its first frame and after a reset timeout
module tb_frer_match_history;

  tb_frer #(.MATCH_HISTORY(1)) u_tb ();

endmodule
