// Gate control with the edge cases of the hold and the next hold time
module tb_gate_ctrl_hold_edges;

  tb_gate_ctrl #(.SCENARIO(3)) u_tb ();

endmodule
