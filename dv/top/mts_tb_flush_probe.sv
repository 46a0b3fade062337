// Flush sequence state inside the switch core, for tests that time a register write against it
package mts_tb_flush_pkg;
  bit rebuilding;
  int rebuild_address;
  int command_writes;
  bit command_write_busy;
  int starts;
  realtime started_at;
endpackage

// Bound into mts_switch_core, so the instance names resolve in either variant
module mts_tb_flush_probe;
  import mts_tb_flush_pkg::*;

  localparam logic [7:0] CommandOffset = 8'h18;

  logic active_before;

  always @* begin
    rebuilding = u_cell_mgr.u_flush.flush_active && u_cell_mgr.u_flush.seq_active;
    rebuild_address = int'(u_cell_mgr.u_flush.seq_addr);
  end

  // FLUSH_BUSY as a read that starts in the access cycle of a CMD.FLUSH write would return it
  always @(posedge u_csr.clk) begin
    if (u_csr.wr_en && u_csr.global_hit && u_csr.offset == CommandOffset && u_csr.wdata[0]) begin
      command_writes <= command_writes + 1;
      command_write_busy <= u_cell_mgr.flush_active || u_csr.flush_cmd;
    end
  end

  // First cycle of every flush
  always @(posedge u_csr.clk) begin
    active_before <= u_cell_mgr.flush_active;
    if (u_cell_mgr.flush_active === 1'b1 && active_before !== 1'b1) begin
      starts <= starts + 1;
      started_at <= $realtime;
    end
  end
endmodule
