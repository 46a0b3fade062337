// Queue manager with head upsets in the cycle of a take and read-backs of every port at once
module tb_queue_mgr_take_cycle;

  tb_queue_mgr_scenario #(.SCENARIO(3)) u_tb ();

endmodule
