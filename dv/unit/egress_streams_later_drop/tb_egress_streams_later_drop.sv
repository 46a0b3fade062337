// Egress stream change of a class while a later copy of its old stream is dropped by a flush
module tb_egress_streams_later_drop;

  tb_egress_streams #(.CASE(2)) u_tb ();

endmodule
