// Reset timeout of a match stream that kept a vector history
module tb_frer_match_timeout;

  tb_frer #(.MATCH_TIMEOUT(1)) u_tb ();

endmodule
