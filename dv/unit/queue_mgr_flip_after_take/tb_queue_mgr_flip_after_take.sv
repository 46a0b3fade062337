// Queue manager with ring flips before and after the read-back of a taken head from the enqueue
module tb_queue_mgr_flip_after_take;

  tb_queue_mgr_scenario #(.SCENARIO(2)) u_tb ();

endmodule
