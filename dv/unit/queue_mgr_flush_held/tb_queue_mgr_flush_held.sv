// Queue manager with a flush that starts while a read-back holds an enqueue
module tb_queue_mgr_flush_held;

  tb_queue_mgr_scenario #(.SCENARIO(1)) u_tb ();

endmodule
