`timescale 1ps / 1ps
// Port side with frame preemption, both variants side by side
module tb_port_mm;
  import tb_port_mm_pkg::*;

  logic bus_done;
  logic payload_done;
  int   bus_errors;
  int   payload_errors;

  tb_port_mm_env #(
      .XGMII(1'b0)
  ) u_bus (
      .done  (bus_done),
      .errors(bus_errors)
  );

  tb_port_mm_env #(
      .XGMII(1'b1)
  ) u_payload (
      .done  (payload_done),
      .errors(payload_errors)
  );

  initial begin
    wait (bus_done === 1'b1 && payload_done === 1'b1);
    mts_pcap_close_all();
    if (bus_errors == 0 && payload_errors == 0) $display("TEST PASSED");
    else
      $display(
          "TEST FAILED: %0d errors on the bus variant, %0d on the payload variant",
          bus_errors,
          payload_errors
      );
    $finish;
  end
endmodule
