// Gate control with close times and cut times at the edges of the 16-bit parts of the time
module tb_gate_ctrl_part_edges;

  tb_gate_ctrl #(.SCENARIO(6)) u_tb ();

endmodule
