// Header fields of a received frame, from its first 88 bytes. The incoming word is registered
// first, and stage one reads the header with that word already laid over it, so the outputs keep
// their timing while the receive FIFO's read path ends at a few flops.
module mts_ingress_parser
  import mts_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        word_valid,
    input logic [ 7:0] word_index,
    input logic [63:0] word_data,

    // Stage one: address and tag, two cycles after the word that holds them
    output logic [MacW-1:0] da,
    output logic            ctag,
    output logic [     2:0] pcp,
    output logic [VidW-1:0] vid,

    // Stage two: the rest, three cycles after the last header word
    output logic                 rtag,
    output logic      [SeqW-1:0] seq,
    output ptp_kind_e            ptp_kind,
    output logic      [     6:0] ptp_offset,
    output logic      [     3:0] ptp_msg_type,
    output logic      [    15:0] ptp_seq_id
);

  localparam int unsigned HeaderWords = 11;
  localparam int unsigned HeaderBytes = 8 * HeaderWords;
  localparam int unsigned Layouts = 4;
  localparam logic [3:0] PtpVersion = 4'd2;

  // Input word
  logic in_valid;
  logic [3:0] in_index;
  logic [63:0] in_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= word_valid && word_index < 8'(HeaderWords);
    end
  end

  always_ff @(posedge clk) begin
    in_index <= word_index[3:0];
    in_data  <= word_data;
  end

  // Header capture, byte n of the frame in header[n], and the view with the input word over it
  logic [7:0] header[HeaderBytes];
  logic [7:0] view  [HeaderBytes];

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int lane = 0; lane < 8; lane++) header[{in_index, 3'(lane)}] <= in_data[lane*8+:8];
    end
  end

  always_comb begin
    for (int index = 0; index < int'(HeaderBytes); index++) begin
      view[index] = in_valid && in_index == 4'(index / 8) ? in_data[(index%8)*8+:8] : header[index];
    end
  end

  function automatic logic [15:0] get16(input int offset);
    return {view[offset], view[offset+1]};
  endfunction

  // Payload start of each layout: plain, C-tag, R-TAG, C-tag and R-TAG
  function automatic int payload_of(input int layout);
    case (layout)
      0: return 14;
      1: return 18;
      2: return 20;
      default: return 24;
    endcase
  endfunction

  // Stage one: tags, and every layout's candidate fields side by side
  logic [15:0] layout_type[Layouts];
  logic layout_udp[Layouts];
  logic [3:0] layout_l2_msg[Layouts];
  logic layout_l2_version[Layouts];
  logic [15:0] layout_l2_seq_id[Layouts];
  logic [3:0] layout_udp_msg[Layouts];
  logic layout_udp_version[Layouts];
  logic [15:0] layout_udp_seq_id[Layouts];
  logic rtag_plain;
  logic rtag_tagged;
  logic [SeqW-1:0] seq_plain;
  logic [SeqW-1:0] seq_tagged;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctag <= 1'b0;
      rtag_plain <= 1'b0;
      rtag_tagged <= 1'b0;
    end else begin
      ctag <= get16(12) == EtherTypeCtag;
      rtag_plain <= get16(12) == EtherTypeRtag;
      rtag_tagged <= get16(16) == EtherTypeRtag;
    end
  end

  always_ff @(posedge clk) begin
    da <= {view[0], view[1], view[2], view[3], view[4], view[5]};
    pcp <= view[14][7:5];
    vid <= {view[14][3:0], view[15]};
    seq_plain <= get16(16);
    seq_tagged <= get16(20);
    for (int layout = 0; layout < int'(Layouts); layout++) begin
      automatic int payload = payload_of(layout);
      layout_type[layout] <= get16(payload - 2);
      layout_udp[layout] <= view[payload] == 8'h45 && view[payload+6][5:0] == '0 &&
          view[payload+7] == '0 && view[payload+9] == 8'd17 && get16(
          payload + 22
      ) == UdpPortPtpEvent;
      layout_l2_msg[layout] <= view[payload][3:0];
      layout_l2_version[layout] <= view[payload+1][3:0] == PtpVersion;
      layout_l2_seq_id[layout] <= get16(payload + 30);
      layout_udp_msg[layout] <= view[payload+28][3:0];
      layout_udp_version[layout] <= view[payload+29][3:0] == PtpVersion;
      layout_udp_seq_id[layout] <= get16(payload + 58);
    end
  end

  // Stage two: pick the layout and classify
  logic [1:0] layout;

  assign layout = {ctag ? rtag_tagged : rtag_plain, ctag};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtag <= 1'b0;
      ptp_kind <= PtpNone;
    end else begin
      rtag <= layout[1];
      if (layout_type[layout] == EtherTypePtp && layout_l2_msg[layout] <= 4'd3 &&
          layout_l2_version[layout])
        ptp_kind <= PtpL2;
      else if (layout_type[layout] == EtherTypeIpv4 && layout_udp[layout] &&
               layout_udp_msg[layout] <= 4'd3 && layout_udp_version[layout])
        ptp_kind <= PtpUdp;
      else ptp_kind <= PtpNone;
    end
  end

  always_ff @(posedge clk) begin
    seq <= ctag ? seq_tagged : seq_plain;
    if (layout_type[layout] == EtherTypePtp) begin
      ptp_offset   <= 7'(payload_of(int'(layout)));
      ptp_msg_type <= layout_l2_msg[layout];
      ptp_seq_id   <= layout_l2_seq_id[layout];
    end else begin
      ptp_offset   <= 7'(payload_of(int'(layout)) + 28);
      ptp_msg_type <= layout_udp_msg[layout];
      ptp_seq_id   <= layout_udp_seq_id[layout];
    end
  end

endmodule
