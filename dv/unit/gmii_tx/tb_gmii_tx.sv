// GMII transmit MAC: preamble, FCS, gap, pull cadence, aborts and mPackets
module tb_gmii_tx;
  import mts_pkg::*;
  import mts_mac_pkg::*;

  import "DPI-C" function void ref_clear();
  import "DPI-C" function void ref_push(input int value);
  import "DPI-C" function int unsigned ref_crc();

  localparam int MaxFrames = 2048;

  logic clk = 0;
  logic rst_n = 0;
  logic mac_valid = 0;
  logic mac_ready;
  mac_word_t mac_word = '0;
  logic [7:0] gmii_txd;
  logic gmii_tx_en;
  logic gmii_tx_er;

  always #4 clk = ~clk;

  mts_gmii_tx u_dut (
      .tx_clk    (clk),
      .tx_rst_n  (rst_n),
      .mac_valid (mac_valid),
      .mac_ready (mac_ready),
      .mac_word  (mac_word),
      .gmii_txd  (gmii_txd),
      .gmii_tx_en(gmii_tx_en),
      .gmii_tx_er(gmii_tx_er)
  );

  byte frames[MaxFrames][$];
  bit frame_abort[MaxFrames];
  bit frame_b2b[MaxFrames];
  int frame_pull[MaxFrames];
  int queued = 0;
  int pulled = 0;
  int checked = 0;
  int errors = 0;
  int cycle = 0;
  bit back_to_back = 0;
  int underrun_frame = -1;

  always @(posedge clk) cycle <= cycle + 1;

  `include "tb_mpackets.svh"

  // Source: one frame after the other, words ready whenever the MAC pulls
  task automatic add_frame(input int length, input bit abort);
    frames[queued] = {};
    for (int i = 0; i < length; i++) frames[queued].push_back(byte'($urandom));
    frame_abort[queued] = abort;
    frame_b2b[queued]   = back_to_back;
    queued++;
  endtask

  task automatic run_source();
    while (pulled < queued) begin
      int id = pulled;
      int words = (frames[id].size() + 7) / 8;
      if (!back_to_back) repeat ($urandom_range(0, 30)) @(negedge clk);
      for (int w = 0; w < words; w++) begin
        int bytes = frames[id].size() - 8 * w;
        if (bytes > 8) bytes = 8;
        if (id == underrun_frame && w == 2) begin
          // Leave the MAC without its word once, then drop the rest of the frame
          @(negedge clk);
          while (!mac_ready) @(negedge clk);
          mac_valid = 0;
          @(negedge clk);
          break;
        end
        mac_valid = 1;
        mac_word = '0;
        mac_word.first = w == 0;
        mac_word.last = w == words - 1;
        mac_word.aborted = frame_abort[id] && w == words - 1;
        mac_word.bytes_m1 = 3'(bytes - 1);
        for (int i = 0; i < bytes; i++) mac_word.data[8*i+:8] = frames[id][8*w+i];
        @(posedge clk);
        while (!mac_ready) @(posedge clk);
        if (w == 0) frame_pull[id] = cycle + 1;
        @(negedge clk);
        mac_valid = 0;
      end
      pulled++;
    end
  endtask

  // Line monitor
  byte line[$];
  bit line_er;
  bit line_er_early;
  int start_cycle;
  int last_end = -100;
  int previous_start = -1;
  int previous_length = 0;
  bit monitor_off = 0;

  always @(posedge clk) begin
    if (gmii_tx_en) begin
      if (line.size() == 0) start_cycle = cycle + 1;
      line.push_back(byte'(gmii_txd));
      line_er_early |= line_er;
      line_er = gmii_tx_er;
    end else if (line.size() != 0) begin
      if (!monitor_off && mm_mode) check_gap_mpacket();
      else if (!monitor_off) check_line();
      last_end = cycle;
      line = {};
      line_er = 0;
      line_er_early = 0;
    end
  end

  task automatic check_gap_mpacket();
    if (start_cycle - last_end <= 12) begin
      $error("mPacket %0d: gap of %0d bytes", mp_checked, start_cycle - last_end - 1);
      errors++;
    end
    if (line_er) begin
      $error("mPacket %0d: tx_er", mp_checked);
      errors++;
    end
    check_mpacket(line, 0);
  endtask

  task automatic check_line();
    int id = checked++;
    logic [31:0] fcs;
    logic [31:0] sent;
    int length = line.size() - 8 - 4;
    if (start_cycle - last_end <= 12) begin
      $error("frame %0d: gap of %0d bytes", id, start_cycle - last_end - 1);
      errors++;
    end
    if (id > 0 && frame_b2b[id] && frame_b2b[id-1] && start_cycle - previous_start != previous_length + 20) begin
      $error("frame %0d: starts %0d cycles after the previous one, expected %0d", id,
             start_cycle - previous_start, previous_length + 20);
      errors++;
    end
    previous_start  = start_cycle;
    previous_length = length + 4;
    if (start_cycle - frame_pull[id] != 1) begin
      $error("frame %0d: preamble %0d cycles after the pull", id, start_cycle - frame_pull[id]);
      errors++;
    end
    for (int i = 0; i < 7; i++) begin
      if (line[i] != 8'h55) begin
        $error("frame %0d: preamble byte %0d is %h", id, i, line[i]);
        errors++;
      end
    end
    if (line[7] != 8'hD5) begin
      $error("frame %0d: SFD is %h", id, line[7]);
      errors++;
    end
    if (id == underrun_frame) begin
      if (!line_er || line_er_early || length != 16) begin
        $error("underrun frame: tx_er %0d, %0d bytes", line_er, length);
        errors++;
      end
      return;
    end
    if (length != frames[id].size()) begin
      $error("frame %0d: %0d bytes, expected %0d", id, length, frames[id].size());
      errors++;
      return;
    end
    ref_clear();
    for (int i = 0; i < length; i++) begin
      ref_push(int'(line[8+i]) & 8'hff);
      if (line[8+i] != frames[id][i]) begin
        $error("frame %0d: byte %0d is %h, expected %h", id, i, line[8+i], frames[id][i]);
        errors++;
        break;
      end
    end
    fcs = ref_crc();
    for (int i = 0; i < 4; i++) sent[8*i+:8] = line[8+length+i];
    if (frame_abort[id] ? sent != ~fcs : sent != fcs) begin
      $error("frame %0d: FCS %h, zlib %h, abort %0d", id, sent, fcs, frame_abort[id]);
      errors++;
    end
    if (line_er != frame_abort[id] || line_er_early) begin
      $error("frame %0d: tx_er %0d on the last byte, %0d before, abort %0d", id, line_er,
             line_er_early, frame_abort[id]);
      errors++;
    end
  endtask

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1;

    // Every length of the first words, then the limits
    for (int n = 1; n <= 40; n++) add_frame(n, 0);
    add_frame(60, 0);
    add_frame(2002, 0);
    for (int n = 0; n < 200; n++) add_frame($urandom_range(60, 1600), $urandom_range(0, 7) == 0);
    run_source();

    // Back to back: a frame every length + 20 cycles
    back_to_back = 1;
    for (int n = 0; n < 100; n++) add_frame($urandom_range(60, 300), $urandom_range(0, 7) == 0);
    run_source();
    back_to_back   = 0;

    // A word missing when due
    underrun_frame = queued;
    add_frame(200, 0);
    add_frame(100, 0);
    run_source();
    repeat (40) @(negedge clk);

    // Reset in mid-frame, then a frame right after
    add_frame(500, 0);
    fork
      run_source();
      begin
        repeat (200) @(negedge clk);
        monitor_off = 1;
        rst_n = 0;
        @(negedge clk);
        rst_n = 1;
      end
    join_any
    disable fork;
    mac_valid = 0;
    pulled = queued;
    repeat (2) @(negedge clk);
    if (gmii_tx_en) begin
      $error("transmit enable after reset");
      errors++;
    end
    monitor_off = 0;
    checked = queued;
    last_end = cycle - 20;
    add_frame(64, 0);
    run_source();
    repeat (100) @(negedge clk);

    // MAC merge: SMDs, fragment counts, mCRC and the preemptible CRC across express frames
    mm_mode = 1;
    add_mm_traffic(150);
    run_mm_source();
    repeat (100) @(negedge clk);
    if (mp_checked != mp_queued) begin
      $error("%0d mPackets queued, %0d seen on the line", mp_queued, mp_checked);
      errors++;
    end

    if (checked != queued) begin
      $error("%0d frames queued, %0d seen on the line", queued, checked);
      errors++;
    end
    $display("%0d frames, %0d mPackets, %0d errors", queued, mp_checked, errors);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (1_000_000) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
