// Frame info and edited words inside the transmit editor
package mts_tx_editor_pkg;

  // Width of a word index within a frame
  localparam int unsigned WordW = 8;

  // Frame info from the reader to the commit
  typedef struct packed {
    logic [mts_pkg::CommitSeqW-1:0] commit_seq;
    logic [mts_pkg::LenW-1:0] bytes;
    logic [mts_pkg::LenW-1:0] wire_cycles;
    mts_pkg::ptp_kind_e ptp_kind;
    logic [WordW-1:0] corr_word;
    logic [2:0] corr_lane;
    logic [WordW-1:0] udp_word;
    logic [2:0] udp_lane;
    logic [mts_pkg::ResStampW-1:0] ingress;
  } edit_info_t;

  // Edited word on its way to the MAC
  typedef struct packed {
    logic first;
    logic last;
    logic [2:0] bytes_m1;
    logic [63:0] data;
  } edit_word_t;

endpackage
