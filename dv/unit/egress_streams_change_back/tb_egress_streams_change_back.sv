// Egress choice of a class's first frame after it moves back to the express stream
module tb_egress_streams_change_back;

  tb_egress_streams #(.CASE(7)) u_tb ();

endmodule
