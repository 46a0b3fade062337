`timescale 1ps / 1ps
// Shared types, DPI-C imports and the commit probes' records of the port testbench
package tb_port_mm_pkg;

  // Line format and checks
  import "DPI-C" function int mts_mm_smd(
    input int kind,
    input int index
  );
  import "DPI-C" function int mts_mm_decode_smd(
    input  int octet,
    output int index
  );
  import "DPI-C" function int mts_mm_decode_frag(input int octet);
  import "DPI-C" function int mts_mm_min_fragment(input int add_frag_size);
  import "DPI-C" function int mts_mm_last_cut(input int frame_length);
  import "DPI-C" function int mts_mm_blocking_bound(
    input int variant,
    input int add_frag_size
  );

  import "DPI-C" function int mts_mm_line_open(input int variant);
  import "DPI-C" function void mts_mm_line_reset(input int handle);
  import "DPI-C" function void mts_mm_line_frag_size(
    input int handle,
    input int add_frag_size
  );
  import "DPI-C" function void mts_mm_line_octet(
    input int handle,
    input int value
  );
  import "DPI-C" function int mts_mm_line_packet(
    input int handle,
    input longint start,
    input int gap,
    input int line_error
  );
  import "DPI-C" function int mts_mm_line_kind(input int handle);
  import "DPI-C" function int mts_mm_line_index(input int handle);
  import "DPI-C" function int mts_mm_line_end(input int handle);
  import "DPI-C" function int mts_mm_line_data(input int handle);
  import "DPI-C" function int mts_mm_line_assembling(input int handle);
  import "DPI-C" function int mts_mm_line_frames(input int handle);
  import "DPI-C" function int mts_mm_line_frame_info(
    input int handle,
    output int stream,
    output int length,
    output int status,
    output int fragments,
    output longint start
  );
  import "DPI-C" function int mts_mm_line_frame_byte(
    input int handle,
    input int position
  );
  import "DPI-C" function void mts_mm_line_frame_pop(input int handle);

  import "DPI-C" function int mts_mm_rx_open();
  import "DPI-C" function void mts_mm_rx_reset(input int handle);
  import "DPI-C" function void mts_mm_rx_enable(
    input int handle,
    input int p_enable
  );
  import "DPI-C" function void mts_mm_rx_octet(
    input int handle,
    input int value
  );
  import "DPI-C" function int mts_mm_rx_packet(
    input int handle,
    input int line_error
  );
  import "DPI-C" function int mts_mm_rx_frames(
    input int handle,
    input int stream
  );
  import "DPI-C" function int mts_mm_rx_frame_info(
    input  int handle,
    input  int stream,
    output int length,
    output int status
  );
  import "DPI-C" function int mts_mm_rx_frame_byte(
    input int handle,
    input int stream,
    input int position
  );
  import "DPI-C" function void mts_mm_rx_frame_pop(
    input int handle,
    input int stream
  );
  import "DPI-C" function longint mts_mm_rx_counter(
    input int handle,
    input int which
  );

  import "DPI-C" function void mts_mm_enc_clear();
  import "DPI-C" function void mts_mm_enc_byte(input int value);
  import "DPI-C" function void mts_mm_enc_cut(input int position);
  import "DPI-C" function int mts_mm_enc_build(
    input int kind,
    input int frame_count,
    input int first_frag_count,
    input int bad_fcs
  );
  import "DPI-C" function int mts_mm_enc_length(input int packet);
  import "DPI-C" function int mts_mm_enc_octet(
    input int packet,
    input int position
  );

  import "DPI-C" function int mts_pcap_open(input string path);
  import "DPI-C" function void mts_pcap_byte(
    input int handle,
    input int value
  );
  import "DPI-C" function void mts_pcap_frame(
    input int handle,
    input longint time_ns,
    input string expectation
  );
  import "DPI-C" function void mts_pcap_close_all();

  // Model codes, as in the model's header
  localparam int KindExpress = 0;
  localparam int KindStart = 1;
  localparam int KindContinue = 2;
  localparam int KindVerify = 3;
  localparam int KindRespond = 4;
  localparam int KindUnknown = 7;

  localparam int EndFcs = 0;
  localparam int EndMcrc = 1;

  localparam int CountFragRx = 0;
  localparam int CountAssemblyOk = 1;
  localparam int CountAssemblyError = 2;
  localparam int CountSmdError = 3;
  localparam int CountVerifySeen = 4;
  localparam int CountRespondSeen = 5;
  localparam int CountEventExpress = 6;
  localparam int CountEventPreemptible = 7;

  // Reassembly errors sent by the link partner, for the cover points
  typedef enum int {
    ErrorNone,
    ErrorNoStart,
    ErrorFrameCount,
    ErrorFragCount,
    ErrorNewStart,
    ErrorBadMcrc,
    ErrorUnknownSmd,
    ErrorStartDisabled
  } rx_error_e;

  // Cut position classes
  typedef enum int {
    CutFirst,
    CutMiddle,
    CutLast
  } cut_class_e;

  // One mPacket from the link partner, with the idle octets ahead of it
  class rx_item;
    byte octets[$];
    int gap = 12;
    bit line_error = 0;
    // Sent on purpose into a receive reset window, so the model never sees it
    bit ignored = 0;
  endclass

  // Commit events of the transmit editors, per variant: the frame's commit sequence and the time
  int commit_seq_q[2][$];
  realtime commit_time_q[2][$];

  function automatic void commit_seen(int variant, int seq, realtime at);
    commit_seq_q[variant].push_back(seq);
    commit_time_q[variant].push_back(at);
  endfunction

  function automatic void commit_clear(int variant);
    commit_seq_q[variant].delete();
    commit_time_q[variant].delete();
  endfunction

endpackage
