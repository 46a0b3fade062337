// Stream table entry, counters and operations of the FRER unit
package mts_frer_pkg;
  import mts_pkg::*;
  import mts_csr_pkg::*;

  // Entry times keep bits 63:20 of the ns count
  localparam int unsigned StampLow = 20;
  localparam int unsigned StampW = TimeNsW - StampLow;
  localparam int unsigned ElapsedHighW = StampW - StreamTimeoutW;
  localparam int unsigned CountW = 32;
  localparam int unsigned CountHalfW = CountW / 2;
  localparam int unsigned HistoryIdxW = $clog2(FrerHistory);

  // Stream entry, stored in three code words
  typedef struct packed {
    stream_cfg_t cfg;
    logic [SeqW-1:0] gen_seq;
    logic [SeqW-1:0] recov_seq;
    logic take_any;
    logic [FrerHistory-1:0] history;
    logic [StampW-1:0] last_pass;
  } entry_t;

  localparam int unsigned EntryW = $bits(entry_t);

  typedef struct packed {
    logic [CountW-1:0] passed;
    logic [CountW-1:0] discarded;
    logic [CountW-1:0] out_of_order;
    logic [CountW-1:0] rogue;
    logic [CountW-1:0] resets;
  } counters_t;

  localparam int unsigned CountersW = $bits(counters_t);

  // Operations on the table
  typedef enum logic [2:0] {
    OpFrame = 3'd0,
    OpWrite = 3'd1,
    OpRead  = 3'd2,
    OpReset = 3'd3,
    OpScrub = 3'd4
  } op_kind_e;

  typedef struct packed {
    op_kind_e kind;
    logic [StreamW-1:0] stream;
    logic rtag_present;
    logic [SeqW-1:0] seq;
    logic [StampW-1:0] now;
    stream_cfg_t cfg;
  } op_t;

  function automatic entry_t entry_after_reset(input stream_cfg_t cfg);
    entry_t entry;
    entry = '0;
    entry.cfg = cfg;
    entry.recov_seq = '1;
    entry.take_any = 1'b1;
    return entry;
  endfunction

  // Order of a frame against an entry, with the history after each outcome. The stream table finds
  // it against every forwarding source in the data cycle, so the recovery stage that follows only
  // chooses between finished values.
  typedef struct packed {
    logic rogue;
    logic older_seq;
    logic duplicate;
    logic in_order;
    logic expired;
    logic seen;
    logic [FrerHistory-1:0] shifted;
    logic [FrerHistory-1:0] marked;
  } order_t;

  function automatic logic [HistoryLenW-1:0] effective_length(input logic [HistoryLenW-1:0] length);
    if (length == '0) return HistoryLenW'(1);
    if (length > HistoryLenW'(FrerHistory)) return HistoryLenW'(FrerHistory);
    return length;
  endfunction

endpackage
