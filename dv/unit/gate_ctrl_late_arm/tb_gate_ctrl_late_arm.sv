// Gate control with the change armed late in the cut entry of an extended cycle
module tb_gate_ctrl_late_arm;

  tb_gate_ctrl #(.SCENARIO(7)) u_tb ();

endmodule
