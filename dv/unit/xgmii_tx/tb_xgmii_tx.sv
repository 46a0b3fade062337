// XGMII transmit MAC: start, FCS, terminate in every lane, gap, pull cadence, aborts and mPackets
module tb_xgmii_tx;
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
  logic [63:0] xgmii_txd;
  logic [7:0] xgmii_txc;

  always #3.2 clk = ~clk;

  mts_xgmii_tx u_dut (
      .tx_clk   (clk),
      .tx_rst_n (rst_n),
      .mac_valid(mac_valid),
      .mac_ready(mac_ready),
      .mac_word (mac_word),
      .xgmii_txd(xgmii_txd),
      .xgmii_txc(xgmii_txc)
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

  // Line monitor: lanes in order, a frame from /S/ to /T/
  byte line[$];
  bit line_er;
  bit in_frame = 0;
  int start_cycle;
  int idle_bytes = 100;
  int previous_start = -1;
  int previous_length = 0;
  bit monitor_off = 0;
  int end_lanes[8];

  always @(posedge clk) begin
    if (monitor_off) in_frame = 0;
    for (int i = 0; i < 8 && rst_n && !monitor_off; i++) begin
      automatic logic [7:0] value = xgmii_txd[8*i+:8];
      automatic logic control = xgmii_txc[i];
      if (!in_frame) begin
        if (control && value == 8'hFB) begin
          if (i != 0) begin
            $error("start in lane %0d", i);
            errors++;
          end
          if (idle_bytes < 12) begin
            $error("gap of %0d bytes before frame %0d", idle_bytes, checked);
            errors++;
          end
          in_frame = 1;
          start_cycle = cycle + 1;
          line = {};
          line_er = 0;
        end else if (control && (value == 8'h07 || value == 8'hFD)) begin
          idle_bytes++;
        end else if (!monitor_off) begin
          $error("lane %0d carries %h, control %0d, between frames", i, value, control);
          errors++;
        end
      end else if (control && (value == 8'hFD || value == 8'hFE)) begin
        // An aborted frame ends with /E/ where /T/ would be
        in_frame   = 0;
        idle_bytes = 1;
        line_er    = value == 8'hFE;
        end_lanes[i]++;
        if (!monitor_off && mm_mode) check_mpacket(line, 1);
        else if (!monitor_off) check_line();
      end else if (control) begin
        $error("control %h in lane %0d inside a frame", value, i);
        errors++;
      end else begin
        line.push_back(byte'(value));
      end
    end
  end

  task automatic check_line();
    int id = checked++;
    logic [31:0] fcs;
    logic [31:0] sent;
    int length = line.size() - 7 - 4;
    int expected_cycles;
    expected_cycles = 1 + (length + 4 + 12 + 7) / 8;
    if (id > 0 && frame_b2b[id] && frame_b2b[id-1] &&
        start_cycle - previous_start != previous_length) begin
      $error("frame %0d: starts %0d cycles after the previous one, expected %0d", id,
             start_cycle - previous_start, previous_length);
      errors++;
    end
    previous_start  = start_cycle;
    previous_length = expected_cycles;
    if (start_cycle - frame_pull[id] != 1) begin
      $error("frame %0d: start %0d cycles after the pull", id, start_cycle - frame_pull[id]);
      errors++;
    end
    for (int i = 0; i < 6; i++) begin
      if (line[i] != 8'h55) begin
        $error("frame %0d: preamble byte %0d is %h", id, i, line[i]);
        errors++;
      end
    end
    if (line[6] != 8'hD5) begin
      $error("frame %0d: SFD is %h", id, line[6]);
      errors++;
    end
    if (id == underrun_frame) begin
      if (!line_er || length != 16 - 4) begin
        $error("underrun frame: error %0d, %0d bytes", line_er, length);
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
      if (line[7+i] != frames[id][i]) begin
        $error("frame %0d: byte %0d is %h, expected %h", id, i, line[7+i], frames[id][i]);
        errors++;
        break;
      end
    end
    for (int i = 0; i < length; i++) ref_push(int'(frames[id][i]) & 8'hff);
    fcs = ref_crc();
    for (int i = 0; i < 4; i++) sent[8*i+:8] = line[7+length+i];
    if (frame_abort[id] ? sent != ~fcs : sent != fcs) begin
      $error("frame %0d: FCS %h, zlib %h, abort %0d", id, sent, fcs, frame_abort[id]);
      errors++;
    end
    if (line_er != frame_abort[id]) begin
      $error("frame %0d: error lane %0d, abort %0d", id, line_er, frame_abort[id]);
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
    add_frame(2000, 0);
    fork
      run_source();
      begin
        repeat (100) @(negedge clk);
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
    if (xgmii_txc != 8'hFF || xgmii_txd != {8{8'h07}}) begin
      $error("not idle after reset: %h %h", xgmii_txd, xgmii_txc);
      errors++;
    end
    in_frame = 0;
    monitor_off = 0;
    checked = queued;
    idle_bytes = 100;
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

    for (int i = 0; i < 8; i++) begin
      if (end_lanes[i] == 0) begin
        $error("no frame terminated in lane %0d", i);
        errors++;
      end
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
