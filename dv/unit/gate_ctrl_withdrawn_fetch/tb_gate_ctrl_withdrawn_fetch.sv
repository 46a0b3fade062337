// Gate control with fetches taken away while they wait for the store's grant
module tb_gate_ctrl_withdrawn_fetch;

  tb_gate_ctrl #(.SCENARIO(9)) u_tb ();

endmodule
