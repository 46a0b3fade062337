// mPackets of the MAC merge sublayer for the transmit MAC testbenches
  // MAC merge mPackets and their expected line octets, preamble first
  localparam int MaxPackets = 1024;
  localparam logic [3:0][7:0] RefSmdStart = {8'hB3, 8'h7F, 8'h4C, 8'hE6};
  localparam logic [3:0][7:0] RefSmdContinue = {8'h2A, 8'h9E, 8'h52, 8'h61};

  byte mp_data[MaxPackets][$];
  byte mp_line[MaxPackets][$];
  mpacket_e mp_kind[MaxPackets];
  logic [1:0] mp_frame_count[MaxPackets];
  logic [1:0] mp_frag_count[MaxPackets];
  bit mp_mcrc[MaxPackets];
  int mp_queued = 0;
  int mp_pulled = 0;
  int mp_checked = 0;
  bit mm_mode = 0;

  // Octets from..to-1 of a frame; the CRC covers the frame from its octet 0
  function automatic void add_mpacket(input mpacket_e kind, input int frame_count,
                                      input int frag_count, input bit mcrc, input byte frame[$],
                                      input int from, input int to);
    int id = mp_queued++;
    logic [31:0] value;
    mp_kind[id] = kind;
    mp_frame_count[id] = 2'(frame_count);
    mp_frag_count[id] = 2'(frag_count);
    mp_mcrc[id] = mcrc;
    mp_data[id] = {};
    mp_line[id] = {};
    for (int i = from; i < to; i++) mp_data[id].push_back(frame[i]);
    for (int i = 0; i < (kind == MpContinue ? 6 : 7); i++) mp_line[id].push_back(8'h55);
    case (kind)
      MpStart: mp_line[id].push_back(RefSmdStart[frame_count%4]);
      MpContinue: begin
        mp_line[id].push_back(RefSmdContinue[frame_count%4]);
        mp_line[id].push_back(RefSmdStart[frag_count%4]);
      end
      MpVerify: mp_line[id].push_back(8'h07);
      MpRespond: mp_line[id].push_back(8'h19);
      default: mp_line[id].push_back(8'hD5);
    endcase
    ref_clear();
    for (int i = 0; i < to; i++) ref_push(int'(frame[i]) & 8'hff);
    value = ref_crc();
    if (mcrc) value = value ^ 32'hFFFF_0000;
    for (int i = from; i < to; i++) mp_line[id].push_back(frame[i]);
    for (int i = 0; i < 4; i++) mp_line[id].push_back(value[8*i+:8]);
  endfunction

  // Preemptible frames cut at random octets, express frames and verify and respond mPackets
  // in between
  task automatic add_mm_traffic(input int frames);
    byte zeros[$];
    for (int i = 0; i < 60; i++) zeros.push_back(8'h00);
    for (int n = 0; n < frames; n++) begin
      byte frame[$];
      byte express[$];
      int length = $urandom_range(60, 1600);
      int cuts = $urandom_range(0, 5);
      int from = 0;
      for (int i = 0; i < length; i++) frame.push_back(byte'($urandom));
      for (int i = 0; i < $urandom_range(60, 200); i++) express.push_back(byte'($urandom));
      for (int k = 0; k <= cuts; k++) begin
        int to = k == cuts || length - from < 2 ? length : from + $urandom_range(1, (length - from) / 2);
        add_mpacket(k == 0 ? MpStart : MpContinue, n, k - 1, to != length, frame, from, to);
        if (to != length) add_mpacket(MpExpress, 0, 0, 0, express, 0, express.size());
        from = to;
        if (to == length) break;
      end
      case ($urandom_range(0, 3))
        0: add_mpacket(MpVerify, 0, 0, 1, zeros, 0, 60);
        1: add_mpacket(MpRespond, 0, 0, 1, zeros, 0, 60);
        default: ;
      endcase
    end
  endtask

  task automatic run_mm_source();
    while (mp_pulled < mp_queued) begin
      int id = mp_pulled;
      int words = (mp_data[id].size() + 7) / 8;
      repeat ($urandom_range(0, 3)) @(negedge clk);
      for (int w = 0; w < words; w++) begin
        int bytes = mp_data[id].size() - 8 * w;
        if (bytes > 8) bytes = 8;
        mac_valid = 1;
        mac_word = '0;
        mac_word.first = w == 0;
        mac_word.last = w == words - 1;
        mac_word.bytes_m1 = 3'(bytes - 1);
        mac_word.kind = w == 0 ? mp_kind[id] : MpExpress;
        mac_word.frame_count = w == 0 ? mp_frame_count[id] : 2'd0;
        mac_word.frag_count = w == 0 ? mp_frag_count[id] : 2'd0;
        mac_word.mcrc = w == words - 1 && mp_mcrc[id];
        for (int i = 0; i < bytes; i++) mac_word.data[8*i+:8] = mp_data[id][8*w+i];
        @(posedge clk);
        while (!mac_ready) @(posedge clk);
        @(negedge clk);
        mac_valid = 0;
      end
      mp_pulled++;
    end
  endtask

  // The line octets of one mPacket, from the first preamble octet after skip octets
  task automatic check_mpacket(input byte seen[$], input int skip);
    int id = mp_checked++;
    if (seen.size() != mp_line[id].size() - skip) begin
      $error("mPacket %0d (%s): %0d octets, expected %0d", id, mp_kind[id].name(), seen.size(),
             mp_line[id].size() - skip);
      errors++;
      return;
    end
    for (int i = 0; i < seen.size(); i++) begin
      if (seen[i] != mp_line[id][skip+i]) begin
        $error("mPacket %0d (%s): octet %0d is %h, expected %h", id, mp_kind[id].name(), skip + i,
               seen[i], mp_line[id][skip+i]);
        errors++;
        return;
      end
    end
  endtask
