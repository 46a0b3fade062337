`timescale 1ps / 1ps
// Commit probe bound into every transmit editor: pairs each commit event with its frame's
// commit sequence from the metadata word the editor took
module tb_port_mm_probe
  import mts_pkg::*;
#(
    parameter bit XGMII = 1'b0
) (
    input logic     tx_clk,
    input logic     tx_rst_n,
    input logic     commit_event,
    input logic     fifo_valid,
    input logic     fifo_ready,
    input tx_word_t fifo_word
);
  int seqs[$];
  realtime times[$];

  always @(posedge tx_clk) begin
    if (tx_rst_n !== 1'b1) begin
      seqs.delete();
      times.delete();
    end else begin
      if (fifo_valid && fifo_ready && fifo_word.meta) begin
        tx_meta_t meta;
        meta = tx_meta_t'(fifo_word.data);
        seqs.push_back(int'(meta.commit_seq));
      end
      if (commit_event) times.push_back($realtime);
      while (seqs.size() != 0 && times.size() != 0)
      tb_port_mm_pkg::commit_seen(int'(XGMII), seqs.pop_front(), times.pop_front());
    end
  end
endmodule

bind mts_tx_editor tb_port_mm_probe #(
    .XGMII(XGMII)
) u_port_mm_probe (
    .tx_clk      (tx_clk),
    .tx_rst_n    (tx_rst_n),
    .commit_event(commit_event),
    .fifo_valid  (fifo_valid),
    .fifo_ready  (fifo_ready),
    .fifo_word   (fifo_word)
);
