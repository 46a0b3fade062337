// Gate control with a time step that shows in the first access cycle of a change
module tb_gate_ctrl_first_cycle_step;

  tb_gate_ctrl #(.SCENARIO(2)) u_tb ();

endmodule
