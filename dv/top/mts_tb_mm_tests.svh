// Top-level tests of the MAC merge registers, selected by +test=NAME

// Reset values, read-back and refused verify times of every port's MAC merge registers, with the
// ports that the variant lacks reading as zero
task automatic test_mm_regs();
  logic [31:0] data;
  logic [31:0] refused[$] = '{32'd0, 32'(MmVerifyTimeMax + 1), 32'h100, 32'hFFFF_FFFF};
  logic [31:0] control = 32'(1 << MmVerifyDisable) | 32'(3 << MmAddFragSize);

  // Reset values
  for (int port = 0; port < NumPorts; port++) begin
    apb_driver.read(switch_config.port_register(port, PortMmControl), data);
    if (data !== 0) $error("port %0d MM_CTRL %08x at reset, expected 0", port, data);
    apb_driver.read(switch_config.port_register(port, PortMmVerifyTime), data);
    if (data !== MmVerifyTimeReset)
      $error("port %0d MM_VERIFY_TIME %0d at reset, expected %0d", port, data, MmVerifyTimeReset);
    apb_driver.read(switch_config.port_register(port, PortMmClassPreempt), data);
    if (data !== 0) $error("port %0d MM_CLASS_PREEMPT %08x at reset, expected 0", port, data);
    apb_driver.read(switch_config.port_register(port, PortMmStatus), data);
    if (data !== MmVerifyInitial)
      $error("port %0d MM_STATUS %08x at reset, expected INITIAL, inactive, a = 0", port, data);
    for (int offset = CounterMmFirst; offset <= CounterMmLast; offset += 4) begin
      apb_driver.read(RegCounterBase + 16'(port) * RegCounterStride + 16'(offset), data);
      if (data !== 0) $error("port %0d counter +%02x %0d at reset, expected 0", port, offset, data);
    end
  end

  // Read-back, with P_ENABLE clear or verify disabled so that no verify mPacket goes out
  for (int port = 0; port < NumPorts; port++) begin
    logic [15:0] time_register = switch_config.port_register(port, PortMmVerifyTime);
    apb_driver.write(switch_config.port_register(port, PortMmControl), control);
    apb_driver.read(switch_config.port_register(port, PortMmControl), data);
    if (data !== control) $error("port %0d MM_CTRL %08x, expected %08x", port, data, control);
    apb_driver.write(switch_config.port_register(port, PortMmControl),
                     control | 32'(1 << MmPEnable));
    apb_driver.read(switch_config.port_register(port, PortMmControl), data);
    if (data !== (control | 32'(1 << MmPEnable)))
      $error("port %0d MM_CTRL %08x with P_ENABLE", port, data);
    apb_driver.write(switch_config.port_register(port, PortMmControl), 0);

    apb_driver.write(switch_config.port_register(port, PortMmClassPreempt), 32'hFFFF_FF00 | port);
    apb_driver.read(switch_config.port_register(port, PortMmClassPreempt), data);
    if (data !== port) $error("port %0d MM_CLASS_PREEMPT %08x, expected %08x", port, data, port);
    apb_driver.write(switch_config.port_register(port, PortMmClassPreempt), 0);

    for (int index = 0; index < 2; index++) begin
      int value = index == 0 ? MmVerifyTimeMin : MmVerifyTimeMax;
      apb_driver.write(time_register, value);
      apb_driver.read(time_register, data);
      if (data !== value) $error("port %0d MM_VERIFY_TIME %0d, expected %0d", port, data, value);
    end
    foreach (refused[index]) begin
      apb_driver.write(time_register, refused[index], 1);
      apb_driver.read(time_register, data);
      if (data !== MmVerifyTimeMax)
        $error("port %0d MM_VERIFY_TIME %0d after refused %08x", port, data, refused[index]);
    end
    apb_driver.write(time_register, MmVerifyTimeReset);
  end

  // Ports above the variant's last
  for (int port = NumPorts; port < 8; port++) begin
    for (int offset = PortMmControl; offset <= PortMmStatus; offset += 4) begin
      apb_driver.write(switch_config.port_register(port, 16'(offset)), 32'hFFFF_FFFF);
      apb_driver.write(switch_config.port_register(port, 16'(offset)), 0);
      apb_driver.read(switch_config.port_register(port, 16'(offset)), data);
      if (data !== 0) $error("absent port %0d register +%02x reads %08x", port, offset, data);
    end
  end
endtask

task automatic run_mm_test(string name, output bit found);
  found = 1;
  case (name)
    "mm_regs": test_mm_regs();
    default:   found = 0;
  endcase
endtask
