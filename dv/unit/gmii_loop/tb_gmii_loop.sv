// GMII transmit MAC looped back into the receive MAC
module tb_gmii_loop;
  import mts_pkg::*;
  import mts_mac_pkg::*;

  import "DPI-C" function void ref_clear();
  import "DPI-C" function void ref_push(input int value);
  import "DPI-C" function int unsigned ref_crc();

  localparam int Frames = 300;

  logic clk = 0;
  logic rst_n = 0;
  logic mac_valid = 0;
  logic mac_ready;
  mac_word_t mac_word = '0;
  logic [7:0] gmii_d;
  logic gmii_en;
  logic gmii_er;
  logic fifo_valid;
  mac_rx_word_t rx_mac_word;
  rx_word_t fifo_word;
  mpacket_e sof_kind;
  logic sof_event;

  always #4 clk = ~clk;

  mts_gmii_tx u_tx (
      .tx_clk    (clk),
      .tx_rst_n  (rst_n),
      .mac_valid (mac_valid),
      .mac_ready (mac_ready),
      .mac_word  (mac_word),
      .gmii_txd  (gmii_d),
      .gmii_tx_en(gmii_en),
      .gmii_tx_er(gmii_er)
  );

  mts_gmii_rx u_rx (
      .rx_clk    (clk),
      .rx_rst_n  (rst_n),
      .gmii_rxd  (gmii_d),
      .gmii_rx_dv(gmii_en),
      .gmii_rx_er(gmii_er),
      .link_up   (rst_n),
      .fifo_valid(fifo_valid),
      .fifo_ready(1'b1),
      .fifo_word (rx_mac_word),
      .sof_event (sof_event),
      .sof_kind  (sof_kind)
  );

  assign fifo_word = rx_mac_word.word;

  byte sent[Frames][$];
  bit aborted[Frames];
  int checked = 0;
  int events = 0;
  int errors = 0;
  byte collected[$];

  always @(posedge clk) if (rst_n && sof_event) events++;

  // Received frames: the payload and the FCS that the transmit MAC appended
  always @(posedge clk) begin
    if (rst_n && fifo_valid) begin
      for (int i = 0; i <= int'(fifo_word.bytes_m1); i++)
      collected.push_back(byte'(fifo_word.data[8*i+:8]));
      if (fifo_word.last) begin
        automatic int id = checked++;
        automatic logic [31:0] fcs;
        automatic
        mac_status_e
        expected = aborted[id] ? MacRxError : sent[id].size() + 4 < MinFrameBytes ? MacRunt : MacOk;
        ref_clear();
        foreach (sent[id][i]) ref_push(int'(sent[id][i]) & 8'hff);
        fcs = ref_crc();
        if (fifo_word.status != expected) begin
          $error("frame %0d: status %s, expected %s", id, fifo_word.status.name(), expected.name());
          errors++;
        end
        if (collected.size() != sent[id].size() + 4) begin
          $error("frame %0d: %0d bytes, expected %0d", id, collected.size(), sent[id].size() + 4);
          errors++;
        end else begin
          for (int i = 0; i < sent[id].size(); i++) begin
            if (collected[i] != sent[id][i]) begin
              $error("frame %0d: byte %0d differs", id, i);
              errors++;
              break;
            end
          end
          for (int i = 0; i < 4; i++) begin
            if (!aborted[id] && collected[sent[id].size()+i] != byte'(fcs >> (8 * i))) begin
              $error("frame %0d: FCS byte %0d differs", id, i);
              errors++;
            end
          end
        end
        collected = {};
      end
    end
  end

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1;
    for (int id = 0; id < Frames; id++) begin
      automatic int length = id < 10 ? 56 + id : $urandom_range(60, 1996);
      automatic int words = (length + 7) / 8;
      aborted[id] = $urandom_range(0, 9) == 0;
      for (int i = 0; i < length; i++) sent[id].push_back(byte'($urandom));
      for (int w = 0; w < words; w++) begin
        automatic int bytes = length - 8 * w > 8 ? 8 : length - 8 * w;
        mac_word = '0;
        mac_word.first = w == 0;
        mac_word.last = w == words - 1;
        mac_word.aborted = aborted[id] && w == words - 1;
        mac_word.bytes_m1 = 3'(bytes - 1);
        for (int i = 0; i < bytes; i++) mac_word.data[8*i+:8] = sent[id][8*w+i];
        mac_valid = 1;
        @(posedge clk);
        while (!mac_ready) @(posedge clk);
        @(negedge clk);
        mac_valid = 0;
      end
    end
    while (checked < Frames) @(negedge clk);
    repeat (20) @(negedge clk);
    if (events != Frames) begin
      $error("%0d start events for %0d frames", events, Frames);
      errors++;
    end
    $display("%0d frames looped back, %0d errors", Frames, errors);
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
