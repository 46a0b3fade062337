// Gate control with the edge cases of an extended last old cycle
module tb_gate_ctrl_extended_edges;

  tb_gate_ctrl #(.SCENARIO(5)) u_tb ();

endmodule
