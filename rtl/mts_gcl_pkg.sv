// Gate control list words, register block records and gate engine state
package mts_gcl_pkg;

  import mts_pkg::*;

  // Schedule limits
  localparam int unsigned MinIntervalNs = 64;
  localparam int unsigned OpenRunW = 16;
  localparam logic [OpenRunW-1:0] OpenRunCap = 16'hFFFF;
  localparam int unsigned ChangeMarginNs = 8192;
  localparam int unsigned GclLenW = 7;
  localparam int unsigned IntervalW = 32;

  // Entry operation, IEEE 802.1Q Table 8-7
  typedef enum logic [1:0] {
    OpSetGateStates = 2'd0,
    OpSetAndHold = 2'd1,
    OpSetAndRelease = 2'd2
  } gate_op_e;

  // Store address: port, bank, entry
  localparam int unsigned GclBanks = 2;

  function automatic logic is_hold(input logic [1:0] op);
    return op == OpSetAndHold;
  endfunction

  // One list entry as stored in each copy. The interval sits in bits 31:0 and the gate states
  // in bits 39:32, which the TMR injection register counts on. The end offset (end of the
  // entry from the cycle start, not cut at the cycle time, all ones for the last entry of the
  // list), the open runs, the hold in force during the entry and the run to the next
  // Set-And-Hold-MAC boundary are written by the precompute at a config change.
  typedef struct packed {
    logic [OpenRunW-1:0] hold_run;
    logic hold;
    logic [NumTc-1:0][OpenRunW-1:0] run;
    logic [IntervalW-1:0] end_offset;
    logic [1:0] op;
    logic [NumTc-1:0] gates;
    logic [IntervalW-1:0] interval;
  } gcl_word_t;

  localparam int unsigned GclWordW = $bits(gcl_word_t);

  // Admin list access from the register block
  typedef struct packed {
    logic write;
    logic [PortW-1:0] port;
    logic [GclIdxW-1:0] index;
    logic [1:0] op;
    logic [NumTc-1:0] gates;
    logic [IntervalW-1:0] interval;
  } gcl_cmd_t;

  typedef struct packed {
    logic refused;
    logic [1:0] op;
    logic [NumTc-1:0] gates;
    logic [IntervalW-1:0] interval;
  } gcl_rsp_t;

  // Config change result, gate engine to register block
  typedef struct packed {
    logic refused;
    logic err_pending;
    logic err_length;
    logic err_cycle;
    logic err_interval;
  } gcl_change_rsp_t;

  // Gate engine
  typedef enum logic [3:0] {
    ModeIdle,
    ModeRun,
    ModeStep,
    ModeDivide,
    ModeDivideWait,
    ModeStart,
    ModeCycleEnd,
    ModeSearch,
    ModeSearchWait,
    ModeEntryFetch,
    ModeEntryWait,
    ModeEnter
  } gate_mode_e;

  localparam int unsigned GateModes = int'(ModeEnter) + 1;

  typedef enum logic [2:0] {
    CfgIdle,
    CfgMargin,
    CfgStart,
    CfgWait,
    CfgTime,
    CfgFinish
  } change_state_e;

  typedef enum logic [1:0] {
    PhaseNone,
    PhaseRequest,
    PhaseWait
  } phase_e;

  // One list entry as the engine holds it
  typedef struct packed {
    logic [OpenRunW-1:0] hold_run;
    logic hold;
    logic [NumTc-1:0][OpenRunW-1:0] run;
    logic [IntervalW-1:0] end_offset;
    logic [NumTc-1:0] gates;
  } gate_entry_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // The engine needs neither the interval nor the operation, which the precompute has folded
  // into the hold and its run.
  function automatic gate_entry_t entry_of(input gcl_word_t word);
    gate_entry_t entry;
    entry.hold_run = word.hold_run;
    entry.hold = word.hold;
    entry.run = word.run;
    entry.end_offset = word.end_offset;
    entry.gates = word.gates;
    return entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // List store writer: open-run precompute and admin copy-back
  typedef enum logic [3:0] {
    SeqIdle,
    SeqCopyRead,
    SeqCopyAdvance,
    SeqCopyWait,
    SeqCopyWrite,
    SeqLoad,
    SeqScanStep,
    SeqScanHigh,
    SeqScanOffset,
    SeqRunStart,
    SeqRunBack,
    SeqRunWrite,
    SeqRunNext,
    SeqReport
  } seq_state_e;

  // State of one writer copy. Each copy holds all of it, the list under precompute included, and
  // takes its next state from its own vote of the three.
  typedef struct packed {
    // Job
    seq_state_e step;
    logic [PortW-1:0] port;
    logic bank;
    logic [PortW-1:0] copy_last;
    logic pc_done;
    logic cb_done;
    logic err_interval;
    gate_entry_t entry0;

    // Load and forward scan
    logic [GclIdxW-1:0] index;
    logic [GclIdxW:0] count;
    logic [GclIdxW:0] load_issued;
    logic [GclIdxW:0] load_received;
    logic [IntervalW-1:0] cycle;
    logic [IntervalW-1:0] remaining;
    logic [IntervalW-1:0] elapsed;
    logic [IntervalW-1:0] scan_interval;
    logic [IntervalW-1:0] scan_difference;
    logic [IntervalW-1:0] scan_sum;
    logic scan_borrow;
    logic scan_low_borrow;
    logic scan_low_carry;
    logic scan_sum_carry;
    logic scan_live;
    logic scan_last;
    logic [GclIdxW-1:0] last_running;
    logic [NumTc-1:0] all_open;
    logic all_free;
    logic hold_now;
    logic hold_known;
    logic hold_seen;
    logic hold_seen_known;
    logic interval_error;

    // Backward passes and copy-back
    logic wrap_pass;
    logic [NumTc-1:0][OpenRunW-1:0] run_next;
    logic [OpenRunW-1:0] hold_run_next;
    logic [NumTc-1:0] follow_gates;
    logic follow_free;
    logic [OpenRunW-1:0] follow_duration;
    gcl_word_t word;

    // The list under precompute: operations, the hold each entry leaves where an entry up to it
    // sets or clears it, gates, intervals, end offsets and effective durations, the last
    // saturated at the cap
    logic [GclDepth-1:0][1:0] list_op;
    logic [GclDepth-1:0] list_hold;
    logic [GclDepth-1:0] list_hold_known;
    logic [GclDepth-1:0][NumTc-1:0] list_gates;
    logic [GclDepth-1:0][IntervalW-1:0] list_interval;
    logic [GclDepth-1:0][IntervalW-1:0] list_end;
    logic [GclDepth-1:0][OpenRunW-1:0] list_duration;
  } gcl_writer_t;

  localparam int unsigned GclWriterW = $bits(gcl_writer_t);

  // State of one gate engine copy
  typedef struct packed {
    gate_mode_e mode;
    // The mode again, one bit per mode. The next-state selects read these bits, so they start at
    // the voter instead of behind a mode compare.
    logic [GateModes-1:0] mode_onehot;
    logic oper_valid;
    logic bank;
    logic [IntervalW-1:0] cycle;
    logic [IntervalW-1:0] extension;
    logic [GclLenW-1:0] length;

    // Running cycle and entry
    logic [TimeNsW-1:0] cycle_start;
    logic [TimeNsW-1:0] cycle_end;
    logic [GclIdxW-1:0] entry;
    logic last;
    logic [TimeNsW-1:0] entry_end;
    logic [31:0] entry_end_high_next;
    logic [NumTc-1:0] gates;
    logic [NumTc-1:0][OpenRunW-1:0] run;
    logic show;
    logic [NumTc-1:0] shown_early;
    logic [NumTc-1:0] shown;
    logic mac_hold;
    logic [OpenRunW-1:0] hold_run;
    logic mac_hold_early;
    logic mac_hold_shown;
    logic hold;
    logic [2:0] age;
    logic [2:0] cycle_age;

    // End of the running cycle plus one in the high word, and the running entry's end before the
    // cut at the cycle end. In the last old cycle of a pending change that runs on to the change
    // time (extended), close times stop at the cycle end, and past it the list runs on uncut
    // (stretch). The cycles ahead of the last old one are marked as well (before_last), because
    // there a saturated open run can pass the point where the extended cycle leaves the cut list.
    logic [31:0] cycle_end_high_next;
    logic [TimeNsW-1:0] full_end;
    logic list_last;
    logic extended;
    logic stretch;
    logic before_last;

    // Entry 0, always loaded, and the prefetched next entry
    gate_entry_t first;
    gate_entry_t next;
    logic next_valid;
    logic fetching;
    logic fetch_stale;

    // Pending change
    logic pending;
    logic [1:0] change_age;
    logic change_stepped;
    logic [TimeNsW-1:0] change_time;
    logic [IntervalW-1:0] new_cycle;
    logic [IntervalW-1:0] new_extension;
    logic [GclLenW-1:0] new_length;
    gate_entry_t new_first;

    // Config change sequence
    change_state_e change;
    logic err_length;
    logic err_cycle;
    logic err_interval;
    phase_e pc_phase;
    phase_e div_phase;
    logic carry;
    logic [1:0] word;
    logic negative;

    // Shared divider and resync search
    logic div_claimed;
    logic div_busy;
    logic div_for_change;
    logic restart;
    logic [IntervalW-1:0] offset;
    logic [GclIdxW:0] search_low;
    logic [2:0] search_step;
    logic [GclIdxW:0] search_index;
    logic search_hit;
    logic search_ready;

    // Copy-back request
    logic copy_request;
    logic copy_wait;
  } gate_state_t;

  localparam int unsigned GateStateW = $bits(gate_state_t);

endpackage
