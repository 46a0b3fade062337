// Unit testbench of the stream table against a one-frame-at-a-time recovery model
module tb_frer
  import mts_pkg::*;
  import mts_csr_pkg::*;
#(
    // Run only the match history case
    parameter bit MATCH_HISTORY = 0,
    // Run only the reset timeout of a stream turned from vector to match
    parameter bit MATCH_TIMEOUT = 0
);

  localparam int unsigned Latency = 5;
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned TimeoutUnitNs = 1 << 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic req_valid;
  logic req_ready;
  frer_req_t req;
  logic rsp_valid;
  frer_rsp_t rsp;
  logic [TimeNsW-1:0] now_ns;
  logic cfg_scrub_enable;
  logic cmd_valid;
  logic cmd_ready;
  stream_cmd_t cmd;
  logic cmd_rsp_valid;
  stream_rsp_t cmd_rsp;
  logic evt_ecc_single;
  logic evt_ecc_double;
  logic inj_req;
  logic inj_double;
  logic inj_done;
  logic init_done;

  mts_frer dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_valid       (req_valid),
      .req_ready       (req_ready),
      .req             (req),
      .rsp_valid       (rsp_valid),
      .rsp             (rsp),
      .now_ns          (now_ns),
      .cfg_scrub_enable(cfg_scrub_enable),
      .cmd_valid       (cmd_valid),
      .cmd_ready       (cmd_ready),
      .cmd             (cmd),
      .cmd_rsp_valid   (cmd_rsp_valid),
      .cmd_rsp         (cmd_rsp),
      .evt_ecc_single  (evt_ecc_single),
      .evt_ecc_double  (evt_ecc_double),
      .inj_req         (inj_req),
      .inj_double      (inj_double),
      .inj_done        (inj_done),
      .init_done       (init_done)
  );

  // Reference: the stream table as the specification states it, one operation at a time
  typedef struct {
    stream_cfg_t cfg;
    bit broken;
    bit [15:0] gen_seq;
    bit [15:0] recov_seq;
    bit take_any;
    bit [31:0] history;
    bit [43:0] last_pass;
    bit [31:0] passed;
    bit [31:0] discarded;
    bit [31:0] out_of_order;
    bit [31:0] rogue;
    bit [31:0] resets;
  } model_stream_t;

  model_stream_t model[NumStreams];

  function automatic void model_reset_state(int s);
    model[s].gen_seq   = 0;
    model[s].recov_seq = 16'hFFFF;
    model[s].take_any  = 1;
    model[s].history   = 0;
    model[s].last_pass = 0;
  endfunction

  function automatic void model_reset_counters(int s);
    model[s].passed = 0;
    model[s].discarded = 0;
    model[s].out_of_order = 0;
    model[s].rogue = 0;
    model[s].resets = 0;
  endfunction

  function automatic void model_init();
    for (int s = 0; s < int'(NumStreams); s++) begin
      model[s].cfg = '0;
      model[s].broken = 0;
      model_reset_state(s);
      model_reset_counters(s);
    end
  endfunction

  // IEEE 802.1CB-2017 7.4.3.4 and 7.4.3.5 with the reset timer checked first
  function automatic bit model_recover(int s, bit [15:0] seq, bit [43:0] t);
    int h;
    int delta;
    bit [43:0] elapsed;
    bit pass;
    h = model[s].cfg.history_length;
    if (h == 0) h = 1;
    if (h > 32) h = 32;

    elapsed = t - model[s].last_pass;
    if (model[s].cfg.timeout != 0 && !model[s].take_any && elapsed >= 44'(model[s].cfg.timeout))
    begin
      model[s].take_any  = 1;
      model[s].history   = 0;
      model[s].recov_seq = 16'hFFFF;
      model[s].resets++;
    end

    delta = int'($signed(seq - model[s].recov_seq));
    if (model[s].take_any) begin
      model[s].take_any  = 0;
      model[s].recov_seq = seq;
      if (!model[s].cfg.match) model[s].history = 1;
      model[s].passed++;
      pass = 1;
    end else if (!model[s].cfg.match) begin
      if (delta >= h || delta <= -h) begin
        model[s].rogue++;
        model[s].discarded++;
        pass = 0;
      end else if (delta == 0) begin
        model[s].discarded++;
        pass = 0;
      end else if (delta < 0) begin
        if (model[s].history[-delta]) begin
          model[s].discarded++;
          pass = 0;
        end else begin
          model[s].history[-delta] = 1;
          model[s].passed++;
          model[s].out_of_order++;
          pass = 1;
        end
      end else begin
        model[s].history   = 32'((64'(model[s].history) << delta) | 1) & 32'((64'(1) << h) - 1);
        model[s].recov_seq = seq;
        model[s].passed++;
        if (delta != 1) model[s].out_of_order++;
        pass = 1;
      end
    end else begin
      if (delta == 0) begin
        model[s].discarded++;
        pass = 0;
      end else begin
        model[s].recov_seq = seq;
        model[s].passed++;
        if (delta != 1) model[s].out_of_order++;
        pass = 1;
      end
    end
    if (pass) model[s].last_pass = t;
    return pass;
  endfunction

  function automatic frer_rsp_t model_frame(frer_req_t r, bit [43:0] t);
    frer_rsp_t expected;
    int s = r.stream;
    expected.discard = 0;
    expected.seq = r.seq;
    expected.rtag_mask = model[s].cfg.rtag_mask;
    if (model[s].broken) begin
      expected.rtag_mask = r.rtag_present ? '1 : '0;
    end else if (!r.rtag_present) begin
      if (model[s].cfg.gen_enable) begin
        expected.seq = model[s].gen_seq;
        model[s].gen_seq++;
      end else begin
        expected.rtag_mask = '0;
      end
    end else if (model[s].cfg.rec_enable) begin
      expected.discard = !model_recover(s, r.seq, t);
    end
    return expected;
  endfunction

  function automatic stream_rsp_t model_read(int s);
    stream_rsp_t expected;
    expected.double_error = model[s].broken;
    expected.cfg = model[s].cfg;
    expected.gen_seq = model[s].gen_seq;
    expected.recov_seq = model[s].recov_seq;
    expected.take_any = model[s].take_any;
    expected.history = model[s].history;
    expected.passed = model[s].passed;
    expected.discarded = model[s].discarded;
    expected.out_of_order = model[s].out_of_order;
    expected.rogue = model[s].rogue;
    expected.resets = model[s].resets;
    return expected;
  endfunction

  // An uncorrectable entry keeps its state on RESET, and a WRITE resets it as RESET does
  function automatic stream_rsp_t model_command(stream_cmd_t c);
    stream_rsp_t expected;
    int s = c.stream;
    expected = model_read(s);
    case (c.op)
      StreamWrite: begin
        if (model[s].broken) begin
          model_reset_state(s);
          model_reset_counters(s);
        end
        model[s].broken = 0;
        model[s].cfg = c.cfg;
      end
      StreamReset: begin
        if (!model[s].broken) begin
          model_reset_state(s);
          model_reset_counters(s);
        end
      end
      default: ;
    endcase
    return expected;
  endfunction

  // Stimulus queues
  typedef struct {
    frer_req_t req;
    int gap;
  } frame_item_t;

  typedef struct {
    stream_cmd_t cmd;
    int gap;
  } cmd_item_t;

  frame_item_t frame_q[$];
  cmd_item_t cmd_q[$];
  frer_rsp_t expected_rsp_q[$];
  stream_rsp_t expected_cmd_q[$];
  stream_op_e expected_op_q[$];
  int frame_wait;
  int cmd_wait;
  int errors;
  int cycle;
  int frames_checked;
  int commands_checked;
  int discards_seen;
  int single_events;
  int double_events;
  bit time_hold;
  bit port_flush;
  bit case_record;
  bit case_discards[$];
  int case_issue_cycles[$];
  stream_rsp_t last_read;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // Every cycle: take handshakes into the model, check answers, drive the next request
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > int'(WatchdogCycles)) $fatal(1, "watchdog: no end after %0d cycles", cycle);

    if (!time_hold) now_ns <= now_ns + 2;

    if (rst_n && evt_ecc_single) single_events <= single_events + 1;
    if (rst_n && evt_ecc_double) double_events <= double_events + 1;

    if (rst_n) begin
      if (rsp_valid) begin
        if (expected_rsp_q.size() == 0) fail("answer without a request");
        else begin
          automatic frer_rsp_t expected = expected_rsp_q.pop_front();
          if (rsp !== expected) fail($sformatf("frame answer %p, expected %p", rsp, expected));
          if (case_record) case_discards.push_back(rsp.discard);
          frames_checked++;
          if (rsp.discard) discards_seen++;
        end
      end
      if (cmd_rsp_valid) begin
        if (expected_cmd_q.size() == 0) fail("command answer without a command");
        else begin
          automatic stream_rsp_t expected = expected_cmd_q.pop_front();
          automatic stream_op_e  op = expected_op_q.pop_front();
          if (op == StreamRead) last_read = cmd_rsp;
          if (op == StreamRead) begin
            if (cmd_rsp.double_error !== expected.double_error)
              fail($sformatf(
                   "READ double %b, expected %b", cmd_rsp.double_error, expected.double_error));
            else if (!expected.double_error && cmd_rsp !== expected)
              fail($sformatf("READ %p, expected %p", cmd_rsp, expected));
          end
          commands_checked++;
        end
      end

      if (req_valid && req_ready) begin
        expected_rsp_q.push_back(model_frame(req, now_ns[63:20]));
        if (case_record) case_issue_cycles.push_back(cycle);
        void'(frame_q.pop_front());
      end
      if (cmd_valid && cmd_ready) begin
        expected_op_q.push_back(cmd.op);
        expected_cmd_q.push_back(model_command(cmd));
        void'(cmd_q.pop_front());
      end
    end

    // Ports are offered during a reset as well, so an access can meet its first cycle
    if (port_flush) begin
      req_valid <= 1'b0;
      cmd_valid <= 1'b0;
    end else begin
      if (!(req_valid && !req_ready)) begin
        if (frame_q.size() != 0 && frame_wait >= frame_q[0].gap) begin
          req_valid <= 1'b1;
          req <= frame_q[0].req;
          frame_wait <= 0;
        end else begin
          req_valid  <= 1'b0;
          frame_wait <= frame_wait + 1;
        end
      end
      if (!(cmd_valid && !cmd_ready)) begin
        if (cmd_q.size() != 0 && cmd_wait >= cmd_q[0].gap) begin
          cmd_valid <= 1'b1;
          cmd <= cmd_q[0].cmd;
          cmd_wait <= 0;
        end else begin
          cmd_valid <= 1'b0;
          cmd_wait  <= cmd_wait + 1;
        end
      end
    end
  end

  // A queued item is presented once the previous one is taken; the pop happens at the handshake,
  // so the head is the item on the port.
  function automatic frer_req_t frame(int stream, bit rtag, int seq);
    frer_req_t r;
    r.stream = StreamW'(stream);
    r.port = PortW'($urandom_range(0, 7));
    r.rtag_present = rtag;
    r.seq = SeqW'(seq);
    return r;
  endfunction

  task automatic send(int stream, bit rtag, int seq, int gap = 0);
    frame_item_t item;
    item.req = frame(stream, rtag, seq);
    item.gap = gap;
    frame_q.push_back(item);
  endtask

  task automatic command(stream_op_e op, int stream, stream_cfg_t cfg = '0, int gap = 0);
    cmd_item_t item;
    item.cmd.op = op;
    item.cmd.stream = StreamW'(stream);
    item.cmd.cfg = cfg;
    item.gap = gap;
    cmd_q.push_back(item);
  endtask

  function automatic stream_cfg_t make_cfg(bit gen, bit rec, bit match, int length, int mask,
                                           int timeout);
    stream_cfg_t cfg;
    cfg.gen_enable = gen;
    cfg.rec_enable = rec;
    cfg.match = match;
    cfg.history_length = HistoryLenW'(length);
    cfg.rtag_mask = MaxPorts'(mask);
    cfg.timeout = StreamTimeoutW'(timeout);
    return cfg;
  endfunction

  task automatic drain();
    int quiet;
    quiet = 0;
    while (quiet < 12) begin
      @(posedge clk);
      if (frame_q.size() == 0 && cmd_q.size() == 0 && expected_rsp_q.size() == 0 &&
          expected_cmd_q.size() == 0 && !req_valid && !cmd_valid)
        quiet++;
      else quiet = 0;
    end
  endtask

  task automatic read_all();
    for (int s = 0; s < int'(NumStreams); s++) command(StreamRead, s);
    drain();
  endtask

  // Reset asserted in mid-traffic: everything in flight is lost with the table
  task automatic core_reset_start();
    rst_n <= 1'b0;
    port_flush = 1;
    repeat (3) @(posedge clk);
    frame_q.delete();
    cmd_q.delete();
    expected_rsp_q.delete();
    expected_cmd_q.delete();
    expected_op_q.delete();
    model_init();
    port_flush = 0;
  endtask

  task automatic core_reset_end();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic set_time(logic [TimeNsW-1:0] value);
    @(negedge clk);
    now_ns = value;
  endtask

  // Testbench bit flips in a stored code word of the stream table
  task automatic flip(int stream, int lane, int bit_index);
    case (lane)
      0: dut.gen_lane[0].u_ram.flip_bit(stream, bit_index);
      1: dut.gen_lane[1].u_ram.flip_bit(stream, bit_index);
      default: dut.gen_lane[2].u_ram.flip_bit(stream, bit_index);
    endcase
  endtask

  // Directed cases of both algorithms, one frame at a time and back to back
  task automatic directed_recovery();
    int s;
    // vector, history 4: in order, duplicates, late, rogue, wrap
    s = 1;
    command(StreamWrite, s, make_cfg(0, 1, 0, 4, 'h0F, 0));
    send(s, 1, 100);
    send(s, 1, 100);
    send(s, 1, 101);
    send(s, 1, 103);
    send(s, 1, 102);
    send(s, 1, 102);
    send(s, 1, 100);
    send(s, 1, 99);
    send(s, 1, 107);
    send(s, 1, 104);
    send(s, 1, 110);
    send(s, 1, 106);
    send(s, 1, 1000);
    send(s, 1, 111, 3);
    drain();
    // wrap of the sequence space
    command(StreamReset, s);
    for (int k = 0; k < 6; k++) send(s, 1, (16'hFFFD + k) & 16'hFFFF, k % 3);
    send(s, 1, 16'hFFFF);
    send(s, 1, 16'h8000);
    drain();

    // history lengths 0, 1, 2, 32 and 40
    for (int variant = 0; variant < 5; variant++) begin
      int length;
      length = variant == 0 ? 0 : variant == 1 ? 1 : variant == 2 ? 2 : variant == 3 ? 32 : 40;
      s = 2 + variant;
      command(StreamWrite, s, make_cfg(0, 1, 0, length, 'hFF, 0));
      command(StreamReset, s);
      drain();
      send(s, 1, 500);
      send(s, 1, 501);
      send(s, 1, 500);
      send(s, 1, 499);
      send(s, 1, 503);
      send(s, 1, 502);
      send(s, 1, 531);
      send(s, 1, 532);
      send(s, 1, 500);
      send(s, 1, 533);
      send(s, 1, 564);
      send(s, 1, 565);
      send(s, 1, 534);
      send(s, 1, 533);
      drain();
    end

    // match
    s = 8;
    command(StreamWrite, s, make_cfg(0, 1, 1, 4, 'h03, 0));
    send(s, 1, 7);
    send(s, 1, 7);
    send(s, 1, 8);
    send(s, 1, 8);
    send(s, 1, 6);
    send(s, 1, 6);
    send(s, 1, 8);
    send(s, 1, 4000);
    send(s, 1, 4000);
    drain();

    // generation, no generation, recovery off, and a stream that does both
    s = 9;
    command(StreamWrite, s, make_cfg(1, 0, 0, 4, 'h55, 0));
    for (int k = 0; k < 5; k++) send(s, 0, 0);
    send(s, 1, 77);
    s = 10;
    command(StreamWrite, s, make_cfg(0, 0, 0, 4, 'hAA, 0));
    send(s, 0, 12);
    send(s, 1, 13);
    send(s, 1, 13);
    s = 11;
    command(StreamWrite, s, make_cfg(1, 1, 0, 8, 'h0F, 0));
    for (int k = 0; k < 4; k++) begin
      send(s, 0, 0);
      send(s, 1, k);
      send(s, 1, k);
    end
    drain();
    for (int k = 1; k <= 11; k++) command(StreamRead, k);
    drain();
  endtask

  // Two copies of a stream in adjacent request cycles, then the spacings that the forwarding
  // window must cover, with another stream in between
  task automatic back_to_back();
    command(StreamWrite, 20, make_cfg(1, 1, 0, 16, 'hFF, 0));
    command(StreamWrite, 21, make_cfg(1, 1, 1, 16, 'hFF, 0));
    command(StreamWrite, 22, make_cfg(1, 1, 0, 16, 'hFF, 0));
    drain();
    for (int k = 0; k < 40; k++) begin
      send(20, 1, k);
      send(20, 1, k);
      send(21, 1, k);
      send(21, 1, k);
    end
    drain();
    for (int spacing = 0; spacing < 8; spacing++) begin
      for (int k = 0; k < 6; k++) begin
        send(20, 1, 100 + 10 * spacing + k, spacing);
        if (k % 2 == 0) send(22, 0, 0, spacing % 3);
        send(20, 1, 100 + 10 * spacing + k, spacing % 2);
        send(20, 0, 0, spacing);
        send(21, 1, 200 + 10 * spacing + k, spacing);
        send(21, 1, 200 + 10 * spacing + k, 0);
      end
    end
    drain();
    // commands racing frames of the same stream
    for (int k = 0; k < 30; k++) begin
      send(20, 1, 300 + k, k % 3);
      send(20, 0, 0, 0);
      if (k % 5 == 0) command(StreamRead, 20, '0, k % 4);
      if (k % 7 == 3) command(StreamReset, 20, '0, 1);
      if (k % 11 == 5) command(StreamWrite, 20, make_cfg(1, 1, k % 2, 8 + k % 5, k, 0), 2);
    end
    drain();
    command(StreamRead, 20);
    command(StreamRead, 21);
    command(StreamRead, 22);
    drain();
  endtask

  // Reset timer, at the exact boundary and across the wrap of t
  task automatic timeout_cases();
    int s;
    s = 30;
    command(StreamWrite, s, make_cfg(0, 1, 0, 8, 'hFF, 3));
    command(StreamReset, s);
    drain();
    time_hold = 1;
    send(s, 1, 10);
    drain();
    for (int step = 0; step < 8; step++) begin
      set_time(now_ns + (TimeNsW'(step % 2 ? 3 : 4) << 20) + TimeNsW'(step));
      send(s, 1, 10 + 300 * step);
      send(s, 1, 11 + 300 * step);
      drain();
    end
    // silent for a wrap of t and more
    set_time({12'h000, 32'hFFFF_FFFE, 20'h0});
    send(s, 1, 5000);
    drain();
    set_time({12'h001, 32'h0000_0001, 20'h0});
    send(s, 1, 9000);
    send(s, 1, 9001);
    drain();
    // a discarded frame does not restart the timer
    set_time(now_ns + (TimeNsW'(2) << 20));
    send(s, 1, 9001);
    drain();
    set_time(now_ns + (TimeNsW'(2) << 20));
    send(s, 1, 9001);
    drain();
    // idle for exactly 2^32 timer units, which looks like no time at all in 32 bits of t
    set_time(now_ns + (TimeNsW'(1) << 52));
    send(s, 1, 9001);
    drain();
    // the timer at the top of the residence clock and across its wrap
    set_time({44'hFFF_FFFF_FFFE, 20'h0});
    send(s, 1, 9100);
    send(s, 1, 9101);
    drain();
    set_time(now_ns + (TimeNsW'(3) << 20));
    send(s, 1, 9103);
    drain();
    time_hold = 0;
    command(StreamRead, s);
    drain();
  endtask

  // Directed cases from the recovery model's counterexamples, read from the case file. Each
  // case runs on a stream of its own, starting from a WRITE and a RESET, with the counters taken
  // as differences from a READ made once the starting state is set.
  localparam string CaseFile = "dv/tests/cases/frer_recovery_cases.txt";
  localparam int unsigned CaseTimeout = 4;

  // Space, tab, line feed or carriage return
  function automatic bit is_blank(byte character);
    return character == 8'd32 || character == 8'd9 || character == 8'd10 || character == 8'd13;
  endfunction

  function automatic string trim(string text);
    int first;
    int last;
    first = 0;
    last  = text.len() - 1;
    while (first <= last && is_blank(text[first])) first++;
    while (last >= first && is_blank(text[last])) last--;
    return first > last ? "" : text.substr(first, last);
  endfunction

  function automatic void split(string text, byte separator, ref string parts[$]);
    int start;
    parts.delete();
    start = 0;
    for (int k = 0; k <= text.len(); k++) begin
      if (k == text.len() || text[k] == separator) begin
        string part;
        part = k > start ? trim(text.substr(start, k - 1)) : "";
        if (part != "") parts.push_back(part);
        start = k + 1;
      end
    end
  endfunction

  function automatic bit contains(string text, string word);
    for (int k = 0; k + word.len() <= text.len(); k++)
    if (text.substr(k, k + word.len() - 1) == word) return 1;
    return 0;
  endfunction

  function automatic int parse_number(string text);
    int value;
    int fields;
    while (text.len() > 1 && text[text.len()-1] == ",") text = text.substr(0, text.len() - 2);
    if (text.len() > 2 && (text.substr(0, 1) == "0x" || text.substr(0, 1) == "0X"))
      fields = $sscanf(text.substr(2, text.len() - 1), "%h", value);
    else fields = $sscanf(text, "%d", value);
    if (fields != 1) $fatal(1, "case file: bad number '%s'", text);
    return value;
  endfunction

  // Value of key=value among the words of a field, or -1
  function automatic int key_value(string text, string key);
    string words[$];
    split(text, " ", words);
    foreach (words[k]) begin
      string word;
      word = words[k];
      if (word.len() > key.len() + 1 && word.substr(0, key.len()) == {key, "="})
        return parse_number(word.substr(key.len() + 1, word.len() - 1));
    end
    return -1;
  endfunction

  // History bits named as "history bit 0 set" or "history bits 0 and 1 set", or -1 if none
  function automatic longint history_bits(string text);
    string words[$];
    longint bits;
    int k;
    split(text, " ", words);
    bits = -1;
    k = 0;
    while (k < words.size() && words[k] != "history") k++;
    if (k + 1 < words.size() && (words[k+1] == "bit" || words[k+1] == "bits")) begin
      bits = 0;
      for (k = k + 2; k < words.size() && words[k].substr(0, 2) != "set"; k++)
      if (words[k] != "and") bits |= longint'(1) << parse_number(words[k]);
    end
    return bits;
  endfunction

  task automatic read_entry(int stream);
    command(StreamRead, stream);
    drain();
  endtask

  // Park the scrubber at the stream with no read in flight, so that one enabled cycle reads it
  task automatic park_scrubber(int stream);
    int waited;
    waited = 0;
    @(negedge clk);
    cfg_scrub_enable = 1;
    do begin
      @(negedge clk);
      waited++;
      if (waited > 2000) $fatal(1, "scrubber never reached stream %0d", stream);
    end while (!(dut.scrub_index == StreamW'(stream) && !dut.watch_active));
    cfg_scrub_enable = 0;
  endtask

  task automatic run_case(int number, string title, string algorithm, string state, string frames,
                          string outcome, string counters, string stored, int stream);
    string frame_items[$];
    string expect_items[$];
    string counter_words[$];
    bit admission_drop[$];
    int wanted_cycles[$];
    bit expect_discard[$];
    bit check_cycles;
    bit scrub_wanted;
    bit scrub_placed;
    bit check_cancelled;
    int frer_frames;
    int value;
    longint bits;
    stream_rsp_t start_state;
    stream_rsp_t end_state;
    int unsigned change[5];

    $display("case %0d: %s", number, title);
    time_hold = 1;
    command(StreamWrite, stream, make_cfg(0, 1, contains(algorithm, "match"), 32, 'hFF, CaseTimeout
            ));
    command(StreamReset, stream);
    drain();

    // Starting state
    value = key_value(state, "recov_seq_num");
    if (value >= 0) begin
      send(stream, 1, value);
      drain();
    end
    read_entry(stream);
    start_state = last_read;
    if (value >= 0 && start_state.recov_seq != SeqW'(value))
      fail($sformatf("case %0d: starting RecovSeqNum %h", number, start_state.recov_seq));
    bits = history_bits(state);
    if (bits >= 0 && start_state.history != FrerHistory'(bits))
      fail($sformatf("case %0d: starting history %h", number, start_state.history));
    value = key_value(state, "take_any");
    if (value >= 0 && start_state.take_any != value[0])
      fail($sformatf("case %0d: starting TakeAny %b", number, start_state.take_any));
    if (contains(state, "upset")) flip(stream, 1, 20);

    // Frames and events, in order
    split(frames, ";", frame_items);
    case_discards.delete();
    case_issue_cycles.delete();
    check_cycles = 0;
    scrub_wanted = 0;
    scrub_placed = 0;
    frer_frames  = 0;
    foreach (frame_items[k]) begin
      string item;
      int gap;
      item = frame_items[k];
      if (contains(item, "timer runs out")) begin
        drain();
        set_time(now_ns + (TimeNsW'(CaseTimeout) << 20));
        continue;
      end
      if (key_value(item, "seq") < 0) $fatal(1, "case %0d: frame without seq: '%s'", number, item);
      if (contains(item, "truncated") || contains(item, "dropped")) begin
        admission_drop.push_back(1);
        continue;
      end
      admission_drop.push_back(0);
      if (contains(item, "timer expired")) begin
        drain();
        set_time(now_ns + (TimeNsW'(CaseTimeout) << 20));
      end
      if (contains(item, "scrubber reads")) begin
        drain();
        park_scrubber(stream);
        scrub_wanted = 1;
      end
      gap   = 0;
      value = key_value(item, "cycle");
      if (value >= 0) begin
        check_cycles = 1;
        if (wanted_cycles.size() != 0) gap = value - wanted_cycles[$] - 1;
        wanted_cycles.push_back(value);
      end
      case_record = 1;
      send(stream, 1, key_value(item, "seq"), gap);
      frer_frames++;
      if (scrub_wanted) begin
        int waited;
        waited = 0;
        do begin
          @(negedge clk);
          waited++;
          if (waited > 100) $fatal(1, "case %0d: frame write not seen", number);
        end while (!(dut.result_write && dut.newest.stream == StreamW'(stream)));
        cfg_scrub_enable = 1;
        #0;
        scrub_placed = dut.scrub_go && dut.issue_op.stream == StreamW'(stream);
        @(negedge clk);
        cfg_scrub_enable = 0;
      end
    end
    drain();
    case_record = 0;
    repeat (40) @(posedge clk);
    read_entry(stream);
    end_state = last_read;
    time_hold = 0;

    // Answers
    split(outcome, ";", expect_items);
    check_cancelled = 0;
    foreach (expect_items[k]) begin
      if (contains(expect_items[k], "correction cancelled")) check_cancelled = 1;
      else if (contains(expect_items[k], "dropped at admission")) begin
        if (expect_discard.size() >= admission_drop.size() ||
            !admission_drop[expect_discard.size()])
          fail($sformatf(
               "case %0d: '%s' names a frame that reaches recovery", number, expect_items[k]));
        expect_discard.push_back(0);
      end else expect_discard.push_back(contains(expect_items[k], "discard"));
    end
    if (expect_discard.size() != admission_drop.size())
      fail($sformatf(
           "case %0d: %0d expectations for %0d frames",
           number,
           expect_discard.size(),
           admission_drop.size()
           ));
    if (case_discards.size() != frer_frames)
      fail($sformatf(
           "case %0d: %0d answers for %0d frames", number, case_discards.size(), frer_frames));
    else begin
      int answer;
      answer = 0;
      foreach (admission_drop[k]) begin
        if (admission_drop[k]) continue;
        if (k < expect_discard.size() && case_discards[answer] != expect_discard[k])
          fail($sformatf(
               "case %0d frame %0d: %s, expected %s",
               number,
               k + 1,
               case_discards[answer] ? "discard" : "pass",
               expect_discard[k] ? "discard" : "pass"
               ));
        answer++;
      end
    end
    if (check_cycles) begin
      foreach (wanted_cycles[k])
      if (k >= case_issue_cycles.size() ||
            case_issue_cycles[k] - case_issue_cycles[0] != wanted_cycles[k] - wanted_cycles[0])
        fail($sformatf(
             "case %0d: frame %0d not issued at cycle %0d", number, k + 1, wanted_cycles[k]));
    end
    if (scrub_wanted && !scrub_placed)
      fail($sformatf("case %0d: scrub read not placed in the write cycle", number));
    if (check_cancelled && !scrub_wanted)
      fail($sformatf("case %0d: a cancelled correction needs a scrub read", number));

    // Counter differences
    split(counters, " ", counter_words);
    if (counter_words.size() != 5) $fatal(1, "case %0d: five counters expected", number);
    change[0] = end_state.passed - start_state.passed;
    change[1] = end_state.discarded - start_state.discarded;
    change[2] = end_state.out_of_order - start_state.out_of_order;
    change[3] = end_state.rogue - start_state.rogue;
    change[4] = end_state.resets - start_state.resets;
    for (int k = 0; k < 5; k++)
      if (change[k] != parse_number(counter_words[k]))
        fail($sformatf(
             "case %0d: counters %0d %0d %0d %0d %0d, expected %s",
             number,
             change[0],
             change[1],
             change[2],
             change[3],
             change[4],
             counters
             ));

    // Stored entry
    value = key_value(stored, "recov_seq_num");
    if (value >= 0 && end_state.recov_seq != SeqW'(value))
      fail($sformatf(
           "case %0d: stored RecovSeqNum %h, expected %h", number, end_state.recov_seq, value));
    bits = history_bits(stored);
    if (bits >= 0 && end_state.history != FrerHistory'(bits))
      fail($sformatf("case %0d: stored history %h, expected %h", number, end_state.history, bits));
    value = key_value(stored, "take_any");
    if (value >= 0 && end_state.take_any != value[0])
      fail($sformatf("case %0d: stored TakeAny %b", number, end_state.take_any));
  endtask

  task automatic file_cases();
    int file;
    int number;
    int cases_run;
    string line;
    string title;
    string fields[string];
    file = $fopen(CaseFile, "r");
    if (file == 0) $fatal(1, "cannot open %s", CaseFile);
    number = -1;
    cases_run = 0;
    while (1) begin
      bit at_end;
      string keyword;
      string rest;
      int space;
      at_end = $fgets(line, file) == 0;
      line   = trim(at_end ? "" : line);
      if (at_end || (line.len() > 5 && line.substr(0, 4) == "case ")) begin
        if (number >= 0) begin
          run_case(number, title, fields["algorithm"], fields["state"], fields["frames"],
                   fields["expect"], fields["counters"], fields["stored"], 12 + cases_run % 8);
          cases_run++;
        end
        if (at_end) break;
        fields.delete();
        fields["algorithm"] = "";
        fields["state"] = "";
        fields["frames"] = "";
        fields["expect"] = "";
        fields["counters"] = "";
        fields["stored"] = "";
        if ($sscanf(line, "case %d", number) != 1) $fatal(1, "case file: bad line '%s'", line);
        title = trim(line.substr(5, line.len() - 1));
        while (title.len() > 0 && title[0] >= "0" && title[0] <= "9")
        title = title.len() > 1 ? title.substr(1, title.len() - 1) : "";
        title = trim(title);
        continue;
      end
      if (line == "" || line[0] == "#") continue;
      space = 0;
      while (space < line.len() && line[space] != " ") space++;
      keyword = line.substr(0, space - 1);
      rest = space < line.len() ? trim(line.substr(space, line.len() - 1)) : "";
      if (number < 0 || !fields.exists(keyword)) $fatal(1, "case file: unexpected line '%s'", line);
      fields[keyword] = rest;
    end
    $fclose(file);
    $display("case file: %0d cases run", cases_run);
    if (cases_run == 0) fail("no case in the case file");
  endtask

  // Random streams: a talker per stream, two paths that lose, duplicate and reorder
  task automatic random_traffic(int frames, bit with_commands);
    int next_seq[NumStreams];
    for (int s = 32; s < 48; s++) begin
      command(StreamWrite, s, make_cfg(
              $urandom_range(
                  0, 1
              ),
              1,
              $urandom_range(
                  0, 1
              ),
              $urandom_range(
                  0, 40
              ),
              $urandom(),
              $urandom_range(
                  0, 2)
              ));
      command(StreamReset, s);
      next_seq[s] = $urandom();
    end
    drain();
    for (int k = 0; k < frames; k++) begin
      int s;
      int seq;
      int gap;
      s = 32 + $urandom_range(0, 15);
      seq = next_seq[s];
      next_seq[s] = (next_seq[s] + 1) & 16'hFFFF;
      gap = $urandom_range(0, 9) < 6 ? 0 : $urandom_range(0, 4);
      // late copy of an older number
      if ($urandom_range(0, 9) == 0) seq = (seq - $urandom_range(1, 40)) & 16'hFFFF;
      if ($urandom_range(0, 9) != 0) send(s, 1, seq, gap);
      if ($urandom_range(0, 9) != 0) send(s, 1, seq, $urandom_range(0, 2));
      if ($urandom_range(0, 19) == 0) send(s, 0, 0, 0);
      if ($urandom_range(0, 99) == 0) send(s, 1, $urandom(), 0);
      if (with_commands && $urandom_range(0, 29) == 0)
        command(StreamRead, 32 + $urandom_range(0, 15), '0, $urandom_range(0, 5));
      if (with_commands && $urandom_range(0, 299) == 0)
        command(StreamReset, 32 + $urandom_range(0, 15), '0, $urandom_range(0, 5));
      if ($urandom_range(0, 3) == 0) begin
        while (frame_q.size() > 8) @(posedge clk);
      end
    end
    drain();
  endtask

  // Single errors under frame writes while the scrubber runs
  task automatic scrub_race();
    int corrections;
    int found;
    int flips;
    command(StreamWrite, 50, make_cfg(1, 1, 0, 32, 'hFF, 0));
    command(StreamWrite, 51, make_cfg(1, 0, 0, 4, 'hF0, 0));
    drain();
    cfg_scrub_enable = 1;
    corrections = 0;
    found = 0;
    flips = 0;
    fork
      begin
        for (int k = 0; k < 3000; k++) begin
          send(50, 0, 0, $urandom_range(0, 6));
          send(50, 1, k, $urandom_range(0, 2));
          if (k % 4 == 0) send(51, 0, 0, $urandom_range(0, 2));
          while (frame_q.size() > 6) @(posedge clk);
        end
      end
      begin
        for (int k = 0; k < 1500; k++) begin
          repeat ($urandom_range(1, 3)) @(posedge clk);
          // Fixed bit per word and lane, so a second flip before a rewrite undoes the first
          flip(50 + k % 2, k % 3, 3 + 7 * (k % 3));
          flips++;
        end
      end
      begin
        repeat (12000) begin
          @(posedge clk);
          if (dut.data_scrub && dut.any_single) found++;
          if (dut.correction_write) corrections++;
        end
      end
    join_any
    wait fork;
    drain();
    repeat (600) @(posedge clk);
    cfg_scrub_enable = 0;
    drain();
    $display("scrub race: %0d flips, %0d scrub reads found an error, %0d corrections written",
             flips, found, corrections);
    if (corrections == 0) fail("no scrub correction written under traffic");
    if (double_events != 0) fail("uncorrectable error reported from single flips");
    command(StreamRead, 50);
    command(StreamRead, 51);
    drain();
  endtask

  // A frame write placed at every offset around a scrub read that found a single error. The
  // scrubber's position only times the stimulus.
  task automatic scrub_race_directed();
    int found;
    int corrections;
    command(StreamWrite, 52, make_cfg(1, 0, 0, 4, 'h0F, 0));
    command(StreamWrite, 53, make_cfg(1, 1, 0, 4, 'hF0, 0));
    drain();
    found = 0;
    corrections = 0;
    cfg_scrub_enable = 1;
    for (int round = 0; round < 48; round++) begin
      int s;
      s = 52 + round % 2;
      flip(s, round % 3, 3 + 7 * (round % 3));
      do @(negedge clk); while (!(dut.scrub_go && dut.scrub_index == StreamW'(s - 2)));
      fork
        begin
          repeat (round % 12) @(negedge clk);
          send(s, 0, 0);
        end
        begin
          repeat (24) begin
            @(negedge clk);
            if (dut.data_scrub && dut.any_single) found++;
            if (dut.correction_write) corrections++;
          end
        end
      join
      drain();
      send(s, 0, 0);
      drain();
    end
    cfg_scrub_enable = 0;
    $display("scrub offsets: %0d scrub reads found an error, %0d corrections written", found,
             corrections);
    if (corrections == 0 || found == corrections) fail("scrub offsets did not meet frame writes");
    command(StreamRead, 52);
    command(StreamRead, 53);
    drain();
  endtask

  // Single and double errors, by flip and by injection, with exact event counts
  task automatic error_cases();
    int singles;
    int doubles;
    command(StreamWrite, 55, make_cfg(1, 1, 0, 8, 'h33, 0));
    command(StreamWrite, 56, make_cfg(1, 1, 1, 8, 'h0F, 0));
    for (int k = 0; k < 4; k++) begin
      send(55, 1, k);
      send(56, 1, k);
      send(56, 0, 0);
    end
    drain();

    // single error: corrected once, then gone after the frame's write
    singles = single_events;
    flip(55, 1, 10);
    send(55, 1, 4);
    send(55, 1, 5, 8);
    drain();
    if (single_events - singles != 1) fail("single error not counted once");

    // double error: the entry misses for frames and commands until written
    doubles = double_events;
    flip(56, 2, 5);
    flip(56, 2, 6);
    model[56].broken = 1;
    send(56, 1, 4);
    send(56, 0, 0);
    send(56, 1, 4);
    command(StreamRead, 56, '0, 12);
    drain();
    command(StreamReset, 56);
    send(56, 1, 5, 12);
    drain();
    if (double_events - doubles != 6) fail("double error not counted on every read");
    doubles = double_events;
    cfg_scrub_enable = 1;
    repeat (1200) @(posedge clk);
    cfg_scrub_enable = 0;
    drain();
    command(StreamRead, 56);
    drain();
    if (double_events == doubles) fail("scrubber did not report the uncorrectable word");
    command(StreamWrite, 56, make_cfg(1, 1, 0, 8, 'h0F, 0));
    send(56, 1, 9, 10);
    send(56, 1, 9);
    send(56, 0, 0);
    command(StreamRead, 56, '0, 10);
    drain();

    // injection through the port: a single on a WRITE, then a double
    singles = single_events;
    inj_double = 0;
    inj_req = 1;
    command(StreamWrite, 57, make_cfg(1, 0, 0, 8, 'h01, 0));
    while (!inj_done) @(posedge clk);
    inj_req = 0;
    drain();
    send(57, 0, 0, 4);
    send(57, 0, 0, 8);
    drain();
    if (single_events - singles != 1) fail("injected single error not counted once");

    doubles = double_events;
    inj_double = 1;
    inj_req = 1;
    command(StreamWrite, 58, make_cfg(1, 1, 0, 8, 'h01, 0));
    while (!inj_done) @(posedge clk);
    inj_req = 0;
    inj_double = 0;
    drain();
    model[58].broken = 1;
    send(58, 0, 0, 8);
    send(58, 1, 3, 8);
    command(StreamRead, 58, '0, 20);
    drain();
    if (double_events - doubles != 3) fail("injected double error not counted on every read");
    command(StreamWrite, 58, make_cfg(1, 1, 0, 8, 'h01, 0));
    send(58, 0, 0, 8);
    send(58, 1, 3, 8);
    send(58, 1, 3);
    command(StreamRead, 58, '0, 20);
    drain();
  endtask

  // Core reset in mid-traffic, then a frame and a command offered in the first cycle after it
  task automatic reset_cases();
    for (int k = 0; k < 60; k++) begin
      send(60 + k % 4, 1, k);
      send(60 + k % 4, 0, 0);
    end
    command(StreamWrite, 60, make_cfg(1, 1, 0, 8, 'hFF, 0));
    repeat (37) @(posedge clk);
    core_reset_start();
    send(61, 1, 1);
    send(61, 1, 1);
    command(StreamRead, 61);
    command(StreamWrite, 61, make_cfg(1, 1, 0, 8, 'hFF, 0));
    core_reset_end();
    send(61, 1, 2, 20);
    send(61, 1, 2);
    drain();
    read_all();
  endtask

  // WRITEs that change MATCH or HISTORY_LENGTH of a recovering stream, with and without a RESET
  // after them, and frames right behind the WRITE through the bypass
  task automatic config_changes();
    int s;
    s = 12;
    command(StreamWrite, s, make_cfg(0, 1, 1, 8, 'hFF, 0));
    command(StreamReset, s);
    drain();
    send(s, 1, 10);
    send(s, 1, 11);
    send(s, 1, 12);
    drain();
    command(StreamWrite, s, make_cfg(0, 1, 0, 8, 'hFF, 0));
    drain();
    send(s, 1, 12);
    send(s, 1, 12);
    send(s, 1, 13);
    send(s, 1, 11);
    send(s, 1, 13);
    drain();

    // match to vector and back, the frames in the cycles after the WRITE
    command(StreamWrite, s, make_cfg(0, 1, 1, 8, 'hFF, 0));
    send(s, 1, 14, 1);
    send(s, 1, 15);
    send(s, 1, 15);
    drain();
    command(StreamWrite, s, make_cfg(0, 1, 0, 4, 'hFF, 0));
    for (int k = 0; k < 3; k++) send(s, 1, 15);
    send(s, 1, 16);
    send(s, 1, 14);
    drain();

    // longer and shorter histories
    s = 13;
    command(StreamWrite, s, make_cfg(0, 1, 0, 2, 'hFF, 0));
    command(StreamReset, s);
    drain();
    for (int k = 20; k < 24; k++) send(s, 1, k);
    drain();
    command(StreamWrite, s, make_cfg(0, 1, 0, 8, 'hFF, 0));
    send(s, 1, 23);
    send(s, 1, 22);
    send(s, 1, 21);
    drain();
    command(StreamWrite, s, make_cfg(0, 1, 0, 1, 'hFF, 0));
    send(s, 1, 23);
    send(s, 1, 22);
    send(s, 1, 24);
    send(s, 1, 24);
    drain();

    // a RESET after the WRITE starts again with TakeAny
    command(StreamWrite, s, make_cfg(0, 1, 1, 8, 'hFF, 0));
    send(s, 1, 30);
    drain();
    command(StreamWrite, s, make_cfg(0, 1, 0, 8, 'hFF, 0));
    command(StreamReset, s);
    send(s, 1, 30);
    send(s, 1, 30);
    drain();
    command(StreamRead, 12);
    command(StreamRead, 13);
    drain();
  endtask

  // Match recovery never touches SequenceHistory, so it reads as the RESET or reset timeout left it
  task automatic match_history();
    command(StreamWrite, 5, make_cfg(0, 1, 1, 8, 'hFF, 1));
    command(StreamReset, 5);
    drain();
    time_hold = 1;
    send(5, 1, 7);
    drain();
    read_entry(5);
    if (last_read.take_any !== 1'b0 || last_read.history !== '0)
      fail($sformatf("match, first frame: TakeAny %b history %h, expected 0 and 0",
                     last_read.take_any, last_read.history));
    send(5, 1, 8);
    send(5, 1, 10);
    send(5, 1, 9);
    drain();
    set_time(now_ns + (TimeNsW'(1) << 20));
    send(5, 1, 30);
    drain();
    read_entry(5);
    if (last_read.resets !== 32'd1 || last_read.history !== '0)
      fail($sformatf("match, after the reset timeout: RESETS %0d history %h, expected 1 and 0",
                     last_read.resets, last_read.history));
    time_hold = 0;
  endtask

  // A WRITE keeps the vector history when the stream turns to match, and the reset timeout clears it
  task automatic match_timeout();
    command(StreamWrite, 6, make_cfg(0, 1, 0, 8, 'hFF, 1));
    command(StreamReset, 6);
    drain();
    time_hold = 1;
    send(6, 1, 3);
    send(6, 1, 4);
    send(6, 1, 6);
    drain();
    read_entry(6);
    if (last_read.history === '0) fail("vector: history still zero after three passes");
    command(StreamWrite, 6, make_cfg(0, 1, 1, 8, 'hFF, 1));
    drain();
    set_time(now_ns + (TimeNsW'(1) << 20));
    send(6, 1, 40);
    drain();
    read_entry(6);
    if (last_read.resets !== 32'd1 || last_read.take_any !== 1'b0 || last_read.history !== '0)
      fail($sformatf("match, after the reset timeout: RESETS %0d TakeAny %b history %h, expected 1 0 0",
                     last_read.resets, last_read.take_any, last_read.history));
    time_hold = 0;
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    frames_checked = 0;
    commands_checked = 0;
    discards_seen = 0;
    single_events = 0;
    double_events = 0;
    frame_wait = 0;
    cmd_wait = 0;
    time_hold = 0;
    port_flush = 0;
    case_record = 0;
    last_read = '0;
    now_ns = 64'h0000_0000_1234_0000;
    req_valid = 1'b0;
    cmd_valid = 1'b0;
    req = '0;
    cmd = '0;
    cfg_scrub_enable = 1'b0;
    inj_req = 1'b0;
    inj_double = 1'b0;
    model_init();

    // frames and a command wait at the ports while reset ends
    send(3, 1, 1);
    command(StreamRead, 3);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    drain();
    if (!init_done) fail("init not done");

    if (MATCH_TIMEOUT) begin
      match_timeout();
      if (errors == 0) $display("TEST PASSED");
      else $fatal(1, "%0d errors", errors);
      $finish;
    end

    if (MATCH_HISTORY) begin
      match_history();
      if (errors == 0) $display("TEST PASSED");
      else $fatal(1, "%0d errors", errors);
      $finish;
    end

    directed_recovery();
    config_changes();
    back_to_back();
    timeout_cases();
    file_cases();
    random_traffic(4000, 1);
    scrub_race();
    scrub_race_directed();
    error_cases();
    reset_cases();
    cfg_scrub_enable = 1;
    random_traffic(2000, 1);
    cfg_scrub_enable = 0;
    read_all();

    $display("frames %0d (%0d discarded), commands %0d, ecc events %0d single %0d double",
             frames_checked, discards_seen, commands_checked, single_events, double_events);
    if (frames_checked < 10000) fail("too few frames checked");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
