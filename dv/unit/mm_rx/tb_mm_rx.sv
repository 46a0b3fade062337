// MAC merge receive: reassembly rules, streams, events, counters, verify and respond
module tb_mm_rx;
  import mts_pkg::*;
  import mts_mac_pkg::*;

  import "DPI-C" function void ref_clear();
  import "DPI-C" function void ref_push(input int value);
  import "DPI-C" function int unsigned ref_crc();

  localparam int MaxEventsAhead = 3;

  logic clk = 0;
  logic rst_n = 0;
  logic link_up = 0;
  logic p_enable = 0;

  logic mac_valid = 0;
  logic mac_ready;
  mac_rx_word_t mac_word = '0;
  logic mac_event = 0;
  mpacket_e mac_event_kind = MpExpress;

  logic express_valid;
  logic express_ready = 1;
  rx_word_t express_word;
  logic express_event;
  logic pre_valid;
  logic pre_ready = 1;
  rx_word_t pre_word;
  logic pre_event;
  logic verify_seen;
  logic respond_seen;
  logic frag_rx;
  logic assembly_ok;
  logic assembly_error;
  logic smd_error;

  always #4 clk = ~clk;

  mts_mm_rx u_dut (
      .rx_clk        (clk),
      .rx_rst_n      (rst_n),
      .link_up       (link_up),
      .p_enable      (p_enable),
      .mac_valid     (mac_valid),
      .mac_ready     (mac_ready),
      .mac_word      (mac_word),
      .mac_event     (mac_event),
      .mac_event_kind(mac_event_kind),
      .express_valid (express_valid),
      .express_ready (express_ready),
      .express_word  (express_word),
      .express_event (express_event),
      .pre_valid     (pre_valid),
      .pre_ready     (pre_ready),
      .pre_word      (pre_word),
      .pre_event     (pre_event),
      .verify_seen   (verify_seen),
      .respond_seen  (respond_seen),
      .frag_rx       (frag_rx),
      .assembly_ok   (assembly_ok),
      .assembly_error(assembly_error),
      .smd_error     (smd_error)
  );

  // One mPacket as the receive MAC hands it on: every octet after the SMD (and fragment count),
  // mCRC or FCS included, with the MAC's status and CRC flags on the last word
  class mpacket;
    mpacket_e kind;
    int frame_count;
    int frag_count;
    bit frag_count_ok;
    byte octets[$];
    mac_status_e status;
    bit fcs_ok;
    bit mcrc_ok;
  endclass

  class frame;
    byte octets[$];
    mac_status_e status;
  endclass

  // Reference of the reassembly rules
  typedef struct {
    int frag_rx;
    int assembly_ok;
    int assembly_error;
    int smd_error;
    int verify;
    int respond;
    int express_events;
    int pre_events;
  } counts_t;

  counts_t expected_counts;
  counts_t seen_counts;

  frame express_expected[$];
  frame pre_expected[$];
  bit assembling = 0;
  int frame_count_now = 0;
  int frag_next = 0;
  bit continued = 0;
  byte assembled[$];
  int errors = 0;

  function automatic void end_frame(input mac_status_e status);
    frame result;
    result = new();
    result.octets = assembled;
    result.status = status;
    pre_expected.push_back(result);
    assembled  = {};
    assembling = 0;
  endfunction

  function automatic void model(input mpacket packet, input bit enabled);
    bit error_end;
    bit oversize;
    unique case (packet.kind)
      MpExpress: begin
        frame result;
        result = new();
        result.octets = packet.octets;
        result.status = packet.status;
        express_expected.push_back(result);
        expected_counts.express_events++;
        return;
      end
      MpStart: begin
        if (!enabled) begin
          expected_counts.smd_error++;
          return;
        end
        if (assembling) begin
          end_frame(MacRxError);
          expected_counts.assembly_error++;
        end
        expected_counts.pre_events++;
        assembling = 1;
        frame_count_now = packet.frame_count;
        frag_next = 0;
        continued = 0;
      end
      MpContinue: begin
        if (!enabled || !assembling) begin
          expected_counts.smd_error++;
          return;
        end
        if (packet.frame_count != frame_count_now || !packet.frag_count_ok ||
            packet.frag_count != frag_next) begin
          end_frame(MacRxError);
          expected_counts.assembly_error++;
          return;
        end
        expected_counts.frag_rx++;
        frag_next = (frag_next + 1) % 4;
        continued = 1;
      end
      MpVerify, MpRespond: begin
        bit good;
        if (!enabled) begin
          expected_counts.smd_error++;
          return;
        end
        good = packet.octets.size() == VerifyDataBytes + McrcBytes && packet.mcrc_ok &&
            packet.status != MacRxError && packet.status != MacAborted;
        for (int i = 0; i < VerifyDataBytes && i < packet.octets.size(); i++) begin
          if (packet.octets[i] != 0) good = 0;
        end
        if (good && packet.kind == MpVerify) expected_counts.verify++;
        if (good && packet.kind == MpRespond) expected_counts.respond++;
        return;
      end
      default: begin
        expected_counts.smd_error++;
        return;
      end
    endcase

    // Octets of a start or an accepted continuation
    error_end = packet.status == MacRxError || packet.status == MacAborted;
    foreach (packet.octets[i]) assembled.push_back(packet.octets[i]);
    if (packet.mcrc_ok && !error_end) begin
      repeat (McrcBytes) void'(assembled.pop_back());
      return;
    end
    oversize = assembled.size() > MaxRxFrameBytes || packet.status == MacOversize;
    if (error_end) begin
      end_frame(packet.status);
    end else if (assembled.size() > MaxRxFrameBytes) begin
      end_frame(MacOversize);
    end else if (assembled.size() < MinFrameBytes) begin
      end_frame(MacRunt);
    end else if (packet.status == MacOversize) begin
      end_frame(MacOversize);
    end else begin
      end_frame(packet.fcs_ok ? MacOk : MacFcsError);
    end
    // A receive error with a good mCRC is no assembly error, and an oversize cut is judged by the
    // octets before it
    if (packet.fcs_ok && continued && !oversize) expected_counts.assembly_ok++;
    if (!packet.fcs_ok && !packet.mcrc_ok && packet.status != MacOversize)
      expected_counts.assembly_error++;
  endfunction

  // Drivers: start events run ahead of the words by up to MaxEventsAhead mPackets, as behind the
  // MAC's queue
  mpacket to_send[$];
  mpacket word_queue[$];
  int events_raised = 0;
  int packets_started = 0;
  int stall_percent = 0;
  bit driving = 0;

  always @(negedge clk) begin
    mac_event = 0;
    if (to_send.size() != 0 && events_raised - packets_started < MaxEventsAhead && link_up) begin
      automatic mpacket packet = to_send.pop_front();
      mac_event = 1;
      mac_event_kind = packet.kind;
      model(packet, p_enable);
      word_queue.push_back(packet);
      events_raised++;
    end
  end

  initial begin
    forever begin
      mpacket packet;
      int words;
      wait (word_queue.size() != 0);
      @(negedge clk);
      driving = 1;
      packet  = word_queue.pop_front();
      words   = packet.octets.size() == 0 ? 1 : (packet.octets.size() + 7) / 8;
      for (int w = 0; w < words; w++) begin
        mac_rx_word_t word;
        int bytes;
        while ($urandom_range(0, 99) < stall_percent) @(negedge clk);
        bytes = packet.octets.size() - 8 * w;
        if (bytes > 8) bytes = 8;
        word = '0;
        word.side.kind = packet.kind;
        word.side.frame_count = 2'(packet.frame_count);
        word.side.frag_count = 2'(packet.frag_count);
        word.side.frag_count_ok = packet.frag_count_ok;
        word.word.first = w == 0;
        word.word.last = w == words - 1;
        word.word.bytes_m1 = 3'd7;
        for (int i = 0; i < bytes; i++) word.word.data[8*i+:8] = packet.octets[8*w+i];
        if (word.word.last) begin
          word.side.fcs_ok = packet.fcs_ok;
          word.side.mcrc_ok = packet.mcrc_ok;
          word.word.status = packet.status;
          word.word.empty = bytes <= 0;
          word.word.bytes_m1 = bytes <= 0 ? 3'd0 : 3'(bytes - 1);
        end
        if (w == 0) packets_started++;
        mac_valid = 1;
        mac_word  = word;
        @(posedge clk);
        while (!mac_ready && link_up) @(posedge clk);
        @(negedge clk);
        mac_valid = 0;
        if (!link_up) break;
      end
      driving = 0;
    end
  end

  // Collectors
  byte express_octets[$];
  byte pre_octets[$];
  bit express_in_frame = 0;
  bit pre_in_frame = 0;
  int express_firsts = 0;
  int pre_firsts = 0;
  int express_frames = 0;
  int pre_frames = 0;

  task automatic check(input string stream, inout frame expected[$], inout byte octets[$],
                       input mac_status_e status);
    frame want;
    if (expected.size() == 0) begin
      $error("%s frame with no frame expected", stream);
      errors++;
      octets = {};
      return;
    end
    want = expected.pop_front();
    if (status != want.status || (status != MacAborted && octets != want.octets)) begin
      $error("%s frame: status %s, %0d octets, expected %s, %0d octets", stream, status.name(),
             octets.size(), want.status.name(), want.octets.size());
      errors++;
    end
    octets = {};
  endtask

  always @(posedge clk) begin
    if (rst_n && link_up) begin
      if (express_event) seen_counts.express_events++;
      if (pre_event) seen_counts.pre_events++;
      if (frag_rx) seen_counts.frag_rx++;
      if (assembly_ok) seen_counts.assembly_ok++;
      if (assembly_error) seen_counts.assembly_error++;
      if (smd_error) seen_counts.smd_error++;
      if (verify_seen) seen_counts.verify++;
      if (respond_seen) seen_counts.respond++;

      if (express_valid && express_ready) begin
        if (express_word.first == express_in_frame) begin
          $error("express first flag %0d inside a frame %0d", express_word.first, express_in_frame);
          errors++;
        end
        if (express_word.first) begin
          express_firsts++;
          if (express_firsts > seen_counts.express_events) begin
            $error("express start without its event");
            errors++;
          end
        end
        if (!express_word.empty) begin
          for (int i = 0; i <= int'(express_word.bytes_m1); i++)
          express_octets.push_back(byte'(express_word.data[8*i+:8]));
        end
        express_in_frame <= !express_word.last;
        if (express_word.last) begin
          express_frames++;
          check("express", express_expected, express_octets, express_word.status);
        end
      end

      if (pre_valid && pre_ready) begin
        if (pre_word.first == pre_in_frame) begin
          $error("preemptible first flag %0d inside a frame %0d", pre_word.first, pre_in_frame);
          errors++;
        end
        if (!pre_word.last && (pre_word.empty || pre_word.bytes_m1 != 3'd7)) begin
          $error("preemptible word before the last one is not full");
          errors++;
        end
        if (pre_word.first) begin
          pre_firsts++;
          if (pre_firsts > seen_counts.pre_events) begin
            $error("preemptible start without its event");
            errors++;
          end
        end
        if (!pre_word.empty) begin
          for (int i = 0; i <= int'(pre_word.bytes_m1); i++)
          pre_octets.push_back(byte'(pre_word.data[8*i+:8]));
        end
        pre_in_frame <= !pre_word.last;
        if (pre_word.last) begin
          pre_frames++;
          check("preemptible", pre_expected, pre_octets, pre_word.status);
        end
      end
    end
  end

  // FIFO ready patterns
  int backpressure = 0;

  always @(negedge clk) begin
    unique case (backpressure)
      0: begin
        express_ready = 1;
        pre_ready = 1;
      end
      1: begin
        express_ready = $urandom_range(0, 3) != 0;
        pre_ready = $urandom_range(0, 3) != 0;
      end
      default: begin
        express_ready = $urandom_range(0, 7) == 0;
        pre_ready = $urandom_range(0, 7) == 0;
      end
    endcase
  end

  // Stimulus
  function automatic mpacket make(input mpacket_e kind, input int frame_count, input int length,
                                  input bit fcs_ok = 1, input mac_status_e status = MacOk);
    mpacket packet;
    packet = new();
    packet.kind = kind;
    packet.frame_count = frame_count;
    packet.frag_count = 0;
    packet.frag_count_ok = 0;
    packet.status = status;
    packet.fcs_ok = fcs_ok;
    packet.mcrc_ok = 0;
    for (int i = 0; i < length; i++) packet.octets.push_back(byte'($urandom));
    return packet;
  endfunction

  function automatic mpacket make_verify(input mpacket_e kind, input bit good = 1);
    mpacket packet;
    logic [31:0] crc;
    packet = make(kind, 0, 0, 0);
    ref_clear();
    for (int i = 0; i < VerifyDataBytes; i++) begin
      packet.octets.push_back(8'h00);
      ref_push(0);
    end
    crc = ref_crc() ^ 32'hFFFF_0000;
    for (int i = 0; i < 4; i++) packet.octets.push_back(byte'(crc >> (8 * i)));
    packet.mcrc_ok = 1;
    if (!good) packet.octets[$urandom_range(0, VerifyDataBytes-1)] = 8'h01;
    return packet;
  endfunction

  // A preemptible frame of length octets, FCS included, as fragments cut after the given frame
  // octets; fragment k carries frame count fc and fragment count k - 1. Each non-final fragment
  // ends with its mCRC from zlib, and the MAC flags it.
  task automatic queue_frame(input int length, input int cuts[$], input int fc,
                             input bit express_between = 0, input bit bad_fcs = 0);
    byte octets[$];
    logic [31:0] crc;
    int from;
    ref_clear();
    for (int i = 0; i < length - 4; i++) begin
      octets.push_back(byte'($urandom));
      ref_push(int'(octets[i]) & 8'hff);
    end
    crc = ref_crc();
    for (int i = 0; i < 4; i++) octets.push_back(byte'(crc >> (8 * i)));
    cuts.push_back(length);
    from = 0;
    foreach (cuts[k]) begin
      mpacket packet;
      packet = make(k == 0 ? MpStart : MpContinue, fc, 0, 0);
      packet.frag_count = (k + 3) % 4;
      packet.frag_count_ok = k != 0;
      for (int i = from; i < cuts[k]; i++) packet.octets.push_back(octets[i]);
      if (k < cuts.size() - 1) begin
        ref_clear();
        for (int i = 0; i < cuts[k]; i++) ref_push(int'(octets[i]) & 8'hff);
        crc = ref_crc() ^ 32'hFFFF_0000;
        for (int i = 0; i < 4; i++) packet.octets.push_back(byte'(crc >> (8 * i)));
        packet.mcrc_ok = 1;
      end else begin
        packet.fcs_ok = !bad_fcs;
        packet.status = bad_fcs ? MacFcsError : MacOk;
      end
      from = cuts[k];
      to_send.push_back(packet);
      if (express_between && k < cuts.size() - 1)
        to_send.push_back(make(MpExpress, 0, 64 + $urandom_range(0, 100)));
    end
  endtask

  task automatic drain();
    while (to_send.size() != 0 || word_queue.size() != 0 || driving) @(negedge clk);
    repeat (40) @(negedge clk);
  endtask

  task automatic expect_counts(input string phase);
    drain();
    if (seen_counts != expected_counts || express_expected.size() != 0 ||
        pre_expected.size() != 0) begin
      $error("%s: counts %p, expected %p, %0d express and %0d preemptible frames missing", phase,
             seen_counts, expected_counts, express_expected.size(), pre_expected.size());
      errors++;
    end
  endtask

  task automatic receive_reset();
    @(negedge clk);
    rst_n = 0;
    link_up = 0;
    to_send = {};
    word_queue = {};
    wait (!mac_valid);
    repeat (2) @(negedge clk);
    rst_n = 1;
    // The FIFOs drop their partial frames with the link, and so does the reference
    express_expected = {};
    pre_expected = {};
    express_octets = {};
    pre_octets = {};
    express_in_frame = 0;
    pre_in_frame = 0;
    assembling = 0;
    assembled = {};
    seen_counts = '{default: 0};
    expected_counts = '{default: 0};
    express_firsts = 0;
    pre_firsts = 0;
    events_raised = 0;
    packets_started = 0;
    repeat (3) @(negedge clk);
    link_up = 1;
  endtask

  initial begin
    seen_counts = '{default: 0};
    expected_counts = '{default: 0};
    repeat (3) @(negedge clk);
    rst_n = 1;
    repeat (2) @(negedge clk);
    link_up = 1;

    // pEnable clear: express frames pass, every other mPacket is an SMD error with no event
    to_send.push_back(make(MpExpress, 0, 100));
    to_send.push_back(make(MpStart, 0, 100));
    to_send.push_back(make(MpContinue, 0, 100));
    to_send.push_back(make_verify(MpVerify));
    to_send.push_back(make_verify(MpRespond));
    to_send.push_back(make(MpUnknown, 0, 70));
    to_send.push_back(make(MpExpress, 0, 64));
    expect_counts("pEnable clear");

    // Whole preemptible frames, preempted frames at every addFragSize, express frames between
    p_enable = 1;
    repeat (4) @(negedge clk);
    for (int a = 0; a < 4; a++) begin
      int cut;
      cut = 64 * (1 + a) - 4;
      queue_frame(64 + a, {}, a);
      queue_frame(cut + 64, '{cut}, a);
      queue_frame(cut + 64 + $urandom_range(1, 7), '{cut}, (a + 1) % 4, 1);
      queue_frame(6 * cut + 64, '{cut, 2 * cut, 3 * cut, 4 * cut, 5 * cut}, a, 1);
      queue_frame(2 * cut + 64 + a, '{cut + a, 2 * cut + 2 * a}, (a + 2) % 4);
    end
    expect_counts("addFragSize");

    // Verify and respond, good and bad
    to_send.push_back(make_verify(MpVerify));
    to_send.push_back(make_verify(MpRespond));
    to_send.push_back(make_verify(MpVerify, 0));
    begin
      mpacket packet;
      packet = make_verify(MpRespond);
      packet.mcrc_ok = 0;
      to_send.push_back(packet);
      packet = make_verify(MpVerify);
      packet.status = MacRxError;
      to_send.push_back(packet);
      packet = make_verify(MpVerify);
      packet.octets.push_back(8'h00);
      to_send.push_back(packet);
    end
    expect_counts("verify");

    // Every reassembly error of the receive table
    begin
      mpacket packet;
      // New start while assembling
      queue_frame(300, '{100}, 1);
      void'(to_send.pop_back());
      queue_frame(200, '{}, 2);
      // The same with the shortest initial fragment, as the payload MAC delivers it
      queue_frame(200, '{60}, 3);
      void'(to_send.pop_back());
      queue_frame(300, '{}, 0);
      // Continuation with the wrong frame count, then the wrong fragment count, then an unknown
      // fragment count octet
      queue_frame(300, '{100}, 1);
      to_send[$].frame_count = 2;
      queue_frame(300, '{100, 200}, 3);
      void'(to_send.pop_back());
      packet = make(MpContinue, 3, 100);
      packet.frag_count = 0;
      packet.frag_count_ok = 1;
      to_send.push_back(packet);
      queue_frame(300, '{100}, 0);
      to_send[$].frag_count_ok = 0;
      // Continuation with no frame under assembly
      to_send.push_back(make(MpContinue, 0, 100));
      // Unknown SMD between fragments, which leaves the frame under assembly
      queue_frame(400, '{100, 200}, 2);
      to_send.insert(to_send.size() - 1, make(MpUnknown, 0, 80));
      // A fragment with neither a good mCRC nor FCS, then a receive error and an abort
      queue_frame(300, '{100}, 1, 0, 1);
      queue_frame(300, '{100}, 1);
      to_send[$].status = MacRxError;
      to_send[$].fcs_ok = 0;
      queue_frame(300, '{100}, 1);
      to_send[$-1].status = MacRxError;
      queue_frame(300, '{100}, 1);
      to_send[$].status = MacAborted;
      to_send[$].fcs_ok = 0;
      // Short and empty fragments, and a runt frame
      queue_frame(40, '{}, 0);
      queue_frame(130, '{60}, 1);
      to_send[$].octets = {};
      to_send[$].fcs_ok = 0;
      to_send[$].status = MacRunt;
    end
    expect_counts("errors");

    // Clearing pEnable ends the frame under assembly
    queue_frame(300, '{100}, 3);
    void'(to_send.pop_back());
    drain();
    end_frame(MacRxError);
    expected_counts.assembly_error++;
    p_enable = 0;
    repeat (4) @(negedge clk);
    to_send.push_back(make(MpExpress, 0, 80));
    expect_counts("pEnable cleared");
    p_enable = 1;
    repeat (4) @(negedge clk);

    // Random traffic under backpressure and stalls, back to back
    for (int phase = 0; phase < 3; phase++) begin
      backpressure  = phase;
      stall_percent = phase == 0 ? 0 : 20;
      for (int n = 0; n < 150; n++) begin
        int length;
        int cuts[$];
        int at;
        int size;
        int a;
        a = $urandom_range(0, 3);
        size = 64 * (1 + a) - 4;
        length = $urandom_range(60, 1500);
        at = 0;
        cuts = {};
        while (length - at >= size + 64) begin
          at += $urandom_range(size, length - at - 64);
          cuts.push_back(at);
          if ($urandom_range(0, 1) == 0) break;
        end
        unique case ($urandom_range(
            0, 9
        ))
          0: to_send.push_back(make_verify($urandom_range(0, 1) ? MpVerify : MpRespond));
          1: to_send.push_back(make(MpExpress, 0, $urandom_range(0, 200)));
          2: begin
            queue_frame(length, cuts, n % 4, $urandom_range(0, 1));
            if (to_send.size() > 1) void'(to_send.pop_back());
          end
          default:
          queue_frame(length, cuts, n % 4, $urandom_range(0, 1), $urandom_range(0, 9) == 0);
        endcase
        while (to_send.size() > 8) @(negedge clk);
      end
      expect_counts($sformatf("random %0d", phase));
    end

    // Receive reset in mid-reassembly, then a continuation (no frame) and a new frame
    backpressure  = 0;
    stall_percent = 0;
    queue_frame(900, '{200, 500}, 1);
    wait (to_send.size() == 0);
    repeat (60) @(negedge clk);
    receive_reset();
    to_send.push_back(make(MpContinue, 1, 100));
    queue_frame(300, '{100}, 2, 1);
    expect_counts("after receive reset");

    $display("%0d express and %0d preemptible frames checked, %0d errors", express_frames,
             pre_frames, errors);
    if (errors == 0 && pre_frames > 100) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED");
    $finish;
  end

  initial begin
    repeat (2_000_000) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
