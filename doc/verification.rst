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

``make coverage`` measures line and branch coverage of rtl/ and the cover points of the
testbenches with Verilator. It builds every unit testbench, and the top-level testbench once for
each set of ``-G`` parameters in dv/top/tests.list, so all bus-variant top-level tests share one
build. It then runs the tests of ``make test`` with the same seed and with assertions on, each unit
test once from zero and once from a random start, and merges the counts of the runs that passed
with ``verilator_coverage``. The merged file, an annotated copy of every source and the summary go
to ``BUILD/coverage/``. A line or branch point counts once across every instance and parameter set
of its module. Testbenches and the macro models are left out.

Every run writes its counts, also on ``$fatal`` and when it is cut at ``COV_TIMEOUT`` seconds, but
the counts of a failed run are left out of the figures. The target fails when a build fails, when
a run writes no counts, when a run fails and is not listed in dv/known_failures.txt, when lines or
branches are under 90%, or when a cover point is never hit and is not waived. The summary is
written in every case, so a failing target still shows all figures.

Cover points
~~~~~~~~~~~~

dv/top/mts_tb_cover.sv holds the covergroups of the top-level tests. It is bound to the counter
block (``mts_csr_counters``), whose inputs carry one event for every counted outcome, so the cover
points see the same events as the counters that software reads. Verilator counts the bins
(``--coverage-user``) and the summary lists each bin with its count, named by its covergroup path.
Verilator's ``get_coverage()`` returns zero, so the figures are read from its output.

==========================  =====================================================================
Covergroup                  Bins
==========================  =====================================================================
``cg_admission_drop``       every admission drop reason (FCS, receive error, runt, oversize,
                            buffer full, quota, no destination, FRER, flush) on every port
``cg_egress_drop``          link-down discard, uncorrectable read and flush cut on every port
``cg_admitted_class``       admitted frames of every traffic class
``cg_ecc``                  single and double errors in each of the seven protected RAMs
``cg_tmr``                  corrections of the PTP clock, the residence clock and the GCL store
``cg_tmr_gate``             corrections of the gate engine of every port
``cg_flush``                an automatic flush
==========================  =====================================================================

The test plan's other cover points are not carried by a covergroup yet: a class committed with its
gate open and one refused by the fit rule within one frame time of the close, R-TAG insert, strip
and keep at 64, mid-size and 2,000 bytes, the FRER outcomes, the PTP event messages on L2 and
UDP/IPv4 in both variants, each reset alone, during traffic and on an idle port, a time set and an
add with frames queued, and a config change pending, cancelled and swapped. They need monitors on
the egress selection, the editor, the stream table, the clock and the gate engine.

Waivers
~~~~~~~

dv/coverage_waivers.txt lists the code left out of the count, each part with its reason, as
``FILE LINES REASON``. Every ```ifndef SYNTHESIS`` part of rtl/ is left out, which holds
assertions, their helper registers and the testbench upset hooks. A line ``cover PREFIX REASON``
waives every cover point whose path starts with PREFIX. A waived point is still listed with its
count.

Simulator differences
~~~~~~~~~~~~~~~~~~~~~

Under Verilator 5.052, with assertions off, eight unit tests and two top-level tests failed where
the simulator of ``make test`` passed them. The causes were these.

=====================  ======================================================================
Tests                  Cause and fix
=====================  ======================================================================
xgmii_tx, xgmii_rx,    A local with an initializer inside a loop of an ``always`` or
frer                   ``initial`` block is static, so the language runs its initializer once.
                       Verilator does so and the other simulator ran it on every pass. The
                       testbenches now declare these locals ``automatic``, as do cdc_fifo and
                       gmii_loop, which were not affected.
ram                    A Verilator defect. A part-select written from ``$urandom`` that runs
                       past the top bit of the word leaves the bits above the top set, and the
                       word then compares unequal to its own value. The testbench fills a
                       wider word and cuts it to width.
ingress                A Verilator defect. When one process makes two nonblocking writes to
                       one variable in one time step, Verilator commits them in source order,
                       not in the order they ran, so the receive driver's drop of ``rx_valid``
                       after a word won over the raise for the next word. The drop now stands
                       above the raise in the source.
gmii_rx, egress        The random streams of the two simulators differ, and both tests held a
                       hidden assumption that the other stream happened to meet. The GMII
                       receive test judged an aborted frame by the backpressure of the moment
                       its end was collected, and now by the backpressure it was sent under.
                       The egress test assumed an idle port before two long frames near a
                       close, and now waits for the backlog to reach its floor.
tx_editor              The other random stream found a design fault, kept as a directed case
                       and a known failure. On XGMII a stripped L2 PTP copy right after a copy
                       with a bad buffer word commits one cycle after the wire time.
=====================  ======================================================================

With assertions on, the unit tests admission, buffer, cell_mgr, gate_ctrl, gcl_store and lookup
fail under Verilator from the first cycles after reset, always in a concurrent assertion inside a
generate loop and never in the loop's first instance. This is a third Verilator defect. ``$stable``
or ``$past`` of a signal declared inside a generate loop gives wrong results in every instance but
the first, while ``$stable`` of the indexed signal outside the loop (``$stable(data[port])``)
gives the right one. That form is no workaround where the signal is an element of an unpacked
array (``$stable(rec[port])`` in mts_admission stops Verilator with an internal error), so these
assertions need the previous value held in a register of their own. No workaround has been
applied to the RTL yet, so these six unit tests fail in ``make coverage`` and pass in
``make test``. The payload-variant smoke test fails under Verilator for the same reason (404
reports from the read and write checks of mts_buffer), although its own checks pass and the
cover points counted its admitted frames.

The top-level tests top_upsets and top_flush also failed under Verilator. They have not been run
there since the fixes above, because the top-level build did not finish on the loaded machine,
so their cause is not known yet.

The minimal cases are in dv/tests/cases/: verilator_partselect_top.sv, verilator_nba_order.sv and
verilator_generate_past.sv show the three Verilator defects, and static_initializer.sv the static
initializer. Each prints ``TEST PASSED`` in the simulator of ``make test`` and ``TEST FAILED``
under Verilator 5.052. To avoid the first two defects in a testbench, write random data into a
word at least as wide as the part-selects, and never let one process write a variable twice with
``<=`` in one time step from two statements whose source order differs from the order in which
they run.

The Verilator runs also show that the testbenches are worth linting. slang reports each static
initializer as ``-Wexplicit-static``.

Results
~~~~~~~

The last complete run of ``make coverage`` was made before the rules above, with assertions off
and the counts of failing runs included. Its figures came from 84 of the 85 runs, because the
top-level test top_sizes was cut by the time-out before the harness wrote counts on a time-out.
A complete run under the present rules, with the cover points, has not been made yet, so no
cover point count is given here.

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
  spill, and an abort while a spill is pending. The unit test then stopped at its watchdog under
  Verilator (a static initializer, see above), so only the payload top-level test reached the
  unit in that run.
- mts_frer (79.2% of lines): the stream WRITE and RESET commands of the command pipeline.
The other units below 90% (mts_cdc_fifo, mts_ingress_parser, mts_tx_editor and
mts_egress_select) show their missed lines in ``BUILD/coverage/annotated/``, marked with ``%000000``.

Run time
~~~~~~~~

Most of the time goes into the C++ compile of the Verilator models. The runtime library is now
compiled once and copied into every build, which leaves two compile units for a small unit
testbench instead of eight, and every compile runs under make's own job limit, so ``make -jN
coverage`` never runs more than N compiles. All bus-variant top-level tests share one build and
the payload-variant test a second one. The top-level build is the longest single step, with about
170 C++ files. Under the load of the shared machine (a load average of 40 to 55 on eight cores)
a unit build took 1.5 to 6 minutes and the top-level build did not finish within 20 minutes, so
no cold wall time of ``make coverage`` has been measured under the present rules. The earlier run
took 17 minutes for the runs and up to 24 minutes more for the builds.

Continuous integration runs ``make coverage`` in the background on half of the cores from the
start, beside ``make lint``, ``make elab``, ``make mutants`` and ``make formal`` on the other half,
shows its log once they are done, and ends with ``make test``.
