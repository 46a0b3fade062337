// Gate control with a time step during the acceptance of a change on a port with an oper list
module tb_gate_ctrl_accepted_step;

  tb_gate_ctrl #(.SCENARIO(1)) u_tb ();

endmodule
