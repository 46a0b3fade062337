mts switch verification
=======================

Formal proofs
-------------

SymbiYosys proves a few properties at small sizes where simulation is weakest: ordering,
exclusive ownership, nothing lost or duplicated, and the error correction and voting that
protect the state. ``make formal`` runs every proof in formal/ and fails on any failed,
undecided or timed-out task. A proof can be run alone as ``make formal-NAME``.

Each proof has its own folder formal/NAME/ with one .sby file and a harness module
``NAME_props`` that instantiates the unit, drives its inputs from free variables, states the
environment as assumptions and checks the property. Yosys reads the sources with read_slang, whose
proofs accept immediate assertions and a clocked ``assert property`` of one expression only, so
the harness keeps any history it needs in helper registers. Free constants (a tracked descriptor,
a queue limit, a cell number) are loaded from free inputs during the reset cycle and held after
it.

Every property is written again as concurrent SVA in a bind file under dv/bind/, which the unit's
testbench compiles, so the simulator checks the same rule on the unit tests' much longer traffic.

Abstractions
~~~~~~~~~~~~

The proofs use the RTL as it is, with these exceptions.

- Yosys has no ``$onehot``. The formal runs read a copy of rtl/ in which the decoder's
  ``$onehot(syndrome)`` is spelled ``$countones(syndrome) == 1``, which the language defines as the
  same.
- The queue manager, cell manager and FRER proofs inject no upsets, and read the RAM wrappers
  with formal/hsiao/hsiao_ideal.sv in place of the Hsiao encoder and decoder: check bits of zero and
  a decoder that passes the data through unflagged. The hsiao proof shows that the real pair gives
  the same result on every error-free word, and the parity trees would otherwise dominate the
  solver time.
- The cell count is fixed at 1,024 in mts_pkg, and the init walk alone takes 1,024 cycles. The
  cell manager is written in NumCells and CellW only, so its proof reads a package copy of 16
  cells of 4 bits, made by the .sby script with sed.
- The FRER proof cuts the counter RAM's read data to free values, because no counter steers a
  decision, and holds the residence clock at one free value.
- The queue manager proof lets every descriptor other than the tracked one be its complement.
  The ring stores descriptors and never looks into them, so this loses no generality. Traffic is
  limited to the tracked descriptor's queue and one neighbour, which still contend for the ring
  port and the refill choice, because the solver time grows steeply with every busy queue.

Bounded proofs start at reset and count depth in clock cycles, or in steps of the global clock
for the CDC FIFO, whose two clocks run free. Most of each depth goes into the unit's RAM init, so
the table gives the cycles left for traffic as well. Each bounded proof has a cover task beside
it that must reach its key event within the same depth, so that the depth is known to be long
enough to matter:

=========  =================================================================  ==========
Proof      Event covered                                                      Reached at
=========  =================================================================  ==========
queue_mgr  The tagged descriptor leaves behind one that was queued before it  step 43
cell_mgr   The frame holding the tracked cell is released to zero             step 27
frer       The slow table answers the last operation                          step 84
=========  =================================================================  ==========

The queue manager depth is short because the solver time grows steeply after about ten cycles
of traffic. The longer unit tests, with the same rules bound in, carry the rest.

Proofs
~~~~~~

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Engine
     - Depth
     - Result
     - Run time
   * - hsiao (64 and 23 data bits)
     - A codeword decodes to its data unflagged. Every single-bit error, in a data or a check bit,
       is corrected and flagged single. Every double-bit error is flagged double and not single.
     - smtbmc bitwuzla
     - unbounded (combinational)
     - pass
     - 54 s
   * - tmr
     - An upset of any bits of one copy never reaches a voted output, and one cycle later every
       copy agrees again (mismatch low). The voter gives the majority whenever two inputs agree.
     - abc pdr
     - unbounded
     - pass
     - 1 s
   * - queue_mgr (2 ports, depth 2, two busy queues)
     - A tagged descriptor enqueued with k descriptors ahead of it leaves as the (k+1)-th dequeue
       of its queue, is held until then, and never leaves again. Used plus reserved never exceeds
       the queue limit.
     - smtbmc bitwuzla
     - 44 cycles (12 after the ring init)
     - pass
     - 134 s
   * - cell_mgr (16 cells, 1 port)
     - A tracked cell is granted only while it is in no open, ended or admitted frame. The count of
       an admitted frame reaches zero only after its last release, exactly once, and within 12
       cycles of it.
     - smtbmc bitwuzla
     - 42 cycles (26 after the init walk)
     - pass
     - 75 s
   * - cdc_fifo (depth 2)
     - Words leave in write order, every word read was written, and words are skipped only when a
       reset ended the write session that held them, for any clock ratio and resets of either side.
     - smtbmc yices
     - 60 global steps
     - pass
     - 200 s
   * - frer (3 operations, 2 streams)
     - The same three operations (frames or commands) through two stream tables, one fed back to
       back through the bypass and one an operation at a time, give the same frame decisions.
     - smtbmc bitwuzla
     - 85 cycles (21 after the table init)
     - pass
     - 347 s

The simulation checks in dv/bind/ are bound into the unit tests hsiao, tmr, queue_mgr, cell_mgr,
cdc_fifo and frer. There they watch every queue, cell and stream of the unit tests' traffic,
where the proofs track one of each.

Run times are for one proof at a time on two cores, shared by the tasks of a proof. The whole
``make formal`` takes about thirteen minutes.

The cdc_fifo proof first failed at step 50. A write reset of two write cycles ended while the
read side was still settling on an earlier request, the write side took the old acknowledge as the
answer to its new request, and its one-cycle idle pulse fell between two read clock edges, so the
read side came up holding the write pointer of the aborted session. The handshake now catches
every drop of the write request asynchronously and holds the acknowledge low until the read side
has seen the drop. The unit test sweeps the same reset across the handshake.

Coverage
--------

``make coverage`` measures line and branch coverage of rtl/ with Verilator. It builds every unit
testbench and the top-level testbench (once for each set of ``-G`` parameters in
dv/top/tests.list) with ``--coverage-line``, runs the same tests as ``make test`` with the same
seed, each unit test once from zero and once from a random start, and merges the counts with
``verilator_coverage``. The merged file, an annotated copy of every source and the summary by RTL
file go to ``BUILD/coverage/``. A line or branch point counts once across every instance and
parameter set of its module. Testbenches and the macro models are left out.

Failing tests still run and count, because the harness writes the counts on ``$fatal`` and on a
time-out. Assertions are off in these runs, since Verilator 5.052 fails the handshake assertions
that use ``$stable`` after ``|=>`` from the first cycles, where the simulator passes them. The
testbenches hold no covergroups yet, so there are no cover points to report. Once they have some,
Verilator counts them (``--coverage-user``) and the summary lists them.

Waivers
~~~~~~~

dv/coverage_waivers.txt lists the code left out of the count, each part with its reason. So far
it holds one rule: every ```ifndef SYNTHESIS`` part of rtl/, which holds assertions, their helper
registers and the testbench upset hooks.

Results
~~~~~~~

The figures below come from 84 of the 85 runs. The top-level test top_sizes was cut by the
time-out before the harness wrote counts on a time-out.
They were measured before the receive MACs, the RAM wrappers, the transmit editor, the FRER
unit and the switch core were split into the modules that doc/architecture.rst lists under module
structure, so each row of those files also counts the lines that have since moved out of it.

=====================  ===================  ===================
RTL file               Lines                Branches
=====================  ===================  ===================
mts_admission.sv       37 / 37 (100.0%)     74 / 74 (100.0%)
mts_buffer.sv          17 / 17 (100.0%)     20 / 20 (100.0%)
mts_cdc_event.sv       5 / 5 (100.0%)       8 / 8 (100.0%)
mts_cdc_fifo.sv        15 / 19 (78.9%)      32 / 32 (100.0%)
mts_cell_mgr.sv        79 / 81 (97.5%)      64 / 64 (100.0%)
mts_crc32.sv           4 / 4 (100.0%)       4 / 4 (100.0%)
mts_csr.sv             111 / 111 (100.0%)   70 / 70 (100.0%)
mts_csr_counters.sv    54 / 54 (100.0%)     46 / 46 (100.0%)
mts_csr_tables.sv      91 / 92 (98.9%)      74 / 74 (100.0%)
mts_ecc_ram_1r1w.sv    3 / 3 (100.0%)       10 / 10 (100.0%)
mts_ecc_ram_sp.sv      3 / 3 (100.0%)       10 / 10 (100.0%)
mts_egress_reader.sv   20 / 20 (100.0%)     72 / 76 (94.7%)
mts_egress_select.sv   22 / 22 (100.0%)     17 / 20 (85.0%)
mts_frer.sv            42 / 53 (79.2%)      50 / 62 (80.6%)
mts_gate_adder.sv      3 / 3 (100.0%)       no points
mts_gate_ctrl.sv       40 / 40 (100.0%)     35 / 36 (97.2%)
mts_gate_divider.sv    14 / 15 (93.3%)      18 / 18 (100.0%)
mts_gate_engine.sv     40 / 42 (95.2%)      108 / 112 (96.4%)
mts_gcl_store.sv       95 / 96 (99.0%)      114 / 116 (98.3%)
mts_gmii_rx.sv         25 / 29 (86.2%)      49 / 50 (98.0%)
mts_gmii_tx.sv         9 / 10 (90.0%)       20 / 20 (100.0%)
mts_hsiao_enc.sv       0 / 2 (0.0%)         no points
mts_hsiao_table.svh    1 / 6 (16.7%)        no points
mts_ingress.sv         44 / 49 (89.8%)      128 / 132 (97.0%)
mts_ingress_parser.sv  16 / 20 (80.0%)      14 / 14 (100.0%)
mts_lookup.sv          69 / 71 (97.2%)      98 / 98 (100.0%)
mts_ptp_clock.sv       16 / 16 (100.0%)     26 / 26 (100.0%)
mts_queue_mgr.sv       40 / 40 (100.0%)     30 / 30 (100.0%)
mts_ram_1r1w.sv        7 / 18 (38.9%)       16 / 18 (88.9%)
mts_ram_sp.sv          7 / 30 (23.3%)       14 / 16 (87.5%)
mts_reset_sync.sv      1 / 1 (100.0%)       2 / 2 (100.0%)
mts_switch_core.sv     2 / 2 (100.0%)       4 / 4 (100.0%)
mts_sync.sv            1 / 1 (100.0%)       2 / 2 (100.0%)
mts_time_copy.sv       3 / 3 (100.0%)       8 / 8 (100.0%)
mts_tmr_copy.sv        1 / 1 (100.0%)       2 / 2 (100.0%)
mts_tmr_reg.sv         no points            - / / (2)
mts_ts_capture.sv      5 / 5 (100.0%)       12 / 12 (100.0%)
mts_ts_fifo.sv         5 / 5 (100.0%)       8 / 8 (100.0%)
mts_tx_editor.sv       53 / 59 (89.8%)      124 / 140 (88.6%)
mts_xgmii_rx.sv        27 / 31 (87.1%)      39 / 56 (69.6%)
mts_xgmii_tx.sv        19 / 21 (90.5%)      19 / 20 (95.0%)
total                  1046 / 1137 (92.0%)  1443 / 1512 (95.4%)
=====================  ===================  ===================

The total meets the 90% target for lines and for branches. Most uncovered lines in mts_ram_sp,
mts_ram_1r1w, mts_hsiao_enc, mts_hsiao_table.svh and mts_frer are constant functions that set
parameters (macro sizes, Hsiao columns, lane widths), which run only at elaboration. They are the
next waiver candidates. What the tests really miss is in these units:

- mts_xgmii_rx (69.6% of branches): a start on lane 4, a frame that ends in the same word as its
  spill, and an abort while a spill is pending. The unit test stops at its watchdog under
  Verilator, so only the payload top-level test reaches the unit there.
- mts_frer (79.2% of lines): the stream WRITE and RESET commands of the command pipeline.
The other units below 90% (mts_cdc_fifo, mts_ingress_parser, mts_tx_editor and
mts_egress_select) show their missed lines in ``BUILD/coverage/annotated/``, marked with ``%000000``.

The unit tests egress, frer, gmii_rx, ingress, ram, tx_editor, xgmii_rx and xgmii_tx, and the
top-level tests top_upsets and top_flush, fail under Verilator, and none of them is a known
failure. Their counts are kept. The runs took 17 minutes on a shared eight-core machine with
the builds already done, and the builds took up to 24 minutes more there.
