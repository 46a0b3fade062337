// Receive MACs of both variants into the MAC merge receive side, driven from the line
module mm_rx_line #(
    // 0 minimum gap, 1 oversize, 2 receive error with a good mCRC, 3 P_ENABLE cleared, 4 new start
    // while assembling
    parameter int SCENARIO = 0
);
  import mts_pkg::*;
  import mts_mac_pkg::*;

  import "DPI-C" function void ref_clear();
  import "DPI-C" function void ref_push(input int value);
  import "DPI-C" function int unsigned ref_crc();

  // Both FIFOs are always ready, so only the MAC merge path itself can hold the MAC back
  localparam int Gmii = 0;
  localparam int Xgmii = 1;

  logic [1:0] clk = '0;
  logic rst_n = 0;
  logic [1:0] p_enable = '0;

  always #4 clk[Gmii] = ~clk[Gmii];
  always #3.2 clk[Xgmii] = ~clk[Xgmii];

  // Line inputs
  logic [7:0] gmii_rxd = '0;
  logic gmii_rx_dv = 0;
  logic gmii_rx_er = 0;
  logic [63:0] xgmii_rxd = {8{8'h07}};
  logic [7:0] xgmii_rxc = 8'hFF;

  // MAC to MAC merge
  logic [1:0] mac_valid;
  logic [1:0] mac_ready;
  mac_rx_word_t mac_word[2];
  logic [1:0] mac_event;
  mpacket_e mac_kind[2];

  // MAC merge outputs
  logic [1:0] express_valid;
  rx_word_t express_word[2];
  logic [1:0] express_event;
  logic [1:0] pre_valid;
  rx_word_t pre_word[2];
  logic [1:0] pre_event;
  logic [1:0] verify_seen;
  logic [1:0] respond_seen;
  logic [1:0] frag_rx;
  logic [1:0] assembly_ok;
  logic [1:0] assembly_error;
  logic [1:0] smd_error;

  mts_gmii_rx u_gmii (
      .rx_clk    (clk[Gmii]),
      .rx_rst_n  (rst_n),
      .gmii_rxd  (gmii_rxd),
      .gmii_rx_dv(gmii_rx_dv),
      .gmii_rx_er(gmii_rx_er),
      .link_up   (1'b1),
      .fifo_valid(mac_valid[Gmii]),
      .fifo_ready(mac_ready[Gmii]),
      .fifo_word (mac_word[Gmii]),
      .sof_event (mac_event[Gmii]),
      .sof_kind  (mac_kind[Gmii])
  );

  /* verilator lint_off UNUSEDSIGNAL */
  logic xgmii_lane4;
  /* verilator lint_on UNUSEDSIGNAL */

  mts_xgmii_rx u_xgmii (
      .rx_clk    (clk[Xgmii]),
      .rx_rst_n  (rst_n),
      .xgmii_rxd (xgmii_rxd),
      .xgmii_rxc (xgmii_rxc),
      .link_up   (1'b1),
      .fifo_valid(mac_valid[Xgmii]),
      .fifo_ready(mac_ready[Xgmii]),
      .fifo_word (mac_word[Xgmii]),
      .sof_event (mac_event[Xgmii]),
      .sof_lane4 (xgmii_lane4),
      .sof_kind  (mac_kind[Xgmii])
  );

  for (genvar c = 0; c < 2; c++) begin : gen_merge
    mts_mm_rx u_mm_rx (
        .rx_clk        (clk[c]),
        .rx_rst_n      (rst_n),
        .link_up       (1'b1),
        .p_enable      (p_enable[c]),
        .mac_valid     (mac_valid[c]),
        .mac_ready     (mac_ready[c]),
        .mac_word      (mac_word[c]),
        .mac_event     (mac_event[c]),
        .mac_event_kind(mac_kind[c]),
        .express_valid (express_valid[c]),
        .express_ready (1'b1),
        .express_word  (express_word[c]),
        .express_event (express_event[c]),
        .pre_valid     (pre_valid[c]),
        .pre_ready     (1'b1),
        .pre_word      (pre_word[c]),
        .pre_event     (pre_event[c]),
        .verify_seen   (verify_seen[c]),
        .respond_seen  (respond_seen[c]),
        .frag_rx       (frag_rx[c]),
        .assembly_ok   (assembly_ok[c]),
        .assembly_error(assembly_error[c]),
        .smd_error     (smd_error[c])
    );
  end

  // Frames as the streams deliver them, and as the spec expects them
  class rx_frame;
    byte octets[$];
    mac_status_e status;
    bit check_octets;
  endclass

  typedef struct {
    int express_events;
    int pre_events;
    int frag_rx;
    int assembly_ok;
    int assembly_error;
    int smd_error;
    int verify;
  } counts_t;

  rx_frame pre_seen[2][$];
  rx_frame express_seen[2][$];
  rx_frame pre_expected[2][$];
  rx_frame express_expected[2][$];
  counts_t seen[2];
  counts_t expected[2];
  int errors = 0;

  for (genvar c = 0; c < 2; c++) begin : gen_collect
    byte pre_octets[$];
    byte express_octets[$];

    always @(posedge clk[c]) begin
      if (rst_n) begin
        if (express_event[c]) seen[c].express_events++;
        if (pre_event[c]) seen[c].pre_events++;
        if (frag_rx[c]) seen[c].frag_rx++;
        if (assembly_ok[c]) seen[c].assembly_ok++;
        if (assembly_error[c]) seen[c].assembly_error++;
        if (smd_error[c]) seen[c].smd_error++;
        if (verify_seen[c]) seen[c].verify++;

        if (pre_valid[c]) begin
          if (!pre_word[c].empty)
            for (int i = 0; i <= int'(pre_word[c].bytes_m1); i++)
            pre_octets.push_back(byte'(pre_word[c].data[8*i+:8]));
          if (pre_word[c].last) begin
            automatic rx_frame frame = new();
            frame.octets = pre_octets;
            frame.status = pre_word[c].status;
            pre_seen[c].push_back(frame);
            pre_octets = {};
          end
        end

        if (express_valid[c]) begin
          if (!express_word[c].empty)
            for (int i = 0; i <= int'(express_word[c].bytes_m1); i++)
            express_octets.push_back(byte'(express_word[c].data[8*i+:8]));
          if (express_word[c].last) begin
            automatic rx_frame frame = new();
            frame.octets = express_octets;
            frame.status = express_word[c].status;
            express_seen[c].push_back(frame);
            express_octets = {};
          end
        end
      end
    end
  end

  // GMII line: one entry per cycle as {rx_er, rx_dv, rxd}
  int gmii_line[$];

  always @(negedge clk[Gmii]) begin
    if (gmii_line.size() != 0) begin
      automatic int value = gmii_line.pop_front();
      gmii_rx_er = value[9];
      gmii_rx_dv = value[8];
      gmii_rxd   = value[7:0];
    end else begin
      gmii_rx_er = 0;
      gmii_rx_dv = 0;
      gmii_rxd   = '0;
    end
  end

  // XGMII line: one entry per lane, bit 8 the control bit. The driver takes eight lanes a cycle
  // and pads with idles when the queue runs dry, so the queue head is always lane 0.
  int xgmii_line[$];
  int since_end = 1 << 20;

  always @(negedge clk[Xgmii]) begin
    for (int i = 0; i < 8; i++) begin
      if (xgmii_line.size() != 0) begin
        automatic int value = xgmii_line.pop_front();
        xgmii_rxc[i] = value[8];
        xgmii_rxd[8*i+:8] = value[7:0];
      end else begin
        xgmii_rxc[i] = 1;
        xgmii_rxd[8*i+:8] = 8'h07;
      end
    end
  end

  // mPacket builders
  function automatic logic [31:0] crc_of(input byte octets[$]);
    ref_clear();
    foreach (octets[i]) ref_push(int'(octets[i]) & 8'hff);
    return ref_crc();
  endfunction

  function automatic void append_crc(inout byte octets[$], input logic [31:0] crc);
    for (int i = 0; i < 4; i++) octets.push_back(byte'(crc >> (8 * i)));
  endfunction

  function automatic void random_octets(inout byte octets[$], input int count);
    repeat (count) octets.push_back(byte'($urandom));
  endfunction

  // Frame of length octets with its FCS
  function automatic void whole_frame(output byte frame[$], input int length);
    frame = {};
    random_octets(frame, length - 4);
    append_crc(frame, crc_of(frame));
  endfunction

  // GMII mPacket: gap idle cycles, the preamble octets, then the payload. rx_er is high on
  // payload octet error_at.
  task automatic gmii_send(input byte preamble[$], input byte payload[$], input int gap,
                           input int error_at = -1);
    repeat (gap) gmii_line.push_back(0);
    foreach (preamble[i]) gmii_line.push_back('h100 | (int'(preamble[i]) & 8'hff));
    foreach (payload[i])
      gmii_line.push_back((i == error_at ? 'h200 : 0) | 'h100 | (int'(payload[i]) & 8'hff));
  endtask

  // XGMII mPacket: /S/ at the first lane 0 or 4 that leaves at least gap lanes after the last
  // /T/ (the /T/ counted), five 0x55, the two delimiter octets, the payload and /T/. Payload
  // octet error_at is replaced by /E/.
  task automatic xgmii_send(input int octet7, input int octet8, input byte payload[$],
                            input int gap, input bit lane4_first = 0, input int error_at = -1);
    if (xgmii_line.size() == 0) since_end = 1 << 20;
    if (xgmii_line.size() == 0 && lane4_first) repeat (4) xgmii_line.push_back('h107);
    while (since_end < gap || xgmii_line.size() % 4 != 0) begin
      xgmii_line.push_back('h107);
      since_end++;
    end
    xgmii_line.push_back('h1FB);
    repeat (5) xgmii_line.push_back('h055);
    xgmii_line.push_back(octet7);
    xgmii_line.push_back(octet8);
    foreach (payload[i]) xgmii_line.push_back(i == error_at ? 'h1FE : int'(payload[i]) & 8'hff);
    xgmii_line.push_back('h1FD);
    since_end = 1;
  endtask

  // One mPacket on the line of chain c: kind, frame count, fragment count
  task automatic send(input int c, input mpacket_e kind, input int frame_count, input int frag,
                      input byte payload[$], input int gap, input bit lane4_first = 0,
                      input int error_at = -1);
    byte preamble[$];
    int  octet7;
    int  octet8;
    unique case (kind)
      MpExpress: octet8 = SmdExpress;
      MpStart:   octet8 = SmdStart[frame_count];
      MpVerify:  octet8 = SmdVerify;
      MpRespond: octet8 = SmdRespond;
      default:   octet8 = 0;
    endcase
    octet7 = PreambleOctet;
    if (kind == MpContinue) begin
      octet7 = SmdContinue[frame_count];
      octet8 = FragCount[frag];
    end
    if (c == Gmii) begin
      repeat (6) preamble.push_back(byte'(PreambleOctet));
      preamble.push_back(byte'(octet7));
      preamble.push_back(byte'(octet8));
      gmii_send(preamble, payload, gap, error_at);
    end else begin
      xgmii_send(octet7, octet8, payload, gap, lane4_first, error_at);
    end
  endtask

  function automatic void expect_pre(input int c, input byte octets[$], input mac_status_e status,
                                     input bit check_octets = 1);
    rx_frame frame = new();
    frame.octets = octets;
    frame.status = status;
    frame.check_octets = check_octets;
    pre_expected[c].push_back(frame);
  endfunction

  function automatic void expect_express(input int c, input byte octets[$]);
    rx_frame frame = new();
    frame.octets = octets;
    frame.status = MacOk;
    frame.check_octets = 1;
    express_expected[c].push_back(frame);
  endfunction

  // Compare both streams and the counters once the lines are quiet
  task automatic settle_and_check(input string name);
    wait (gmii_line.size() == 0 && xgmii_line.size() == 0);
    repeat (200) @(posedge clk[Gmii]);
    for (int c = 0; c < 2; c++) begin
      string variant;
      variant = c == Gmii ? "GMII" : "XGMII";
      if (pre_seen[c].size() != pre_expected[c].size()) begin
        $error("%s %s: %0d preemptible frames, expected %0d", name, variant, pre_seen[c].size(),
               pre_expected[c].size());
        errors++;
      end
      for (int i = 0; i < pre_seen[c].size() && i < pre_expected[c].size(); i++) begin
        if (pre_seen[c][i].status != pre_expected[c][i].status || (pre_expected[c][i].check_octets
            && pre_seen[c][i].octets != pre_expected[c][i].octets)) begin
          $error("%s %s: preemptible frame %0d is %s with %0d octets, expected %s with %0d", name,
                 variant, i, pre_seen[c][i].status.name(), pre_seen[c][i].octets.size(),
                 pre_expected[c][i].status.name(), pre_expected[c][i].octets.size());
          errors++;
        end
      end
      if (express_seen[c].size() != express_expected[c].size()) begin
        $error("%s %s: %0d express frames, expected %0d", name, variant, express_seen[c].size(),
               express_expected[c].size());
        errors++;
      end
      for (int i = 0; i < express_seen[c].size() && i < express_expected[c].size(); i++) begin
        if (express_seen[c][i].status != MacOk ||
            express_seen[c][i].octets != express_expected[c][i].octets) begin
          $error("%s %s: express frame %0d is %s with %0d octets", name, variant, i,
                 express_seen[c][i].status.name(), express_seen[c][i].octets.size());
          errors++;
        end
      end
      if (seen[c] != expected[c]) begin
        $error("%s %s: counts %p, expected %p", name, variant, seen[c], expected[c]);
        errors++;
      end
      pre_seen[c] = {};
      express_seen[c] = {};
      pre_expected[c] = {};
      express_expected[c] = {};
      seen[c] = '{default: 0};
      expected[c] = '{default: 0};
    end
  endtask

  // Back-to-back express frames at the minimum gap, as in release 1.0
  task automatic express_gap(input int c, input int frames, input int length,
                             input bit lane4_first);
    for (int n = 0; n < frames; n++) begin
      byte frame[$];
      whole_frame(frame, length);
      send(c, MpExpress, 0, 0, frame, c == Gmii ? 8 : 5, lane4_first);
      expect_express(c, frame);
      expected[c].express_events++;
    end
  endtask

  // Back-to-back whole preemptible frames at the minimum gap (8 octets on GMII, 5 lanes on
  // XGMII, which puts the next /S/ in the lane the frame before started in)
  task automatic minimum_gap(input int c, input int frames, input int length,
                             input bit lane4_first);
    for (int n = 0; n < frames; n++) begin
      byte frame[$];
      whole_frame(frame, length);
      send(c, MpStart, n % 4, 0, frame, c == Gmii ? 8 : 5, lane4_first);
      expect_pre(c, frame, MacOk);
      expected[c].pre_events++;
    end
  endtask

  // Preemptible frame as an initial fragment of first octets and a final continuation
  task automatic two_fragments(input int c, input byte frame[$], input int first,
                               output byte initial_fragment[$], output byte final_fragment[$]);
    initial_fragment = frame[0:first-1];
    append_crc(initial_fragment, crc_of(initial_fragment) ^ 32'hFFFF_0000);
    final_fragment = frame[first:$];
  endtask

  // Verify mPacket: 60 zero octets and their mCRC
  function automatic void verify_octets(output byte octets[$]);
    octets = {};
    repeat (VerifyDataBytes) octets.push_back(8'h00);
    append_crc(octets, crc_of(octets) ^ 32'hFFFF_0000);
  endfunction

  initial begin
    for (int c = 0; c < 2; c++) begin
      seen[c] = '{default: 0};
      expected[c] = '{default: 0};
    end
    repeat (4) @(posedge clk[Gmii]);
    rst_n = 1;
    p_enable = '1;
    repeat (20) @(posedge clk[Gmii]);

    unique case (SCENARIO)
      0: begin
        // Every frame is received whole at the minimum gap. 65 to 67 octets take ten XGMII
        // cycles on the line, and the mPackets start in lane 0, or all in lane 4. Express frames
        // first, as release 1.0 receives them.
        express_gap(Gmii, 24, 64, 0);
        express_gap(Xgmii, 24, 65, 0);
        express_gap(Xgmii, 24, 67, 1);
        settle_and_check("express frames at the minimum gap");
        minimum_gap(Gmii, 24, 64, 0);
        minimum_gap(Xgmii, 24, 65, 0);
        settle_and_check("minimum gap, lane 0");
        minimum_gap(Gmii, 24, 67, 0);
        minimum_gap(Xgmii, 24, 67, 1);
        settle_and_check("minimum gap, lane 4");
      end

      1: begin
        // A 2,100-octet preemptible frame with a good FCS, whole and in two fragments. Both are
        // cut as oversize, and neither ends with a bad mCRC or FCS, so neither is an assembly
        // error, and the cut one is no assembly OK either.
        for (int c = 0; c < 2; c++) begin
          byte frame[$];
          byte initial_fragment[$];
          byte final_fragment[$];
          whole_frame(frame, 2100);
          send(c, MpStart, 0, 0, frame, 12);
          expect_pre(c, frame[0:MaxRxFrameBytes], MacOversize);
          whole_frame(frame, 2100);
          two_fragments(c, frame, 1000, initial_fragment, final_fragment);
          send(c, MpStart, 1, 0, initial_fragment, 12);
          send(c, MpContinue, 1, 0, final_fragment, 12);
          expect_pre(c, frame[0:MaxRxFrameBytes], MacOversize);
          whole_frame(frame, 100);
          send(c, MpStart, 2, 0, frame, 12);
          expect_pre(c, frame, MacOk);
          expected[c].pre_events = 3;
          expected[c].frag_rx = 1;
        end
        settle_and_check("oversize");
      end

      2: begin
        // A receive error in an initial fragment whose mCRC is good ends the frame as a receive
        // error. The fragment ends with a good mCRC, so it is no assembly error, and the
        // continuation behind it finds no frame under assembly (SMD error).
        for (int c = 0; c < 2; c++) begin
          byte frame[$];
          byte initial_fragment[$];
          byte final_fragment[$];
          whole_frame(frame, 200);
          if (c == Xgmii) frame[50] = byte'(8'hFE);
          two_fragments(c, frame, 100, initial_fragment, final_fragment);
          send(c, MpStart, 0, 0, initial_fragment, 12, 0, 50);
          send(c, MpContinue, 0, 0, final_fragment, 12);
          expect_pre(c, {}, MacRxError, 0);
          expected[c].pre_events = 1;
          expected[c].smd_error  = 1;
        end
        settle_and_check("receive error with a good mCRC");
      end

      3: begin
        // P_ENABLE clears in the receive domain right after the SMD-C of the final fragment, so
        // the fragment is judged with P_ENABLE set and a fragment of the frame is being
        // received. The frame is reassembled whole.
        for (int c = 0; c < 2; c++) begin
          byte frame[$];
          byte initial_fragment[$];
          byte final_fragment[$];
          p_enable[c] = 1;
          whole_frame(frame, 200);
          two_fragments(c, frame, 100, initial_fragment, final_fragment);
          send(c, MpStart, 2, 0, initial_fragment, 12);
          send(c, MpContinue, 2, 0, final_fragment, 12);
          expect_pre(c, frame, MacOk);
          expected[c].pre_events = 1;
          expected[c].frag_rx = 1;
          expected[c].assembly_ok = 1;
          @(posedge clk[c] iff mac_event[c] && mac_kind[c] == MpContinue);
          @(negedge clk[c]);
          p_enable[c] = 0;
          wait (gmii_line.size() == 0 && xgmii_line.size() == 0);
          repeat (100) @(posedge clk[c]);
        end
        settle_and_check("P_ENABLE cleared behind an SMD-C");
      end

      4: begin
        // An initial fragment of 60 octets and its mCRC, 12 idle octets, then a whole 300-octet
        // frame. The new start ends the first frame as a receive error and the second arrives
        // whole.
        for (int c = 0; c < 2; c++) begin
          byte frame[$];
          byte initial_fragment[$];
          byte final_fragment[$];
          whole_frame(frame, 200);
          two_fragments(c, frame, 60, initial_fragment, final_fragment);
          send(c, MpStart, 0, 0, initial_fragment, 12);
          expect_pre(c, frame[0:59], MacRxError);
          whole_frame(frame, 300);
          send(c, MpStart, 1, 0, frame, 12);
          expect_pre(c, frame, MacOk);
          expected[c].pre_events = 2;
          expected[c].assembly_error = 1;
        end
        settle_and_check("new start while assembling");

        // The same at the minimum gap, each time followed by a verify mPacket, from both XGMII
        // start lanes
        for (int lane4 = 0; lane4 < 2; lane4++) begin
          for (int c = 0; c < 2; c++) begin
            if (c == Gmii && lane4 == 1) continue;
            for (int n = 0; n < 8; n++) begin
              byte frame[$];
              byte initial_fragment[$];
              byte final_fragment[$];
              byte verify[$];
              whole_frame(frame, 200);
              two_fragments(c, frame, 60, initial_fragment, final_fragment);
              send(c, MpStart, n % 4, 0, initial_fragment, c == Gmii ? 8 : 5, lane4);
              expect_pre(c, frame[0:59], MacRxError);
              whole_frame(frame, 64 + n % 4);
              send(c, MpStart, (n + 1) % 4, 0, frame, c == Gmii ? 8 : 5, lane4);
              expect_pre(c, frame, MacOk);
              verify_octets(verify);
              send(c, MpVerify, 0, 0, verify, c == Gmii ? 8 : 5, lane4);
              expected[c].pre_events += 2;
              expected[c].assembly_error++;
              expected[c].verify++;
            end
          end
          settle_and_check($sformatf("new start at the minimum gap, lane %0d", 4 * lane4));
        end
      end

      default: $fatal(1, "no scenario %0d", SCENARIO);
    endcase

    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (200_000) @(posedge clk[Gmii]);
    $fatal(1, "watchdog expired");
  end

endmodule
