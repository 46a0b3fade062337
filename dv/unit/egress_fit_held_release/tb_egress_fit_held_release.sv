// Express frame of a hold whose release comes before it has ended, in both variants
module tb_egress_fit_held_release;
  tb_egress_fit #(.SCENARIO("held_release")) u_fit ();
endmodule
