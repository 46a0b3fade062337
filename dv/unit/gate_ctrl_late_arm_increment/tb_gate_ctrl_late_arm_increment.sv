// Gate control with the change armed late in an extended cycle, at increments above the reset one
module tb_gate_ctrl_late_arm_increment;

  tb_gate_ctrl #(.SCENARIO(8)) u_tb ();

endmodule
