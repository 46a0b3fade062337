// Preemptible floor and express frames of a hold, in both variants
module tb_egress_fit_hold;
  tb_egress_fit #(.SCENARIO("hold")) u_fit ();
endmodule
