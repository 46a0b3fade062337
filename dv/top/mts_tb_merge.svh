// MAC merge part of the top-level testbench: line checks and the link partner's model

  // MAC merge reference
  import "DPI-C" function int mts_mm_decode_smd(
    int octet,
    output int index
  );
  import "DPI-C" function int mts_mm_decode_frag(int octet);
  import "DPI-C" function int mts_mm_smd(
    int kind,
    int index
  );
  import "DPI-C" function int mts_mm_min_fragment(int add_frag_size);
  import "DPI-C" function int mts_mm_blocking_bound(
    int variant,
    int add_frag_size
  );
  import "DPI-C" function int mts_mm_line_open(int variant);
  import "DPI-C" function void mts_mm_line_reset(int handle);
  import "DPI-C" function void mts_mm_line_abort(int handle);
  import "DPI-C" function void mts_mm_line_frag_size(
    int handle,
    int add_frag_size
  );
  import "DPI-C" function void mts_mm_line_octet(
    int handle,
    int value
  );
  import "DPI-C" function int mts_mm_line_packet(
    int handle,
    longint start,
    int gap,
    int line_error
  );
  import "DPI-C" function int mts_mm_line_kind(int handle);
  import "DPI-C" function int mts_mm_line_end(int handle);
  import "DPI-C" function int mts_mm_line_data(int handle);
  import "DPI-C" function int mts_mm_line_frames(int handle);
  import "DPI-C" function int mts_mm_line_frame_info(
    int handle,
    output int stream,
    output int length,
    output int status,
    output int fragments,
    output longint start
  );
  import "DPI-C" function int mts_mm_line_frame_byte(
    int handle,
    int position
  );
  import "DPI-C" function void mts_mm_line_frame_pop(int handle);
  import "DPI-C" function int mts_mm_rx_open();
  import "DPI-C" function void mts_mm_rx_reset(int handle);
  import "DPI-C" function void mts_mm_rx_enable(
    int handle,
    int p_enable
  );
  import "DPI-C" function void mts_mm_rx_octet(
    int handle,
    int value
  );
  import "DPI-C" function int mts_mm_rx_packet(
    int handle,
    int line_error
  );
  import "DPI-C" function int mts_mm_rx_frames(
    int handle,
    int stream
  );
  import "DPI-C" function int mts_mm_rx_frame_info(
    int handle,
    int stream,
    output int length,
    output int status
  );
  import "DPI-C" function int mts_mm_rx_frame_byte(
    int handle,
    int stream,
    int position
  );
  import "DPI-C" function void mts_mm_rx_frame_pop(
    int handle,
    int stream
  );
  import "DPI-C" function longint mts_mm_rx_counter(
    int handle,
    int which
  );
  import "DPI-C" function void mts_mm_enc_clear();
  import "DPI-C" function void mts_mm_enc_byte(int value);
  import "DPI-C" function void mts_mm_enc_cut(int position);
  import "DPI-C" function int mts_mm_enc_build(
    int kind,
    int frame_count,
    int first_frag_count,
    int bad_fcs
  );
  import "DPI-C" function int mts_mm_enc_length(int packet);
  import "DPI-C" function int mts_mm_enc_octet(
    int packet,
    int position
  );

  // Hold and release of the gate model
  import "DPI-C" function void mts_gate_entry_op(
    int port,
    int index,
    int op
  );
  import "DPI-C" function int mts_gate_hold(
    int port,
    longint at
  );
  import "DPI-C" function longint mts_gate_hold_since(
    int port,
    longint at,
    longint horizon
  );
  import "DPI-C" function longint mts_gate_release_before(
    int port,
    longint at,
    longint horizon
  );
  import "DPI-C" function longint mts_gate_next_hold(
    int port,
    longint at,
    longint horizon
  );
  import "DPI-C" function int mts_gate_hold_count(
    int port,
    longint from,
    longint to
  );

  // Model codes
  localparam int KindExpress = 0;
  localparam int KindStart = 1;
  localparam int KindContinue = 2;
  localparam int KindVerify = 3;
  localparam int KindRespond = 4;
  localparam int KindUnknown = 7;
  localparam int EndMcrc = 1;
  localparam int MergeOk = 0;
  localparam int MergeReceiveError = 2;
  localparam int CountFragRx = 0;
  localparam int CountAssemblyOk = 1;
  localparam int CountAssemblyError = 2;
  localparam int CountSmdError = 3;
  localparam int CountVerifySeen = 4;
  localparam int CountRespondSeen = 5;
  localparam int CountEventPreemptible = 7;

  // Expected state of preemption at a port, for the stream check of every frame
  localparam int ModeUnknown = 0;
  localparam int ModeInactive = 1;
  localparam int ModeActive = 2;

  function automatic string merge_findings(int findings);
    string text = "";
    string names[13] = '{
        "preamble",
        "unknown SMD",
        "frame count",
        "fragment count",
        "continuation without start",
        "inside a frame",
        "neither mCRC nor FCS",
        "short fragment",
        "short remainder",
        "gap under 12",
        "verify body",
        "express mCRC",
        "unfinished"
    };
    for (int i = 0; i < 13; i++) if (findings[i]) text = {text, " ", names[i]};
    return text;
  endfunction

  // Transmit line of one port through the merge model: every mPacket is checked, and the frames
  // it completes go to the scoreboard and the pcap file
  class mts_line_check;
    int port;
    int variant;
    int handle;
    int pcap;
    realtime byte_time;
    mailbox #(mts_frame) received;
    // Verify mPackets seen, for the link partner's answer
    mailbox #(int) verify_seen = new();
    // The line rules are errors once a test turns them on
    bit checks;
    int frag_size;
    bit after_reset = 1;
    realtime reset_at = -1;
    // The mPacket cut by a reset ends after it and must not carry its frame count over, so the
    // count starts again with the first mPacket that starts after the reset
    realtime count_restart_at = -1;
    int errors;
    // Hold: PTP ns = simulation ns + ptp_offset, the longest a preemptible octet may follow the
    // hold boundary while preemption is active, and the longest a paused fragment may wait after
    // the release while the line is idle
    bit hold_check;
    bit active;
    longint ptp_offset;
    realtime hold_bound;
    realtime hold_worst;
    realtime release_bound;
    realtime release_worst;
    int release_checks;
    realtime last_finish = -1;
    // Counts of what the line carried
    int express_starts;
    int preemptible_starts;
    int continuations;
    int verifies;
    int responds;
    // Fragments of the frame under assembly
    realtime assembly_sfd;
    realtime fragment_start[$];
    realtime fragment_end[$];

    function new(int port, int variant, int pcap, realtime byte_time,
                 mailbox#(mts_frame) received);
      this.port = port;
      this.variant = variant;
      this.pcap = pcap;
      this.byte_time = byte_time;
      this.received = received;
      handle = mts_mm_line_open(variant);
      if (handle < 0) $fatal(1, "no line handle left in the merge model for port %0d", port);
    endfunction

    function void reset(realtime at);
      mts_mm_line_reset(handle);
      after_reset = 1;
      reset_at = at;
      last_finish = -1;
      count_restart_at = at;
      fragment_start.delete();
      fragment_end.delete();
    endfunction

    // A core reset ends the frame on the line, and the frame count starts from 0 again as after
    // a transmit reset
    function void abort();
      mts_mm_line_abort(handle);
      count_restart_at = $realtime;
      fragment_start.delete();
      fragment_end.delete();
    endfunction

    function void error(string message);
      errors++;
      $error("port %0d transmit: %0s", port, message);
    endfunction

    // Preemptible octets from start to finish against the hold of the gate model
    function void check_hold(realtime start, realtime finish);
      if (!hold_check || !active) return;
      for (realtime at = start; ; at += 40ns) begin
        realtime now = at < finish ? at : finish;
        longint ptp = longint'(now / 1ns) + ptp_offset;
        longint since = mts_gate_hold_since(port, ptp, 100_000_000);
        if (since >= 0) begin
          realtime late = (ptp - since) * 1ns;
          if (late > hold_worst) hold_worst = late;
          if (late > hold_bound) begin
            error($sformatf(
                  "preemptible octet at PTP %0d ns, %0.1f ns after the hold was set at %0d ns, bound %0.1f ns",
                  ptp, late / 1ns, since, hold_bound / 1ns));
            return;
          end
        end
        if (now >= finish) return;
      end
    endfunction

    // A continuation that is the first mPacket after a release, on a line idle since before the
    // release, waited only for the release
    function void check_release(realtime start);
      longint start_ptp;
      longint idle_ptp;
      longint release_at;
      if (!hold_check || !active || last_finish < 0) return;
      start_ptp = longint'(start / 1ns) + ptp_offset;
      idle_ptp = longint'((last_finish + 12 * byte_time) / 1ns) + ptp_offset;
      if (idle_ptp >= start_ptp) return;
      release_at = mts_gate_release_before(port, start_ptp, start_ptp - idle_ptp);
      if (release_at < idle_ptp) return;
      release_checks++;
      if ((start_ptp - release_at) * 1ns > release_worst) release_worst = (start_ptp - release_at) * 1ns;
      if ((start_ptp - release_at) * 1ns > release_bound)
        error($sformatf(
              "continuation at PTP %0d ns, %0d ns after the release at %0d ns on an idle line, bound %0.1f ns",
              start_ptp, start_ptp - release_at, release_at, release_bound / 1ns));
    endfunction

    // One mPacket from its first preamble octet, with the time of its SMD and of its last octet
    function void packet(const ref byte unsigned octets[$], input realtime start,
                         input realtime smd_time, input realtime finish, input bit line_error,
                         input int gap);
      int findings;
      int kind;
      bit cut = reset_at >= 0 && start <= reset_at && finish >= reset_at - 2 * byte_time;
      if (count_restart_at >= 0 && start > count_restart_at) begin
        mts_mm_line_reset(handle);
        count_restart_at = -1;
      end
      foreach (octets[i]) mts_mm_line_octet(handle, octets[i]);
      mts_mm_line_frag_size(handle, frag_size);
      findings = mts_mm_line_packet(handle, longint'(start / 1ns), after_reset ? -1 : gap,
                                    line_error);
      after_reset = 0;
      kind = mts_mm_line_kind(handle);
      if (cut) findings = 0;
      if (checks && findings != 0)
        error($sformatf(
              "mPacket of kind %0d, %0d octets, at %0.1f ns:%0s",
              kind,
              octets.size(),
              start / 1ns,
              merge_findings(
                  findings
              )
              ));
      case (kind)
        KindExpress: express_starts++;
        KindStart: begin
          preemptible_starts++;
          assembly_sfd = smd_time;
          fragment_start.delete();
          fragment_end.delete();
        end
        KindContinue: continuations++;
        KindVerify: begin
          verifies++;
          void'(verify_seen.try_put(1));
        end
        KindRespond: responds++;
        default: ;
      endcase
      if (kind == KindStart || kind == KindContinue) begin
        fragment_start.push_back(start);
        fragment_end.push_back(finish);
        if (!cut) check_hold(start, finish);
        if (!cut && kind == KindContinue) check_release(start);
      end
      last_finish = finish;
      collect(smd_time, finish, line_error);
    endfunction

    // Frames that the model completed
    function void collect(realtime smd_time, realtime finish, bit line_error);
      while (mts_mm_line_frames(handle) != 0) begin
        mts_frame frame = new();
        int stream;
        int length;
        int status;
        int fragments;
        longint start;
        void'(mts_mm_line_frame_info(handle, stream, length, status, fragments, start));
        for (int i = 0; i < length; i++) frame.data.push_back(8'(mts_mm_line_frame_byte(handle, i)));
        mts_mm_line_frame_pop(handle);
        frame.port = port;
        frame.stream = stream;
        frame.fragments = fragments;
        frame.sfd_time = stream == 0 ? smd_time : assembly_sfd;
        frame.end_time = finish;
        frame.error = line_error;
        if (stream != 0) begin
          frame.fragment_start = fragment_start;
          frame.fragment_end = fragment_end;
        end else begin
          frame.fragment_start.push_back(smd_time);
          frame.fragment_end.push_back(finish);
        end
        // tshark takes a frame under 18 octets, which only a reset leaves, as malformed
        if (frame.data.size() >= 18) begin
          for (int i = 0; i < frame.data.size(); i++) mts_pcap_byte(pcap, frame.data[i]);
          mts_pcap_frame(pcap, longint'(frame.sfd_time), expect_line(frame.data, frame.error));
        end
        void'(received.try_put(frame));
      end
    endfunction
  endclass
