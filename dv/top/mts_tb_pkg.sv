// Top-level testbench classes: drivers, monitors, scoreboard, scenarios and upsets
package mts_tb_pkg;

  `include "mts_tb_regs.svh"

  // Reference model
  import "DPI-C" function void mts_model_init(int variant);
  import "DPI-C" function void mts_model_core_reset();
  import "DPI-C" function void mts_port_default(
    int port,
    int mask,
    int traffic_class,
    int vid
  );
  import "DPI-C" function void mts_port_enable(
    int port,
    int enabled
  );
  import "DPI-C" function void mts_port_pcp_map(
    int port,
    int pcp,
    int traffic_class
  );
  import "DPI-C" function void mts_port_quota(
    int port,
    int cells
  );
  import "DPI-C" function void mts_queue_limit(
    int port,
    int traffic_class,
    int depth
  );
  import "DPI-C" function int mts_queue_used(
    int port,
    int traffic_class
  );
  import "DPI-C" function int mts_free_cells();
  import "DPI-C" function int mts_fdb_insert(
    longint address,
    int vid,
    int mask,
    int stream_valid,
    int stream
  );
  import "DPI-C" function int mts_fdb_delete(
    longint address,
    int vid
  );
  import "DPI-C" function void mts_stream_config(
    int stream,
    int generation,
    int recovery,
    int algorithm,
    int history_length,
    longint reset_timeout,
    int rtag_mask
  );
  import "DPI-C" function longint mts_stream_counter(
    int stream,
    int which
  );
  import "DPI-C" function void mts_stream_reset(int stream);
  import "DPI-C" function void mts_rx_start(int port);
  import "DPI-C" function void mts_rx_byte(
    int port,
    int value
  );
  import "DPI-C" function int mts_rx_end(
    int port,
    int receive_error,
    longint now
  );
  import "DPI-C" function int mts_last_drop();
  import "DPI-C" function int mts_next_copy();
  import "DPI-C" function int mts_copy_egress(int handle);
  import "DPI-C" function int mts_copy_ingress(int handle);
  import "DPI-C" function int mts_copy_class(int handle);
  import "DPI-C" function int mts_copy_length(int handle);
  import "DPI-C" function int mts_copy_byte(
    int handle,
    int index
  );
  import "DPI-C" function int mts_copy_ptp(int handle);
  import "DPI-C" function int mts_copy_correction_offset(int handle);
  import "DPI-C" function int mts_copy_rtag_action(int handle);
  import "DPI-C" function longint mts_copy_admission(int handle);
  import "DPI-C" function void mts_copy_retire(
    int handle,
    int outcome
  );
  import "DPI-C" function void mts_tx_reset(
    int port,
    int asserted
  );
  import "DPI-C" function void mts_rx_reset(
    int port,
    int asserted
  );
  import "DPI-C" function void mts_rx_cut(
    int port,
    int bytes
  );
  import "DPI-C" function longint mts_counter(
    int port,
    int which
  );
  import "DPI-C" function longint mts_queue_drops(
    int port,
    int traffic_class
  );
  import "DPI-C" function longint mts_correction(
    longint ingress_stamp,
    longint egress_stamp,
    longint ingress_latency,
    longint egress_latency
  );
  import "DPI-C" function void mts_upset_ram(
    int ram,
    int bits
  );
  import "DPI-C" function void mts_upset_tmr(int which);
  import "DPI-C" function int mts_fdb_hash(
    longint address,
    int vid
  );
  import "DPI-C" function longint mts_ram_single(int ram);
  import "DPI-C" function longint mts_ram_double(int ram);
  import "DPI-C" function longint mts_tmr_corrections(int which);

  // Gate compliance
  import "DPI-C" function void mts_gate_clear();
  import "DPI-C" function void mts_gate_entry(
    int port,
    int index,
    int gates,
    longint interval
  );
  import "DPI-C" function void mts_gate_admin(
    int port,
    longint base,
    longint cycle,
    int length
  );
  import "DPI-C" function void mts_gate_activate(
    int port,
    longint change_time
  );
  import "DPI-C" function int mts_gate_check(
    int port,
    int traffic_class,
    longint start,
    longint wire_time,
    longint guard,
    longint slack
  );
  import "DPI-C" function int mts_gate_open(
    int port,
    int traffic_class,
    longint at
  );
  import "DPI-C" function longint mts_gate_earliest(
    int port,
    int traffic_class,
    longint from,
    longint need,
    longint horizon
  );

  // pcap files
  import "DPI-C" function int mts_pcap_open(string path);
  import "DPI-C" function void mts_pcap_byte(
    int handle,
    int value
  );
  import "DPI-C" function void mts_pcap_frame(
    int handle,
    longint time_ns,
    string expectation
  );
  import "DPI-C" function void mts_pcap_close_all();

  // Model encodings
  localparam int CountRxFrames = 0;
  localparam int CountTxFrames = 1;
  localparam int CountDropBase = 2;
  localparam int CountRxBytes = 14;
  localparam int DropFcs = 1;
  localparam int DropRxError = 2;
  localparam int DropRunt = 3;
  localparam int DropOversize = 4;
  localparam int DropBufferFull = 5;
  localparam int DropQuota = 6;
  localparam int DropNoDest = 7;
  localparam int DropFrer = 8;
  localparam int DropFlush = 9;
  localparam int DropLinkDown = 10;
  localparam int DropUncorrectable = 11;
  localparam int NumDropReasons = 12;
  localparam int RetireSent = 0;
  localparam int RetireLinkDown = 1;
  localparam int RetireFlush = 2;
  localparam int RetireAborted = 3;

  localparam int MaxPorts = 8;
  localparam int NumClasses = 8;

  // One frame as bytes after the SFD, FCS included
  class mts_frame;
    byte unsigned data[$];
    int port;
    realtime sfd_time;
    realtime end_time;
    bit error;
    int error_at = -1;
    bit ignore;
    int start_lane;
    // Stream and fragments as the MAC merge sublayer sent or received them
    int stream;
    int fragments = 1;
    realtime fragment_start[$];
    realtime fragment_end[$];

    function int length();
      return data.size();
    endfunction

    function string describe(int count = 24);
      string text = $sformatf("%0d bytes:", data.size());
      for (int i = 0; i < data.size() && i < count; i++) text = {text, $sformatf(" %02x", data[i])};
      return text;
    endfunction
  endclass

  // CRC-32 of Ethernet, bitwise, for the frames the testbench builds
  function automatic bit [31:0] ethernet_crc(const ref byte unsigned data[$], input int length);
    bit [31:0] crc = '1;
    for (int i = 0; i < length; i++) begin
      crc ^= 32'(data[i]);
      for (int bit_index = 0; bit_index < 8; bit_index++)
      crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  function automatic void append_fcs(ref byte unsigned data[$]);
    bit [31:0] fcs = ethernet_crc(data, data.size());
    for (int i = 0; i < 4; i++) data.push_back(fcs[8*i+:8]);
  endfunction

  // Random frame description, sized and filled after randomization
  class mts_frame_spec;
    rand int unsigned length;
    rand bit [47:0] destination;
    rand bit ctag;
    rand bit [2:0] pcp;
    rand bit [11:0] vid;
    rand bit [15:0] ethertype;
    rand bit [7:0] seed;
    byte unsigned data[$];

    constraint size_c {length inside {[64 : 2000]};}
    constraint type_c {ethertype inside {16'h0800, 16'h88B5, 16'h1234};}

    function void post_randomize();
      build();
    endfunction

    function void build();
      data.delete();
      for (int i = 5; i >= 0; i--) data.push_back(destination[8*i+:8]);
      data.push_back(8'h02);
      data.push_back(8'h00);
      data.push_back(8'h5E);
      data.push_back(seed);
      data.push_back(8'h00);
      data.push_back(8'h01);
      if (ctag) begin
        data.push_back(8'h81);
        data.push_back(8'h00);
        data.push_back({pcp, 1'b0, vid[11:8]});
        data.push_back(vid[7:0]);
      end
      data.push_back(ethertype[15:8]);
      data.push_back(ethertype[7:0]);
      while (data.size() < length - 4) data.push_back(8'(data.size() * 7 + seed));
      append_fcs(data);
    endfunction
  endclass

  // GMII receive side of one port: the testbench sends frames into the switch
  class mts_gmii_driver;
    virtual mts_gmii_if vif;
    int port;
    int ifg_bytes = 12;
    int pcap;
    bit cut_requested;
    mailbox #(mts_frame) sent = new();

    function new(virtual mts_gmii_if vif, int port, int pcap);
      this.vif  = vif;
      this.port = port;
      this.pcap = pcap;
    endfunction

    task idle(int cycles);
      repeat (cycles) begin
        @(posedge vif.clk);
        vif.enable <= 1'b0;
        vif.error  <= 1'b0;
        vif.data   <= 8'h00;
      end
    endtask

    // Preamble, SFD, frame bytes with rx_er at error_at if set, then the IFG
    // A receive reset during the frame (cut_requested) makes the MAC drop it as a receive error
    task send(mts_frame frame, int preamble = 7);
      int cut_at = -1;
      for (int i = 0; i < preamble + 1 + frame.data.size(); i++) begin
        @(posedge vif.clk);
        if (cut_requested && cut_at < 0) cut_at = i - preamble - 1;
        vif.enable <= 1'b1;
        if (i < preamble) vif.data <= 8'h55;
        else if (i == preamble) begin
          vif.data <= 8'hD5;
          frame.sfd_time = $realtime;
        end else vif.data <= frame.data[i-preamble-1];
        vif.error <= frame.error && i - preamble - 1 == frame.error_at;
      end
      frame.end_time = $realtime;
      frame.port = port;
      if (cut_at >= 0 || cut_requested) begin
        frame.ignore  = 1;
        cut_requested = 0;
        if (cut_at > 0) mts_rx_cut(port, cut_at);
      end
      idle(ifg_bytes);
      for (int i = 0; i < frame.data.size(); i++) mts_pcap_byte(pcap, frame.data[i]);
      // The pcap holds the bytes without the receive error, so tshark judges their FCS alone
      mts_pcap_frame(pcap, longint'(frame.sfd_time), expect_line(frame.data, 0));
      sent.put(frame);
    endtask

    // An mPacket of the link partner, preamble and SMD included, with rx_er at error_at if set
    task send_packet(mts_frame frame);
      frame.sfd_time = -1;
      foreach (frame.data[i]) begin
        @(posedge vif.clk);
        vif.enable <= 1'b1;
        vif.data   <= frame.data[i];
        vif.error  <= frame.error && i == frame.error_at;
        if (frame.sfd_time < 0 && frame.data[i] != 8'h55) frame.sfd_time = $realtime;
      end
      frame.end_time = $realtime;
      frame.port = port;
      idle(ifg_bytes);
    endtask
  endclass

  // Expected tshark fields of one frame: length, FCS status, R-TAG sequence, PTP type and id,
  // UDP checksum, -1 where the field is absent
  function automatic string expect_line(const ref byte unsigned data[$], input bit aborted);
    int offset = 12;
    int rtag_sequence = -1;
    int message = -1;
    int identifier = -1;
    int checksum = -1;
    bit [31:0] fcs;
    bit good;
    int type_at;
    int length = data.size();
    if (length == 0) return "0 -1 -1 -1 -1 -1";
    if (length < 18) return $sformatf("%0d 0 -1 -1 -1 -1", length);
    fcs  = ethernet_crc(data, length - 4);
    good = fcs == {data[length-1], data[length-2], data[length-3], data[length-4]};
    if ({data[offset], data[offset+1]} == 16'h8100) offset += 4;
    if ({data[offset], data[offset+1]} == 16'hF1C1 && length >= offset + 10) begin
      rtag_sequence = {data[offset+4], data[offset+5]};
      offset += 6;
    end
    type_at = offset;
    // tshark reads every PTP header on L2 as version 2, a UDP one of version 1 as PTPv1, and
    // leaves an IPv4 fragment without its other fragments undissected
    if ({data[type_at], data[type_at+1]} == 16'h88F7 && length >= type_at + 2 + 34 + 4) begin
      message = data[type_at+2] & 8'h0F;
      identifier = {data[type_at+32], data[type_at+33]};
    end else if ({data[type_at], data[type_at+1]} == 16'h0800 && length >= type_at + 2 + 62 &&
                 data[type_at+2] == 8'h45 && data[type_at+11] == 17 &&
                 {data[type_at+8][5:0], data[type_at+9]} == 0 &&
                 {data[type_at+24], data[type_at+25]} == 16'd319) begin
      checksum = {data[type_at+28], data[type_at+29]};
      if (data[type_at+31][3:0] == 2) begin
        message = data[type_at+30] & 8'h0F;
        identifier = {data[type_at+60], data[type_at+61]};
      end
    end
    return $sformatf(
        "%0d %0d %0d %0d %0d %0d",
        length,
        good && !aborted,
        rtag_sequence,
        message,
        identifier,
        checksum
    );
  endfunction

  `include "mts_tb_merge.svh"

  // GMII transmit side of one port: frames leaving the switch
  class mts_gmii_monitor;
    virtual mts_gmii_if vif;
    int port;
    int pcap;
    mailbox #(mts_frame) received = new();
    int errors;
    // Set by the preemption tests: every mPacket goes through the merge model instead
    mts_line_check line;
    realtime last_end = -1;

    // One mPacket, from the edge that shows its first octet
    task merge_packet();
      byte unsigned octets[$];
      realtime start = $realtime;
      realtime smd = -1;
      realtime last = start;
      bit line_error = 0;
      int gap = last_end < 0 ? 1 << 20 : int'((start - last_end) / line.byte_time);
      while (vif.enable === 1'b1) begin
        if (smd < 0 && vif.data != 8'h55) smd = $realtime;
        octets.push_back(vif.data);
        if (vif.error === 1'b1) line_error = 1;
        last = $realtime;
        @(posedge vif.clk);
      end
      last_end = $realtime;
      line.packet(octets, start, smd < 0 ? start : smd, last, line_error, gap);
    endtask

    function new(virtual mts_gmii_if vif, int port, int pcap);
      this.vif  = vif;
      this.port = port;
      this.pcap = pcap;
    endfunction

    task run();
      forever begin
        mts_frame frame = new();
        int preamble = 0;
        bit started = 0;
        frame.port = port;
        @(posedge vif.clk iff vif.enable === 1'b1);
        if (line != null) begin
          merge_packet();
          continue;
        end
        while (vif.enable === 1'b1) begin
          if (!started) begin
            if (vif.data == 8'h55) preamble++;
            else if (vif.data == 8'hD5) begin
              started = 1;
              frame.sfd_time = $realtime;
            end else begin
              $error("port %0d transmit: byte %02x in the preamble", port, vif.data);
              errors++;
            end
          end else begin
            frame.data.push_back(vif.data);
          end
          if (vif.error === 1'b1) frame.error = 1;
          @(posedge vif.clk);
        end
        frame.end_time = $realtime;
        if (preamble != 7) begin
          $error("port %0d transmit: preamble of %0d bytes", port, preamble);
          errors++;
        end
        for (int i = 0; i < frame.data.size(); i++) mts_pcap_byte(pcap, frame.data[i]);
        mts_pcap_frame(pcap, longint'(frame.sfd_time), expect_line(frame.data, frame.error));
        received.put(frame);
      end
    endtask
  endclass

  // XGMII receive side of one port. A frame starts with /S/ in lane 0, or in lane 4 where lane4
  // allows it, or in the lane that force_lane names, after at least ifg_bytes idle bytes counted
  // from the /T/.
  class mts_xgmii_driver;
    virtual mts_xgmii_if vif;
    int port;
    int pcap;
    int ifg_bytes = 12;
    bit lane4;
    int force_lane = -1;
    byte unsigned error_code;
    bit cut_requested;
    bit busy;
    bit started;
    int terminate_lane;
    realtime terminate_time;
    realtime period;

    function new(virtual mts_xgmii_if vif, int port, int pcap);
      this.vif  = vif;
      this.port = port;
      this.pcap = pcap;
    endfunction

    task idle(int cycles);
      repeat (cycles) begin
        @(posedge vif.clk);
        vif.data <= {8{8'h07}};
        vif.control <= 8'hFF;
      end
    endtask

    // Idle bytes ahead of lane 0 of the word driven at this edge, counted from the /T/
    function int gap_bytes();
      int words;
      if (!started) return 1 << 20;
      // A cast to int rounds to the nearest edge
      words = int'(($realtime - terminate_time) / period);
      return 8 - terminate_lane + 8 * (words - 1);
    endfunction

    // A control character at error_at replaces a data byte (/E/ unless error_code names another),
    // and error_at at the frame's length replaces the /T/ with an idle, so the frame ends without
    // a terminate
    task send(mts_frame frame);
      byte unsigned lanes[$];
      int control[$];
      int lane = -1;
      int cut_at = -1;
      realtime first_edge;
      busy = 1;
      @(posedge vif.clk);
      while (lane < 0) begin
        int gap = gap_bytes();
        if (force_lane > 0 && force_lane != 4) begin
          if (gap + force_lane >= ifg_bytes) lane = force_lane;
        end else if (force_lane != 4 && gap >= ifg_bytes) lane = 0;
        else if ((lane4 || force_lane == 4) && gap + 4 >= ifg_bytes) lane = 4;
        if (lane < 0) begin
          vif.data <= {8{8'h07}};
          vif.control <= 8'hFF;
          @(posedge vif.clk);
        end
      end
      repeat (lane) begin
        lanes.push_back(8'h07);
        control.push_back(1);
      end
      lanes.push_back(8'hFB);
      control.push_back(1);
      repeat (6) begin
        lanes.push_back(8'h55);
        control.push_back(0);
      end
      lanes.push_back(8'hD5);
      control.push_back(0);
      foreach (frame.data[i]) begin
        bit error = frame.error && i == frame.error_at;
        lanes.push_back(!error ? frame.data[i] : error_code != 0 ? error_code : 8'hFE);
        control.push_back(error);
      end
      terminate_lane = lanes.size() % 8;
      lanes.push_back(frame.error && frame.error_at >= frame.data.size() ? 8'h07 : 8'hFD);
      control.push_back(1);
      while (lanes.size() % 8) begin
        lanes.push_back(8'h07);
        control.push_back(1);
      end

      for (int word = 0; word < lanes.size() / 8; word++) begin
        if (word > 0) @(posedge vif.clk);
        if (word == 0) begin
          frame.sfd_time = $realtime;
          first_edge = $realtime;
        end
        if (word == 1) period = $realtime - first_edge;
        if (cut_requested && cut_at < 0) cut_at = 8 * word - lane - 8;
        for (int index = 0; index < 8; index++) begin
          vif.data[8*index+:8] <= lanes[8*word+index];
          vif.control[index]   <= control[8*word+index][0];
        end
      end
      terminate_time = $realtime;
      started = 1;
      frame.start_lane = lane;
      frame.end_time = $realtime;
      frame.port = port;
      if (cut_at >= 0 || cut_requested) begin
        frame.ignore  = 1;
        cut_requested = 0;
        if (cut_at > 0) mts_rx_cut(port, cut_at);
      end
      for (int i = 0; i < frame.data.size(); i++) mts_pcap_byte(pcap, frame.data[i]);
      mts_pcap_frame(pcap, longint'(frame.sfd_time), expect_line(frame.data, 0));

      // The line goes idle at the next edge unless another frame follows at once
      busy = 0;
      fork
        begin
          @(posedge vif.clk);
          if (!busy) begin
            vif.data <= {8{8'h07}};
            vif.control <= 8'hFF;
          end
        end
      join_none
    endtask

    // An mPacket of the link partner, preamble and SMD included, the /S/ in place of its first
    // octet. A control character /E/ replaces the octet at error_at if error is set.
    task send_packet(mts_frame frame);
      byte unsigned lanes[$];
      int control[$];
      int lane = -1;
      busy = 1;
      @(posedge vif.clk);
      while (lane < 0) begin
        int gap = gap_bytes();
        if (gap >= ifg_bytes) lane = 0;
        else if (lane4 && gap + 4 >= ifg_bytes) lane = 4;
        if (lane < 0) begin
          vif.data <= {8{8'h07}};
          vif.control <= 8'hFF;
          @(posedge vif.clk);
        end
      end
      repeat (lane) begin
        lanes.push_back(8'h07);
        control.push_back(1);
      end
      lanes.push_back(8'hFB);
      control.push_back(1);
      for (int i = 1; i < frame.data.size(); i++) begin
        bit error = frame.error && i == frame.error_at;
        lanes.push_back(error ? 8'hFE : frame.data[i]);
        control.push_back(error);
      end
      terminate_lane = lanes.size() % 8;
      lanes.push_back(8'hFD);
      control.push_back(1);
      while (lanes.size() % 8) begin
        lanes.push_back(8'h07);
        control.push_back(1);
      end
      for (int word = 0; word < lanes.size() / 8; word++) begin
        if (word > 0) @(posedge vif.clk);
        if (word == 0) frame.sfd_time = $realtime;
        if (word == 1) period = $realtime - frame.sfd_time;
        for (int index = 0; index < 8; index++) begin
          vif.data[8*index+:8] <= lanes[8*word+index];
          vif.control[index]   <= control[8*word+index][0];
        end
      end
      terminate_time = $realtime;
      started = 1;
      frame.start_lane = lane;
      frame.end_time = $realtime;
      frame.port = port;
      busy = 0;
      fork
        begin
          @(posedge vif.clk);
          if (!busy) begin
            vif.data <= {8{8'h07}};
            vif.control <= 8'hFF;
          end
        end
      join_none
    endtask
  endclass

  // XGMII transmit side of one port: frames leaving the switch
  class mts_xgmii_monitor;
    virtual mts_xgmii_if vif;
    int port;
    int pcap;
    mailbox #(mts_frame) received = new();
    int errors;
    int min_gap = 1 << 30;
    // Set by the preemption tests: every mPacket goes through the merge model instead
    mts_line_check line;
    byte unsigned merge_octets[$];
    bit merge_active;
    bit merge_error;
    realtime merge_start;
    realtime merge_smd;
    int merge_idle = 1 << 20;

    function void merge_end(bit line_error);
      merge_active = 0;
      line.packet(merge_octets, merge_start, merge_smd < 0 ? merge_start : merge_smd, $realtime,
                  line_error, merge_idle);
      merge_octets.delete();
      merge_idle = 1;
    endfunction

    // One word of the line through the merge model. The /S/ stands for the first preamble octet.
    function void merge_word();
      for (int lane = 0; lane < 8; lane++) begin
        byte unsigned value = vif.data[8*lane+:8];
        bit control = vif.control[lane];
        if (!merge_active) begin
          if (control && value == 8'hFB) begin
            if (lane != 0) line.error($sformatf("/S/ in lane %0d", lane));
            merge_active = 1;
            merge_start = $realtime;
            merge_smd = -1;
            merge_octets.push_back(8'h55);
          end else if (control && value == 8'h07) begin
            merge_idle++;
          end else if (merge_idle < (1 << 20)) begin
            line.error($sformatf("%02x (control %0d) between mPackets", value, control));
          end
        end else if (control && value == 8'h07) begin
          // Idles inside an mPacket: a transmit reset cut it
          merge_end(1);
        end else if (control) begin
          if (value == 8'hFD || value == 8'hFE) merge_end(value == 8'hFE);
          else line.error($sformatf("control %02x inside an mPacket", value));
        end else begin
          if (merge_smd < 0 && value != 8'h55) merge_smd = merge_start;
          merge_octets.push_back(value);
        end
      end
    endfunction

    function new(virtual mts_xgmii_if vif, int port, int pcap);
      this.vif  = vif;
      this.port = port;
      this.pcap = pcap;
    endfunction

    // Every frame starts with /S/ in lane 0, six bytes 0x55 and the SFD, and at least 12 idle
    // bytes, the /T/ among them, stand between two frames
    task run();
      mts_frame frame;
      bit active = 0;
      int preamble = 0;
      int idle_bytes = 0;
      bit seen_end = 0;
      // The line is judged from its first idle, because a simulator without unknown values shows
      // zeros before the transmit reset has reached the MAC
      bit line_up = 0;
      forever begin
        @(posedge vif.clk);
        if (line != null && !active) begin
          merge_word();
          continue;
        end
        for (int lane = 0; lane < 8; lane++) begin
          byte unsigned value = vif.data[8*lane+:8];
          bit control = vif.control[lane];
          if (!active) begin
            if (control && value == 8'hFB) begin
              if (lane != 0) begin
                $error("port %0d transmit: /S/ in lane %0d", port, lane);
                errors++;
              end
              if (seen_end && idle_bytes < 12) begin
                $error("port %0d transmit: %0d idle bytes between frames", port, idle_bytes);
                errors++;
              end
              if (seen_end && idle_bytes < min_gap) min_gap = idle_bytes;
              active = 1;
              preamble = 0;
              frame = new();
              frame.port = port;
              frame.sfd_time = $realtime;
            end else if (control && value == 8'h07) begin
              idle_bytes++;
              line_up = 1;
            end else if (line_up) begin
              $error("port %0d transmit: %02x (control %0d) between frames", port, value, control);
              errors++;
            end
          end else if (control && value == 8'h07) begin
            // Idles inside a frame: a transmit reset cut it, and the scoreboard judges the rest
            active = 0;
            seen_end = 0;
            idle_bytes = 1;
            frame.end_time = $realtime;
            received.put(frame);
          end else if (preamble < 7) begin
            if (control || value != (preamble == 6 ? 8'hD5 : 8'h55)) begin
              $error("port %0d transmit: %02x (control %0d) in preamble byte %0d", port, value,
                     control, preamble + 1);
              errors++;
            end
            preamble++;
          end else if (control) begin
            if (value == 8'hFE) frame.error = 1;
            if (value == 8'hFD || value == 8'hFE) begin
              active = 0;
              seen_end = 1;
              idle_bytes = 1;
              frame.end_time = $realtime;
              for (int i = 0; i < frame.data.size(); i++) mts_pcap_byte(pcap, frame.data[i]);
              mts_pcap_frame(pcap, longint'(frame.sfd_time), expect_line(frame.data, frame.error));
              received.put(frame);
            end else begin
              $error("port %0d transmit: control %02x inside a frame", port, value);
              errors++;
            end
          end else begin
            frame.data.push_back(value);
          end
        end
      end
    endtask
  endclass

  // APB master with a bound on wait states
  class mts_apb_driver;
    virtual mts_apb_if vif;
    int max_wait = 100000;
    // The timestamp poller of the preemption tests shares the bus with the test
    semaphore lock = new(1);

    function new(virtual mts_apb_if vif);
      this.vif = vif;
    endfunction

    task automatic access (bit write, logic [15:0] address, logic [31:0] wdata,
                           output logic [31:0] rdata, output bit error);
      int waited = 0;
      lock.get();
      @(posedge vif.clk);
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= address;
      vif.pwdata <= wdata;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      do begin
        @(posedge vif.clk);
        if (++waited > max_wait)
          $fatal(1, "APB access to %04x: no pready in %0d cycles", address, max_wait);
      end while (vif.pready !== 1'b1);
      rdata = vif.prdata;
      error = vif.pslverr;
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      lock.put();
    endtask

    task automatic write(logic [15:0] address, logic [31:0] data, bit expect_error = 0);
      logic [31:0] unused;
      bit error;
      access (1, address, data, unused, error);
      if (error != expect_error)
        $error(
            "APB write %04x = %08x: pslverr %0d, expected %0d", address, data, error, expect_error
        );
    endtask

    task automatic read(logic [15:0] address, output logic [31:0] data);
      bit error;
      access (0, address, 0, data, error);
      if (error) $error("APB read %04x: pslverr", address);
    endtask
  endclass

  // Register-level operations on the switch, mirrored into the model
  class mts_switch_config;
    mts_apb_driver apb;
    int ports;

    function new(mts_apb_driver apb, int ports);
      this.apb   = apb;
      this.ports = ports;
    endfunction

    function logic [15:0] port_register(int port, logic [15:0] offset);
      return RegPortBase + 16'(port) * RegPortStride + offset;
    endfunction

    function logic [15:0] gcl_register(int port, logic [15:0] offset);
      return RegGclBase + 16'(port) * RegGclStride + offset;
    endfunction

    function logic [15:0] counter_register(int port, logic [15:0] offset);
      return RegCounterBase + 16'(port) * RegCounterStride + offset;
    endfunction

    task enable_ports();
      for (int port = 0; port < ports; port++) port_default(port, (1 << ports) - 1, 0, 0);
    endtask

    task port_default(int port, int mask, int traffic_class, int vid = 0);
      apb.write(port_register(port, PortControl), {
                4'(0), 12'(vid), 9'(0), 3'(traffic_class), 4'b0001});
      apb.write(port_register(port, PortDefaultMask), mask);
      mts_port_default(port, mask, traffic_class, vid);
      mts_port_enable(port, 1);
    endtask

    task port_quota(int port, int cells);
      apb.write(port_register(port, PortQuota), cells);
      mts_port_quota(port, cells);
    endtask

    // Latencies are signed, ns in 31:16 and 2^-16 ns in 15:0
    task port_latency(int port, logic [31:0] receive, logic [31:0] transmit);
      apb.write(port_register(port, PortRxLatency), receive);
      apb.write(port_register(port, PortTxLatency), transmit);
    endtask

    // One timestamp FIFO entry: valid, messageType, sequenceId and the residence stamp
    task automatic stamp_pop(int port, bit transmit, output bit valid, output int message_type,
                             output int sequence_id, output longint residence);
      logic [15:0] base = RegStampBase + 16'(port) * RegStampStride + (transmit ? StampTransmit : 16'h0);
      logic [31:0] info;
      logic [31:0] fraction;
      logic [31:0] nanoseconds;
      apb.read(base, info);
      apb.read(base + 16'h0C, fraction);
      apb.read(base + 16'h10, nanoseconds);
      valid = info[31];
      message_type = info[19:16];
      sequence_id = info[15:0];
      residence = {nanoseconds, fraction[15:0]};
    endtask

    task queue_limit(int port, int traffic_class, int depth);
      apb.write(port_register(port, PortQueueLimit + 16'(4 * traffic_class)), depth);
      mts_queue_limit(port, traffic_class, depth);
    endtask

    task automatic fdb_insert(bit [47:0] address, int vid, int mask, bit stream_valid = 0,
                              int stream = 0);
      logic [31:0] status;
      int waited = 0;
      int expected;
      apb.write(RegFdbKeyLow, address[31:0]);
      apb.write(RegFdbKeyHigh, {4'(0), 12'(vid), address[47:32]});
      apb.write(RegFdbData, {16'(0), stream_valid, 1'b0, 6'(stream), 8'(mask)});
      apb.write(RegFdbCommand, FdbInsert);
      do begin
        apb.read(RegFdbStatus, status);
        if (++waited > 100) $fatal(1, "FDB insert still busy after %0d reads", waited);
      end while (status[FdbBusy]);
      expected = mts_fdb_insert(longint'(address), vid, mask, stream_valid, stream);
      if (status[FdbFull] != (expected == 2))
        $error(
            "FDB insert %012x vid %0d: FULL %0d, model %0d",
            address,
            vid,
            status[FdbFull],
            expected == 2
        );
    endtask

    task automatic stream_config(int stream, bit generation, bit recovery, bit match, int history,
                                 int timeout_units, int rtag_mask);
      logic [31:0] status;
      int waited = 0;
      apb.write(RegStreamIndex, stream);
      apb.write(RegStreamConfig, {
                8'(0), 8'(rtag_mask), 2'(0), 6'(history), 5'(0), match, recovery, generation});
      apb.write(RegStreamTimeout, timeout_units);
      apb.write(RegStreamCommand, StreamWrite);
      do begin
        apb.read(RegStreamStatus, status);
        if (++waited > 100) $fatal(1, "stream command still busy after %0d reads", waited);
      end while (status[0]);
      mts_stream_config(stream, generation, recovery, match, history, timeout_units, rtag_mask);
    endtask

    // RESET: TakeAny 1, sequence numbers, history and counters zero
    task automatic stream_reset(int stream);
      logic [31:0] status;
      int waited = 0;
      apb.write(RegStreamIndex, stream);
      apb.write(RegStreamCommand, StreamReset);
      do begin
        apb.read(RegStreamStatus, status);
        if (++waited > 100) $fatal(1, "stream command still busy after %0d reads", waited);
      end while (status[0]);
      mts_stream_reset(stream);
    endtask

    task automatic ptp_now(output longint now);
      logic [31:0] high;
      logic [31:0] low;
      apb.write(RegPtpCommand, 1 << PtpSnapshot);
      apb.read(RegSnapNsHigh, high);
      apb.read(RegSnapNsLow, low);
      now = {high, low};
    endtask

    // Admin list, parameters and ConfigChange; the model takes the change time that the switch reports
    task automatic gate_list(int port, int gates[$], longint intervals[$], longint base,
                             longint cycle);
      logic [31:0] low;
      logic [31:0] high;
      mts_gate_admin(port, base, cycle, gates.size());
      apb.write(gcl_register(port, GclAdminIndex), 0);
      foreach (gates[i]) begin
        apb.write(gcl_register(port, GclAdminGates), gates[i]);
        apb.write(gcl_register(port, GclAdminInterval), intervals[i][31:0]);
        mts_gate_entry(port, i, gates[i], intervals[i]);
      end
      apb.write(gcl_register(port, GclAdminBaseLow), base[31:0]);
      apb.write(gcl_register(port, GclAdminBaseHigh), base[63:32]);
      apb.write(gcl_register(port, GclAdminCycle), cycle[31:0]);
      apb.write(gcl_register(port, GclAdminExtension), 0);
      apb.write(gcl_register(port, GclAdminLength), gates.size());
      apb.write(gcl_register(port, GclControl), 1);
      apb.write(gcl_register(port, GclCommand), 1 << GclConfigChange);
      apb.read(gcl_register(port, GclChangeTimeLow), low);
      apb.read(gcl_register(port, GclChangeTimeHigh), high);
      mts_gate_activate(port, longint'({high, low}));
    endtask

    task automatic free_cells(output int value);
      logic [31:0] word;
      apb.read(RegFreeCells, word);
      value = word;
    endtask

    // Every per-port counter against the model
    task automatic check_counters();
      for (int port = 0; port < ports; port++) begin
        logic [31:0] word;
        logic [31:0] high;
        apb.read(counter_register(port, CounterRxFrames), word);
        if (word != 32'(mts_counter(port, CountRxFrames)))
          $error("port %0d RX_FRAMES %0d, model %0d", port, word, mts_counter(port, CountRxFrames));
        apb.read(counter_register(port, CounterRxBytesLow), word);
        apb.read(counter_register(port, CounterRxBytesHigh), high);
        if ({high, word} != 64'(mts_counter(port, CountRxBytes)))
          $error(
              "port %0d RX_BYTES %0d, model %0d",
              port,
              {
                high, word
              },
              mts_counter(
                  port, CountRxBytes
              )
          );
        apb.read(counter_register(port, CounterTxFrames), word);
        if (word != 32'(mts_counter(port, CountTxFrames)))
          $error("port %0d TX_FRAMES %0d, model %0d", port, word, mts_counter(port, CountTxFrames));
        for (int reason = 1; reason < NumDropReasons; reason++) begin
          apb.read(counter_register(port, CounterTxFrames + 16'(4 * reason)), word);
          if (word != 32'(mts_counter(port, CountDropBase + reason)))
            $error(
                "port %0d drop reason %0d: %0d, model %0d",
                port,
                reason,
                word,
                mts_counter(
                    port, CountDropBase + reason
                )
            );
        end
      end
    endtask

    task automatic check_queue_drops();
      for (int port = 0; port < ports; port++)
        for (int traffic_class = 0; traffic_class < NumClasses; traffic_class++) begin
          logic [31:0] word;
          apb.read(RegQueueDrops + 16'(32 * port + 4 * traffic_class), word);
          if (word != 32'(mts_queue_drops(port, traffic_class)))
            $error(
                "port %0d class %0d QUEUE_DROPS %0d, model %0d",
                port,
                traffic_class,
                word,
                mts_queue_drops(
                    port, traffic_class
                )
            );
        end
    endtask
  endclass

  // Predicted copy as the scoreboard keeps it
  class mts_expected;
    int handle;
    int ingress;
    int traffic_class;
    int correction_offset;
    longint admission;
    realtime ingress_sfd;
    realtime ingress_end;
    byte unsigned data[$];
    // The frame as driven into the switch and the one seen leaving it, for the cover points
    mts_frame received;
    mts_frame sent;
  endclass

  // Scoreboard per egress port: one FIFO per class in admission order
  class mts_scoreboard;
    int ports;
    mts_expected expected[MaxPorts][NumClasses][$];
    realtime admission_window = 200ns;
    int matched;
    int errors;
    int checked_ptp;
    realtime latency_sum;
    realtime latency_max;
    longint bytes_out;
    realtime first_out = -1;
    realtime last_out;
    realtime residence_tolerance = 1us;
    // Gate compliance: PTP ns = simulation ns + ptp_offset
    bit check_gates;
    longint ptp_offset;
    longint guard_ns[MaxPorts];
    realtime line_free[MaxPorts];
    realtime hold_tolerance = 2.5us;
    // The fit check counts the backlog floor EGRESS_LATENCY_MAX and the gate latency
    longint egress_floor_ns = 520;
    realtime byte_time = 8ns;
    // PTP copies seen, for the exact check against the timestamp FIFOs
    int ptp_port[$];
    int ptp_sequence_id[$];
    longint ptp_added[$];
    realtime ptp_out_sfd[$];
    int ptp_ingress[$];
    realtime ptp_in_sfd[$];
    realtime ignore_before[MaxPorts];
    int ignored;
    bit link_is_down[MaxPorts];
    realtime predict_after;
    int class_log[MaxPorts][$];
    // Flush tests: copies may be lost or cut, so a frame is matched anywhere in its queue
    bit lossy;
    int lost;
    int aborted;
    // Transmit reset: the copies committed at the reset, and the frame cut on the line
    realtime tx_reset_at[MaxPorts];
    mts_expected cut_candidates[MaxPorts][$];
    int cut_frames;
    // Copies sent, per egress port in order, for throughput and timing checks
    realtime out_sfd[MaxPorts][$];
    realtime out_end[MaxPorts][$];
    realtime out_ingress_sfd[MaxPorts][$];
    realtime out_ingress_end[MaxPorts][$];
    int out_length[MaxPorts][$];
    // Matched copies, taken by the cover points
    mts_expected retired[$];
    // Frame preemption: the stream that each class must take, the ports with hold operations in
    // their lists, and the stream, fragments and class of every copy sent
    int mode[MaxPorts];
    int class_preempt[MaxPorts];
    bit hold_list[MaxPorts];
    int out_stream[MaxPorts][$];
    int out_fragments[MaxPorts][$];
    int out_class[MaxPorts][$];
    // MM_CLASS_PREEMPT as written, with the time each write completed
    realtime class_written_at[MaxPorts][$];
    int class_written_mask[MaxPorts][$];
    realtime core_period = 1.876ns;

    function new(int ports);
      this.ports = ports;
      foreach (tx_reset_at[port]) tx_reset_at[port] = -1;
    endfunction

    // Ask the model for the copies of an ended frame and file them under their egress port
    function int predict(mts_frame frame);
      int copies;
      if (frame.ignore || frame.sfd_time < predict_after) return 0;
      mts_rx_start(frame.port);
      foreach (frame.data[i]) mts_rx_byte(frame.port, frame.data[i]);
      copies = mts_rx_end(frame.port, frame.error, longint'(frame.end_time / 1ns) + ptp_offset);
      for (int handle = mts_next_copy(); handle >= 0; handle = mts_next_copy()) begin
        mts_expected copy = new();
        int egress = mts_copy_egress(handle);
        if (link_is_down[egress]) begin
          mts_copy_retire(handle, RetireLinkDown);
          continue;
        end
        copy.handle = handle;
        copy.ingress = mts_copy_ingress(handle);
        copy.traffic_class = mts_copy_class(handle);
        copy.correction_offset = mts_copy_ptp(handle) != 0 ? mts_copy_correction_offset(handle) :
            -1;
        copy.admission = mts_copy_admission(handle);
        copy.ingress_sfd = frame.sfd_time;
        copy.ingress_end = frame.end_time;
        copy.received = frame;
        for (int i = 0; i < mts_copy_length(handle); i++)
        copy.data.push_back(8'(mts_copy_byte(handle, i)));
        expected[egress][copy.traffic_class].push_back(copy);
      end
      return copies;
    endfunction

    // Bytes equal outside the correctionField and the FCS of a PTP copy
    function bit same(mts_expected copy, mts_frame frame);
      int offset = copy.correction_offset;
      if (frame.data.size() != copy.data.size()) return 0;
      foreach (copy.data[i]) begin
        if (offset >= 0 && (i >= offset && i < offset + 8 || i >= copy.data.size() - 4)) continue;
        if (frame.data[i] != copy.data[i]) return 0;
      end
      return 1;
    endfunction

    function void check_correction(mts_expected copy, mts_frame frame);
      longint sent_field = 0;
      longint seen_field = 0;
      real added;
      real residence = (frame.sfd_time - copy.ingress_sfd) / 1ns;
      for (int i = 0; i < 8; i++) begin
        sent_field = (sent_field << 8) | copy.data[copy.correction_offset+i];
        seen_field = (seen_field << 8) | frame.data[copy.correction_offset+i];
      end
      added = real'(seen_field - sent_field) / 65536.0;
      ptp_port.push_back(frame.port);
      ptp_sequence_id.push_back(
          {copy.data[copy.correction_offset+22], copy.data[copy.correction_offset+23]});
      ptp_added.push_back(seen_field - sent_field);
      ptp_out_sfd.push_back(frame.sfd_time);
      ptp_ingress.push_back(copy.ingress);
      ptp_in_sfd.push_back(copy.ingress_sfd);
      if (added < residence - residence_tolerance / 1ns || added > residence + residence_tolerance / 1ns) begin
        $error("port %0d: correction added %0.3f ns, residence on the wire %0.3f ns", frame.port,
               added, residence);
        errors++;
      end
      if (ethernet_crc(frame.data, frame.data.size()) != 32'h2144_DF1C) begin
        $error("port %0d: PTP frame leaves with a bad FCS", frame.port);
        errors++;
      end
      checked_ptp++;
    endfunction

    // Match one transmitted frame: the head of its class, or a copy admitted within the window
    // of that head from another ingress port, since the order of nearly simultaneous ends is free.
    function void observe(mts_frame frame);
      int port = frame.port;
      if (tx_reset_at[port] >= 0 && frame.sfd_time < tx_reset_at[port] &&
          frame.end_time >= tx_reset_at[port]) begin
        observe_cut(frame);
        return;
      end
      if (frame.sfd_time < ignore_before[port]) begin
        ignored++;
        return;
      end
      if (lossy) begin
        observe_lossy(frame);
        return;
      end
      for (int traffic_class = NumClasses - 1; traffic_class >= 0; traffic_class--) begin
        mts_expected queue[$] = expected[port][traffic_class];
        foreach (queue[i]) begin
          if (i > 0 && queue[i].ingress_end - queue[0].ingress_end > admission_window) break;
          if (i > 0 && queue[i].ingress == queue[0].ingress) continue;
          if (!same(queue[i], frame)) continue;
          retire(queue[i], frame);
          expected[port][traffic_class].delete(i);
          return;
        end
      end
      $error("port %0d: unexpected frame %s", port, frame.describe());
      errors++;
      for (int traffic_class = 0; traffic_class < NumClasses; traffic_class++)
      if (expected[port][traffic_class].size())
        $display(
            "  class %0d head from port %0d: %s",
            traffic_class,
            expected[port][traffic_class][0].ingress,
            describe_bytes(
                expected[port][traffic_class][0].data
            )
        );
    endfunction

    function void retire(mts_expected copy, mts_frame frame);
      realtime latency = frame.sfd_time - copy.ingress_sfd;
      int port = frame.port;
      if (frame.error) begin
        $error("port %0d: frame aborted on transmit %s", frame.port, frame.describe());
        errors++;
      end
      if (mode[port] != ModeUnknown) begin
        int stream = mode[port] == ModeActive ? class_preempt[port] >> copy.traffic_class & 1 : 0;
        if (frame.stream != stream) begin
          $error("port %0d class %0d: frame sent in stream %0d, expected %0d", port,
                 copy.traffic_class, frame.stream, stream);
          errors++;
        end
      end
      out_stream[port].push_back(frame.stream);
      out_fragments[port].push_back(frame.fragments);
      out_class[port].push_back(copy.traffic_class);
      if (copy.correction_offset >= 0) check_correction(copy, frame);
      if (check_gates) check_gate(copy, frame);
      mts_copy_retire(copy.handle, RetireSent);
      copy.sent = frame;
      retired.push_back(copy);
      class_log[frame.port].push_back(copy.traffic_class);
      matched++;
      latency_sum += latency;
      if (latency > latency_max) latency_max = latency;
      bytes_out += frame.data.size() + 20;
      out_sfd[frame.port].push_back(frame.sfd_time);
      out_end[frame.port].push_back(frame.end_time);
      out_ingress_sfd[frame.port].push_back(copy.ingress_sfd);
      out_ingress_end[frame.port].push_back(copy.ingress_end);
      out_length[frame.port].push_back(frame.data.size());
      if (first_out < 0) first_out = frame.sfd_time;
      last_out = frame.end_time;
    endfunction

    function void class_preempt_written(int port, int mask);
      class_preempt[port] = mask;
      class_written_at[port].push_back($realtime);
      class_written_mask[port].push_back(mask);
    endfunction

    // Streams that a class was in over a span, from MM_CLASS_PREEMPT as written: bit 0 express,
    // bit 1 preemptible. A frame is committed between its arrival and its start, so a span with
    // one bit gives the stream of its commit.
    function int class_streams(int port, int traffic_class, realtime from, realtime to);
      int streams = 0;
      bit preemptible = 0;
      foreach (class_written_at[port][i]) begin
        if (class_written_at[port][i] > to) break;
        if (class_written_at[port][i] > from) streams |= preemptible ? 2 : 1;
        preemptible = class_written_mask[port][i] >> traffic_class & 1;
      end
      return streams | (preemptible ? 2 : 1);
    endfunction

    // A class that was preemptible while the hold was set could not be selected then, so its
    // frame waits from its move to express at the latest. The move comes when every frame of the
    // old stream at the write has ended on the line, and the port then commits nothing for nine
    // cycles (Fit rule with preemption). A preemptible frame that arrived before the write may
    // have been in the old stream, so its end counts too.
    function realtime express_from(int port, int traffic_class, realtime arrival, realtime start);
      realtime since = 0;
      realtime from = arrival;
      bit preemptible = 0;
      foreach (class_written_at[port][i]) begin
        realtime written = class_written_at[port][i];
        bit now = class_written_mask[port][i] >> traffic_class & 1;
        realtime wait_start = since > arrival ? since : arrival;
        longint wait_ptp = longint'(wait_start / 1ns) + ptp_offset;
        longint span = longint'((written - wait_start) / 1ns);
        bit held;
        if (written > start) break;
        held = mts_gate_hold(port, wait_ptp) != 0 || mts_gate_next_hold(port, wait_ptp, span) >= 0;
        if (preemptible && !now && written > wait_start && held) begin
          realtime moved = written;
          foreach (out_end[port][j])
          if (out_stream[port][j] != 0 && out_ingress_end[port][j] < written &&
              out_end[port][j] > moved)
            moved = out_end[port][j];
          moved += 9 * core_period;
          if (moved > from) from = moved;
        end
        if (now && !preemptible) since = written;
        preemptible = now;
      end
      return from;
    endfunction

    // The frame starts in an open window of its class and ends with the guard margin before the
    // close, and it did not wait while its class was open and it would have fit.
    function void check_gate(mts_expected copy, mts_frame frame);
      int port = frame.port;
      realtime start = frame.sfd_time - 7 * byte_time;
      longint start_ptp = longint'(start / 1ns) + ptp_offset;
      longint wire_time = longint'((frame.data.size() + 20) * byte_time / 1ns);
      realtime arrival = express_from(port, copy.traffic_class, copy.ingress_end, start);
      realtime ready = arrival > line_free[port] ? arrival : line_free[port];
      longint earliest;
      int verdict = mts_gate_check(
          port, copy.traffic_class, start_ptp, wire_time, guard_ns[port], 16
      );
      // A cut preemptible frame may end after its window, and a preemptible frame may wait for a
      // release, so neither is judged by the time it ends or waits
      if (frame.fragments > 1 && verdict == 2) verdict = 0;
      if (frame.stream != 0 && frame.fragments == 1 && hold_list[port]) begin
        longint hold = mts_gate_next_hold(port, start_ptp, wire_time + guard_ns[port]);
        if (hold >= 0) begin
          $error(
              "port %0d class %0d: preemptible frame at PTP %0d ns for %0d ns runs into the hold at %0d ns",
              port, copy.traffic_class, start_ptp, wire_time, hold);
          errors++;
        end
      end
      if (verdict != 0) begin
        $error("port %0d class %0d: frame at PTP %0d ns for %0d ns %0s", port, copy.traffic_class,
               start_ptp, wire_time,
               verdict == 1 ? "starts while its gate is closed" : "ends after its window closes");
        errors++;
      end
      earliest = mts_gate_earliest(
          port,
          copy.traffic_class,
          longint'(ready / 1ns) + ptp_offset,
          wire_time + guard_ns[port] + egress_floor_ns,
          100_000_000
      );
      // With preemption active a frame also waits for every frame committed ahead of it, of either
      // stream, and the preemption tests bound the express wait by B instead. A frame of a
      // preemptible class waits for a release also while preemption is not active.
      if ((frame.stream != 0 ||
           class_streams(port, copy.traffic_class, copy.ingress_end, start) != 1) &&
          hold_list[port] || mode[port] == ModeActive)
        earliest = -1;
      if (earliest >= 0 && start_ptp > earliest + longint'(hold_tolerance / 1ns)) begin
        $error("port %0d class %0d: frame held back from PTP %0d ns to %0d ns while it fit", port,
               copy.traffic_class, earliest, start_ptp);
        errors++;
      end
      line_free[port] = frame.end_time + 12 * byte_time;
    endfunction

    // An aborted frame is a copy cut by a flush, and a good one may be any copy of its queue
    function void observe_lossy(mts_frame frame);
      int port = frame.port;
      if (frame.error) begin
        aborted++;
        return;
      end
      for (int traffic_class = NumClasses - 1; traffic_class >= 0; traffic_class--)
      for (int i = 0; i < expected[port][traffic_class].size(); i++) begin
        if (!same(expected[port][traffic_class][i], frame)) continue;
        retire(expected[port][traffic_class][i], frame);
        expected[port][traffic_class].delete(i);
        return;
      end
      $error("port %0d: unexpected frame %s", port, frame.describe());
      errors++;
    endfunction

    // Copies that never left are taken as lost in a flush
    function void retire_lost();
      for (int port = 0; port < ports; port++)
      for (int traffic_class = 0; traffic_class < NumClasses; traffic_class++) begin
        for (int i = 0; i < expected[port][traffic_class].size(); i++)
        mts_copy_retire(expected[port][traffic_class][i].handle, RetireFlush);
        lost += expected[port][traffic_class].size();
        expected[port][traffic_class].delete();
      end
    endfunction

    // Transmit reset of a port. Every copy still queued or committed is discarded, those cut
    // short on the line included, and counts in DROP_LINK_DOWN. The egress commits one copy while
    // it reads the previous one out, so the frame cut on the line is one of the first two copies
    // (the tests that use this send a single class toward the port).
    function void tx_reset_begin(int port);
      tx_reset_at[port]  = $realtime;
      link_is_down[port] = 1;
      cut_candidates[port].delete();
      for (int traffic_class = NumClasses - 1; traffic_class >= 0; traffic_class--) begin
        foreach (expected[port][traffic_class][i]) begin
          if (cut_candidates[port].size() < 2)
            cut_candidates[port].push_back(expected[port][traffic_class][i]);
          mts_copy_retire(expected[port][traffic_class][i].handle, RetireLinkDown);
        end
        expected[port][traffic_class].delete();
      end
    endfunction

    // The frame on the line when the transmit reset came ends early and is a prefix of a
    // committed copy
    function void observe_cut(mts_frame frame);
      int port = frame.port;
      foreach (cut_candidates[port][k]) begin
        bit prefix = frame.data.size() < cut_candidates[port][k].data.size();
        foreach (frame.data[i])
        if (prefix && frame.data[i] != cut_candidates[port][k].data[i]) prefix = 0;
        if (prefix) begin
          cut_frames++;
          return;
        end
      end
      $error("port %0d: frame cut by the transmit reset is no prefix of a committed copy %s", port,
             frame.describe());
      errors++;
    endfunction

    // Copies still queued for a port in transmit reset are discarded as link down
    function void link_down(int port);
      for (int traffic_class = 0; traffic_class < NumClasses; traffic_class++) begin
        for (int i = 0; i < expected[port][traffic_class].size(); i++)
        mts_copy_retire(expected[port][traffic_class][i].handle, RetireLinkDown);
        expected[port][traffic_class].delete();
      end
    endfunction

    // A core reset loses every buffered frame; the model is reset with it
    function void forget_all();
      for (int port = 0; port < ports; port++)
      for (int traffic_class = 0; traffic_class < NumClasses; traffic_class++)
      expected[port][traffic_class].delete();
    endfunction

    function int outstanding();
      int count = 0;
      for (int port = 0; port < ports; port++)
      for (int traffic_class = 0; traffic_class < NumClasses; traffic_class++)
      count += expected[port][traffic_class].size();
      return count;
    endfunction

    function void report_missing();
      for (int port = 0; port < ports; port++)
      for (int traffic_class = 0; traffic_class < NumClasses; traffic_class++)
      for (int i = 0; i < expected[port][traffic_class].size(); i++) begin
        $error("port %0d class %0d: missing frame from port %0d %s", port, traffic_class,
               expected[port][traffic_class][i].ingress, describe_bytes(
               expected[port][traffic_class][i].data));
        errors++;
      end
    endfunction
  endclass

  function automatic string describe_bytes(const ref byte unsigned data[$]);
    string text = $sformatf("%0d bytes:", data.size());
    for (int i = 0; i < data.size() && i < 24; i++) text = {text, $sformatf(" %02x", data[i])};
    return text;
  endfunction

  // Scenario: a whole traffic mix drawn at once on a fixed seed
  class mts_scenario;
    rand int unsigned frames_per_port;
    rand int unsigned min_length;
    rand int unsigned max_length;
    rand int unsigned tagged_percent;
    rand int unsigned unicast_percent;

    constraint frames_c {frames_per_port inside {[20 : 60]};}
    constraint length_c {
      min_length inside {[64 : 300]};
      max_length inside {[min_length : 2000]};
    }
    constraint mix_c {
      tagged_percent <= 100;
      unicast_percent inside {[50 : 100]};
    }
  endclass

  // Upsets in RAM models and TMR copies; the hierarchical paths are in the table file
  class mts_upset;
    int count;
    int ram_count[8];

    function void record_ram(int ram, int bits);
      mts_upset_ram(ram, bits);
      ram_count[ram]++;
      count++;
    endfunction

    function void record_tmr(int which);
      mts_upset_tmr(which);
      count++;
    endfunction
  endclass

endpackage
