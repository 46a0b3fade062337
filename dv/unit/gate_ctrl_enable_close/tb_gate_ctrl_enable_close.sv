// Gate control with GATE_ENABLE set in mid-entry
module tb_gate_ctrl_enable_close;

  tb_gate_ctrl #(.SCENARIO(4)) u_tb ();

endmodule
