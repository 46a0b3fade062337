Design review
=============

Before design work started, the plan was worked through concrete cases by reviewers who had no part
in it: operations that meet on the same state, full queues, errors and resets in mid-operation, and
the budgets recomputed. Each row below is a fault shown with its failing case, the fix now in
doc/architecture.rst and doc/interface.rst, and the test or run that covers it. Rows 15 to 18 come
from a second review of the changes that the first one caused, and rows 19 to 27 from a review of
the pipelined release path of the cell manager and the pipelined register read path. Rows 28 to 61
come from the hardening round: independent readings of the RTL of the release pipeline, the register
read path, the list store's read pipeline and the gate engine's time step handling, of every RTL
change of the round, and the new top-level tests of uncorrectable errors, protected heads, the
minimum receive gap and the specification's bounds. Rows 62 to 66 come from an independent reading
of the receive side of the MAC merge sublayer, and rows 67 to 95 from the integration of its
transmit side and the readings of the other frame preemption units, except row 72, which was found
by reading the register block after release 1.0. Rows 80 to 84 come from the review of the frame
preemption plan before its RTL was written. Rows 96 to 101, 105, 106 and 109 to 112 come from a
reading of the RTL and the constraints against the specification after frame preemption landed, and
the other rows from 102 on from independent readings of their mends and of the specification, except
row 126, which the full-size synthesis of the bus top found, and rows 127 to 131, which came from
top-level and unit cases of the gate engine's checks and the list store's bounds and from the
readings of their mends. Rows 135 to 137 come from top-level cases of the transmit editor and of
the change time, and rows 138 to 140 from the reading of the editor's mend and from its tests. The last column names the tests and runs that exist and says whether they pass. A top-level test passes
unless it is on the known-failures list (dv/known_failures.txt), and the unit tests, make model and
make formal were run on the committed design. A test marked planned does not exist yet.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 32 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A 1 Gb/s port has class 0 open through seven entries of 5 us (35 us). The close time looked
       one entry ahead and never exceeded 10 us, so a 1,518-byte frame (12.3 us) never fit, blocked
       its queue, and every later class 0 frame was dropped.
     - high
     - At config change a backward pass stores, for every entry and class, the open run after the
       entry in all three list copies, saturating at ``OPEN_RUN_CAP``. The close time is the end of
       the current entry plus its open run.
     - top_gate_open_run with the gate compliance check (passes). The gate_ctrl and gcl_store unit
       tests check the close time over the seven short entries (pass).
   * - 2
     - The reader prefetched frame B while A (1,500 bytes) was still being read. B passed the fit
       check at 0.1 us, started at 12.3 us and ended 4.6 us into the next protected window, and a
       class 7 frame that arrived meanwhile waited behind both.
     - high
     - The egress commits only when the last word of the current copy has left the reader, chooses
       from the head cache, and checks the projected end against the absolute close time.
     - top_gate_late_priority (passes). The egress unit test sends two long frames near a class 0
       close with a late class 7 arrival (passes).
   * - 3
     - At 1 Gb/s with 128 bytes still to send, a 64-byte frame with 700 ns left before the close
       passed the fit check and ended about 1 us after it.
     - high
     - The fit check adds the transmit backlog (now + backlog + wire time + guard margin against
       the close time).
     - top_gate_fit_edge, one byte time of slack on each side of the close (passes). The egress
       unit test checks the fit one byte time either side of the close, from an idle port and
       behind a long frame (passes).
   * - 4
     - At 10 Gb/s the egress timestamp took about 50 ns (8 port cycles) to come back from an event
       raised at the SFD, while an untagged correctionField is 3 cycles into the frame.
     - high
     - The commit event is raised as the first word enters a stall-free path of ``EDIT_PATH``
       transmit cycles, longer than ``TS_RETURN_MAX``, and that path is part of the egress latency.
     - The tx_editor unit test checks the correctionField of L2 and UDP messages on both variants,
       and the editor asserts that each correction is ready when its word leaves the path
       (passes). top_ptp checks exact corrections on the bus variant (passes). top_payload_ptp
       sends untagged L2 Sync messages back to back at 10 Gb/s, then L2 and UDP messages with and
       without a C-tag, on two port pairs at once, and checks every correctionField exactly against
       the timestamp FIFO entries and every stamp against the line (passes).
   * - 5
     - A unicast frame whose only queue was full got a reference count of 0 and no descriptor, and
       its cells and quota leaked. A count of 3 was overwritten to 2 after one copy had already
       been released, so the frame was never freed.
     - high
     - Admission reserves queue places and writes the reference count once, equal to the reserved
       copies, before the first enqueue. An empty destination set frees the frame at once.
     - top_full_queues, top_full_queues_release and top_reset_tx, each ending with FREE_CELLS at
       1,024 (pass). The admission unit test (passes). The cell manager proof in make formal
       (reference count reaches zero once, after the last release; bounded, 16 cells) passes.
   * - 6
     - A flush rebuilt the free list while port 2 was mid-frame. Its later release freed a cell that
       now headed a new frame, which was freed again while queued, and pool cells ended up both in
       the pool and on the free list.
     - high
     - The flush is a sequence: stop admission and allocation, empty the pool, abort every egress
       copy without release, wait until every pipeline is idle, then rebuild and clear.
     - top_flush, a double-bit injection into each buffer management RAM under traffic, with
       every port forwarding after each flush and FREE_CELLS back at 1,024 (passes). The cell_mgr
       unit test starts a flush by a double-bit error in each RAM under traffic, and the egress
       unit test cuts copies at each point (pass). The cell manager ownership proof in make
       formal (bounded, 16 cells) passes.
   * - 7
     - Port 3's receive toggle was 1 when its reset asserted. The toggle returned to 0, the core took
       a timestamp for no frame, and every later frame carried its predecessor's timestamp. The same
       held for a core reset and the transmit return path.
     - high
     - The toggles live under their FIFO's reset handshake. Edge references reload and pairing
       queues clear when the handshake completes.
     - top_reset_core, top_reset_rx and top_reset_tx, and their _ptp versions with exact
       correctionField (pass). The cdc_fifo unit test resets either side in traffic with events
       (passes), including a short write reset swept across the handshake. The FIFO order proof
       across resets of either side in make formal passes (bounded, 60 steps).
   * - 8
     - The stream scrubber read stream S, a frame then wrote generation counter 101, and the
       write-back restored 100. The next frame reused 100 and was discarded downstream. The same
       held for a list entry written by software and for an FDB insert.
     - medium
     - Each table has one write owner. Scrub corrections go through it and are cancelled when the
       word was written after the scrub read. A double-bit error is never written back.
     - The FRER pipeline model (formal/murphi/frer_pipeline.m) in make model (pass, 433,140
       states), which fails when the watch starts after the scrub read. The frer unit test
       runs FRER case 4 of dv/tests/cases/frer_recovery_cases.txt and frame writes around scrub
       reads, and kills mutant m20 (pass). The lookup unit test checks the FDB scrub correction
       (passes). top_scrub_writes (passes) flips an FDB way and a gate control list admin entry,
       watches for the scrub read at the RAM macro pins, and writes the entry anew from six cycles
       before the next scrub read to three cycles after it. In every trial the new entry reads
       back, and in 9 of 10 FDB and 4 of 10 list trials the new write landed while the correction
       was pending. It also flips a generating stream's entry again and again under traffic, and
       every sequence number is handed out once, as the model predicts. top_payload_scrub_writes
       (passes) runs the same on the four ports of the payload variant.
   * - 9
     - A 64-byte tagged frame stripped of its R-TAG left as a 58-byte runt, the fit check's L - 6
       underestimated its wire time by 6 bytes, and a 2,000-byte frame with an R-TAG inserted grew
       to 2,006 bytes.
     - medium
     - Pad to 64 bytes after stripping, wire time max(L +/- 6, 64) + 20 bytes, and 2,006 bytes
       allowed on transmit.
     - top_rtag_sizes, with the pcap files checked by tshark (passes). The egress unit test checks
       wire times of inserted and stripped R-TAGs and the 64-byte minimum (passes).
   * - 10
     - Copy A of sequence N was truncated by port 0's quota with a good FCS. Recovery recorded N,
       A was dropped, and the good copy B on port 1 was discarded as a duplicate.
     - medium
     - Admission settles every other drop reason and the destination set before recovery, so only
       frames that will be admitted reach it.
     - make model runs the FRER message model (formal/murphi/frer_messages.m), and the frer unit
       test runs FRER case 1 (pass). top_frer_quota (passes) holds path A at its quota with
       frames behind a closed gate, so six copies are truncated with a good FCS, and every copy on
       path B passes. Once the quota is free B's copies are discarded, and a copy with a bad FCS
       on A leaves B's copy to pass. top_payload_frer_quota (passes) does the same with the
       payload variant's 128-byte cells.
   * - 11
     - Recovery at one frame per cycle needed two accesses per frame on a single-port table and a
       bypass loop of 2.0 to 2.3 ns against the 1.876 ns period, for far more rate than needed (0.11
       frames per cycle at most).
     - medium
     - One frame every two cycles, with a two-cycle read-modify-write loop and a bypass, optionally
       in a 1R1W register file.
     - The FRER pipeline model (not finished, see finding 8). The frer unit test runs FRER case 3
       and back-to-back frames of one stream (passes). top_frer (passes) covers replication and
       recovery of two paths. top_frer_burst (passes) runs four streams on the four port pairs
       at line rate, the two copies of each number ending within three core cycles of each
       other, and checks every output and stream counter against the model. Which copy of a
       pair is admitted first is free, so DROP_FRER is checked as the sum over the pair.
       top_payload_frer_burst (passes) runs two streams on the payload variant's two pairs.
       Synthesis timing of ``mts_frer`` is not yet closed in make synth.
   * - 12
     - With L1 oper and L2 loaded and swapped, the admin bank read back L1, and re-arming with only
       a new base time put L1 back into operation.
     - medium
     - After each swap the new oper list is copied back into the admin bank, and admin accesses
       wait until the copy is done.
     - top_gcl_rearm and the gate_ctrl unit test re-arm with a new base time only (pass).
   * - 13
     - A frame that starts in XGMII lane 4 has its SFD 3.2 ns later than one that starts in lane 0,
       but both raised the event in the same cycle.
     - low
     - The event carries the start lane, and a lane 4 start adds 3.2 ns.
     - The xgmii_rx unit test checks the start lane of both lanes, and the ptp_clock unit test the
       3.2 ns correction (pass). top_payload_lanes alternates lane 0 and lane 4 starts and compares
       the mean receive stamp of each lane with the SFD's time on the line, where the missing
       correction would show as 3.2 ns (passes).
   * - 14
     - With eight ports queued on the shared divider, about 1 us passed before the result, by which
       time the computed change time could be in the past.
     - low
     - The change time is the first cycle start at or after the ConfigChange time plus
       ``CHANGE_MARGIN``, which covers the divider's worst case.
     - top_gcl_past_base and the gate_ctrl unit test arm every port at once with past base times
       (pass). The gate_ctrl unit test kills mutant m29, a margin carry below a 65,536 ns
       boundary.
   * - 15
     - The three copies of a gate engine register had the same inputs and next-state logic, so
       synthesis merged them into one flop, and one upset reached the gate output.
     - high
     - Each copy is its own module instance with its register, voter and next-state logic, and
       synthesis keeps their hierarchy. make synth counts the register copies and fails if any bit
       has fewer than three.
     - make synth register copy count, which found three copies of every gate engine, clock and
       gate list read pipeline register in both variants. make pnr counts them again in the routed netlists of the gate
       control (3 x 2,485 registers) and the PTP clock (6 x 101), and both pass. make gatesim flips
       state bits of one engine copy at a time in the routed gate control, and each upset is
       outvoted with one mismatch cycle (passes).
   * - 16
     - The egress held its wire-free time as an absolute time. After the clock was stepped back by
       1 s, every fit check failed for 1 s, and the gate engines waited for a boundary 1 s away with
       their gates frozen.
     - high
     - The backlog is a duration decremented every cycle. On a time step every engine closes its
       gates and restarts at the place the divider finds for the new time, within
       ``RESYNC_CYCLES``.
     - top_gcl_time_step, RESYNC clear within ``RESYNC_CYCLES`` and gates following the schedule
       after a set and an add (passes). The gate_ctrl unit test steps the time and the egress unit
       test runs random time steps (pass). The gate_ctrl proof checks the closed gates after a
       step, the swap and the gates against a running list at small sizes, bounded (passes). Its
       resync bound holds no whole resync at the committed depth and fails when run deeper, and a
       step in the first cycle of a pending change was found to skip the resync (known issues).
   * - 17
     - A Sync was stamped at ingress, software added 1 ms to the clock while it was queued, and its
       correctionField grew by 1 ms.
     - high
     - The correction uses a residence clock that takes the same increment but is never set or
       stepped.
     - top_ptp_time_step, a set and an add while PTP frames are queued (passes). The ptp_clock
       unit test checks that the residence clock ignores set and add (passes).
   * - 18
     - Software armed a change and then rewrote an entry and the list length before the change
       time. The open runs and the change time computed at ConfigChange no longer matched the list
       that was swapped in, and frames overran their gate close.
     - medium
     - While a change is pending, admin writes are refused with ``pslverr``. ConfigCancel drops the
       change, and a new ConfigChange repeats every check.
     - top_gcl_pending_writes (passes), and the gate_ctrl unit test cancels and repeats a change
       (passes).
   * - 19
     - A frame with two copies is admitted and INJ_ECC is armed for REFCOUNT. Release A writes its
       count with the error, and release B, two cycles later, takes A's count from the write in
       flight, reaches zero and writes nothing. The corrupt word is never read, so there is no
       ECC_UNCORRECTED count and no flush. An error armed during a flush went into a rebuild word
       that is never read either.
     - medium
     - The count RAM and the frame info RAM take an armed error only with an admit's write, which
       the frame's first release reads from the RAM. The error injection section states this.
     - cell_mgr unit test, an error armed before two releases two cycles apart and one armed during
       a flush (passes). top_inject (passes).
   * - 20
     - A release within four cycles of an earlier write of the same count word reads the old word
       and takes its count from the write in flight. The specification did not say whether an error
       in the old word counts, and the RTL counted it and flushed.
     - low
     - The ECC result of a read that forwarding replaces is ignored. A release dropped during a
       flush reads nothing. The 1R1W wrapper returns the old word for a read and a write of one
       address in one cycle.
     - cell_mgr unit test, a double-bit error between two back-to-back releases causes no count and
       no flush (passes). The ram and ecc_ram unit tests check the read during a write (pass).
   * - 21
     - A free reached the cell manager during the rebuild of a flush, waited until FLUSH_BUSY
       cleared, and then spliced cells that the rebuild had already put on the free list, so 1,023
       cells were granted twice.
     - low
     - While a flush runs, the intake takes every admit, free and release in the cycle it is offered
       and drops it. A frame cut by the flush raises no free, and copies cut during a flush count in
       DROP_FLUSH.
     - cell_mgr unit test, a free, an admit and eight releases in one cycle of the rebuild (passes).
       top_flush (passes).
   * - 22
     - A frame gets no cell (PORT_QUOTA 0, or no free cell at its start). A free of zero cells
       spliced a stale head and tail into the free list.
     - low
     - Admission sends no free for a frame without cells, and the cell manager drops a free of zero
       cells.
     - cell_mgr unit test, first cell denied on quota 0 and on a full buffer, then a full refill
       grants every cell once (passes). top_quota and top_buffer_full (pass).
   * - 23
     - The specification did not say when a PORT_QUOTA write applies, when FREE_CELLS and CELLS_USED
       show a returned chain, or the order between a cell request and the return of a chain of the
       same port.
     - low
     - No RTL change. A quota write applies from the second cycle after its access cycle, a chain is
       back within ``CELL_RETURN_MAX``, and the order within that bound is free.
     - cell_mgr unit test, quota changed in the cycle of a request, and the splice and intake bounds
       checked on every chain (passes). The longest seen are 9 and 0 cycles, far from the bound.
   * - 24
     - An ADMIN_GATES or ADMIN_INTERVAL read goes through the list store's arbiter behind gate
       engine fetches and copy-backs, and a voted read takes 4 cycles after the grant. The
       specification gave 2 wait states and named only COPY_BUSY as a reason to wait.
     - medium
     - No RTL change. These accesses wait for the store's grant and complete ``GCL_ACCESS_LATENCY``
       cycles after it. ``GCL_GRANT_MAX`` bounds the wait while the engines follow their schedule.
     - csr unit test, reads after a random grant wait (passes), and the read latency assertion in
       every top-level test. No test drives the arbiter to ``GCL_GRANT_MAX``.
   * - 25
     - A TS_RES_NS read of a full FIFO starts in cycle s and a push arrives in s+1. The pop came
       only in the ``pready`` cycle, so the push was refused and TS_OVERFLOW was set.
     - medium
     - The pop is decided and done in the read's start cycle, only if the FIFO held an entry then. A
       push before ``pready`` takes the freed place.
     - csr unit test, pushes 0, 1 and 2 cycles into a read of an empty and of a full FIFO (passes,
       fails on the earlier RTL). top_ptp (passes).
   * - 26
     - The accesses that wait for the init sequence were not listed, so an access in the first cycle
       after a reset could not be predicted.
     - low
     - The specification lists every access that waits until INIT_DONE. Every other register answers
       from the first cycle.
     - csr unit test, init probes of waiting and answering addresses (passes).
   * - 27
     - A driver polling FLUSH_BUSY right after CMD.FLUSH could read 0 before the flush had started.
     - low
     - FLUSH_BUSY, FDB BUSY and STREAM BUSY read 1 from the cycle after the command write, and
       CMD.FLUSH before INIT_DONE has no effect.
     - csr unit test, STATUS read right after CMD.FLUSH (passes). top_flush (passes).
   * - 28
     - A CMD.FLUSH write whose access cycle was the last cycle of a running flush, with FLUSH_BUSY
       still reading 1, started a second flush (FLUSH_COUNT 2), because the command reached the
       flush sequence a cycle later, when it was idle again.
     - medium
     - The register block drops CMD.FLUSH while a flush is active in its write cycle.
     - top_flush_at_clear, the csr unit test and top_flush (pass).
   * - 29
     - One flip of the gate list store's single init sequence flag reran the init walk, so every
       port's list was cleared in all three copies and fetches waited about 1,024 cycles.
     - high
     - The init flag and address are one TMR register with a vote per copy, and each RAM copy and
       writer copy walks from its own vote. A mismatch counts in TMR_GCL.
     - gcl_store_init_flip and its random start run (pass).
   * - 30
     - One flip of the store's single register access flag held off every later admin list access,
       so APB waited with ``pready`` low until a core reset.
     - high
     - The busy flag is taken from the voted tags of the read pipeline, and the register response is
       a TMR register counted in TMR_GCL.
     - gcl_store_busy_flip and its random start run, gcl_store's read pipeline upsets (pass).
   * - 31
     - A time step 1 ms past the change time, three cycles into the acceptance of a 64-entry change
       on a port with an oper list, let the engine find its place in the old list first, so the
       gates showed the old list for 322 cycles before the swap.
     - low
     - The engine stays in its step state with the gates closed until the change is pending or
       refused. ``RESYNC_CYCLES`` then counts from the end of the acceptance when the step stays
       before the change time.
     - gate_ctrl_accepted_step and its random start run, gate_ctrl unit test and proof (pass).
   * - 32
     - A copy waiting as a queue head behind a closed gate was held for milliseconds in plain flops,
       so one upset changed its length, R-TAG action or cell pointer (a wrong fit, a wrong edit or
       a wrong chain read with a leaked or doubly freed cell). A descriptor that entered an empty
       queue was never read from the ring, so 12 flips counted 7 corrections.
     - high
     - Every waiting head is held as the ring's Hsiao code word and corrected before selection and
       at the take. An uncorrectable head is hidden, withdrawn and starts a flush. A head from the
       enqueue has its ring word read back after the take, counted once with the head. Selection's
       first stage holds the head length and R-TAG action in three copies.
     - queue_mgr unit test (23 head upset cases), top_upsets_held, top_payload_upsets_held,
       top_head_upsets and top_payload_head_upsets (pass).
   * - 33
     - The list store's open-run precompute and copy-back writer was single, so one upset in its
       index or held list during a config change wrote the same wrong word into all three list
       copies.
     - high
     - Three voted writer copies, each driving its own RAM copy.
     - gcl_store unit test, 416 writer upset runs in eight phases (pass).
   * - 34
     - The store's owed TMR_GCL count saturated at three, so 24 disagreeing scrub reads meeting a
       pipeline or writer upset in each of 40 cycles, which owe 20 events, undercounted.
     - low
     - The count is sized for one upset per cycle (at most one event per list word) with an
       assertion at the bound.
     - gcl_store unit test, a pile-up of 64 events with 20 owed at most (passes).
   * - 35
     - Config changes on ports 0 to 6, each swapping again a change margin later, could keep the
       copy-back of port 7 waiting at every idle point, so COPY_BUSY and its admin accesses had no
       bound.
     - medium
     - Copy-backs of other ports are taken round robin, and ``COPY_BUSY_MAX`` is derived and its job
       part asserted.
     - gcl_store unit test, COPY_BUSY against back-to-back config changes (longest 4,007 of 15,418
       cycles), and the assertion in every test (pass).
   * - 36
     - An XGMII frame cut as oversize in its /T/ cycle and followed by a /S/ under 8 idle bytes
       later lost the next frame, uncounted.
     - high
     - A start is looked for in every idle cycle and in the cycle that ends a frame.
     - xgmii_rx unit test, minimum gap phase; top_payload_rx_gap (pass).
   * - 37
     - A frame whose /T/ was lost, followed by a /S/ under 8 idle bytes later, took the next frame
       in as error bytes of the first.
     - high
     - A /S/ in lane 0 or 4 ends the frame as one with a lost /T/ and starts the next.
     - xgmii_rx unit test; top_payload_rx_gap (pass).
   * - 38
     - The specification stated no minimum receive gap, and the tests left 12 bytes.
     - medium
     - The receive gap section states 8 bytes at 1 Gb/s and 5 bytes at 10 Gb/s, as IEEE 802.3
       clause 4.4.2 allows a receiver to see, and the outcome below it.
     - gmii_rx and xgmii_rx gap phases, the ingress rate check, top_rx_gap and top_payload_rx_gap
       (pass).
   * - 39
     - Short frames at the minimum gap overran the ingress's two-entry timestamp pairing queue and
       shifted every later timestamp by one frame.
     - high
     - The pairing queue holds 12 entries, the events of every frame that can sit between the
       receive MAC and the ingress.
     - ingress unit test with events 12 ahead (passes).
   * - 40
     - A /S/ one receive cycle after a start gave two start events one cycle apart, faster than the
       crossing carries them.
     - low
     - That start is refused, and an assertion keeps events two cycles apart.
     - xgmii_rx unit test, below-minimum phase (passes).
   * - 41
     - The transmit editor read one entry past its shift queues and its edit buffer tail, the XGMII
       FCS part-selects and the egress reader's lane select could pass their ends, and the RAM
       wrappers' row select could too, so the RTL gave x where a netlist gives a value, and the port
       side was proved only with x taken as any value.
     - low
     - Entries shift from a view of the entry above, the tail flag is picked by count, the FCS goes
       into a word of eight lanes, and lanes and rows are padded to a power of two.
     - The strict equivalence proofs of mts_port in both variants (``make pnr``), the transmit
       editor, XGMII transmit, egress and ram unit tests (pass).
   * - 42
     - In the routed gate control 469 of 601 tie cells tied flops in more than one engine copy, so
       one transient could set two copies.
     - medium
     - Every tie load gets its own tie cell in layout, and the routed TMR copy check fails on any
       tie cell, logic cell or constant that reaches two copies of one group.
     - The routed TMR check of the gate control, PTP clock and list store (``make pnr``, pass).
   * - 43
     - A STREAM_CMD RESET or WRITE of an entry with an uncorrectable error left STREAM_STATUS.DOUBLE
       at 0.
     - low
     - DOUBLE is taken from the answer of every stream command.
     - top_uncorrectable_stream and top_payload_uncorrectable_stream (pass).
   * - 44
     - ``EGRESS_LATENCY_MAX`` counted from the fit check alone does not hold for a copy committed
       while the copy ahead is still on the line: up to 1,937.9 ns on GMII and 302.5 ns on XGMII.
     - low
     - The bound counts from the later of the fit check and the free line, which the backlog
       already assumes, so the fit rule is unchanged.
     - The egress latency assertion in every top-level test (worst 445.1 of 512 ns bus, 213.9 of
       256 ns payload).
   * - 45
     - A frame in the slot after one of its own stream put the stream compare, the history shift
       and the pass decision on one recovery loop, which missed the clock at full size (payload
       -5.8 ps, and -180.6 ps on the bus top when synthesis merged the shifters behind the select),
       and the 32-bit counter adds were the register block's worst paths.
     - medium
     - The FRER data cycle finds the shift, history bit and reset timeout against every forwarding
       source, with the hits found a cycle ahead, and the counters add in 16-bit halves with a
       registered carry that a read adds back.
     - ``make synth`` of both tops (no FRER or counter path negative), the frer and csr unit tests,
       the FRER proof and the top_frer tests (pass).
   * - 46
     - The head valid and refill wait flags of the queue manager were plain flops. A valid flag
       flipped on shows a stale ring word as a head, so a copy could be sent twice and its cells
       released twice, and flipped off it hides a head.
     - high
     - Both flags of every queue are held in TMR with a vote. The ring pointers and counts stay
       single, and the protection boundary gives their worst effect.
     - queue_mgr unit test, four flag flips, and the queue_mgr proof (pass).
   * - 47
     - A flip of the flush sequence's ``init_done`` cleared INIT_DONE for good, so every table access
       hung and every cell request was denied, and a flip of its state into the rebuild jammed the
       sequence, so no later uncorrectable error started a flush.
     - medium
     - ``init_done``, ``seq_active`` and the flush state are held in TMR. The walk address and the
       drain counter stay single, and the protection boundary gives their worst effect.
     - cell_mgr unit test, a flip of one copy of each, the cell_mgr proof, top_flush and
       top_reset_core (pass).
   * - 48
     - A receive link drop of 20 cycles while the record of the frame before waited left the frame
       under reception uncut. It kept its cell, and the next frame took its lookup answer, so every
       later frame of the port was sent with the answer of the one before.
     - high
     - A link cut stays pending in the ingress until the frame is cut, holding off the receive
       FIFO, and the frame ends as a receive error with no bytes.
     - ingress_link_cut, the ingress unit test at seeds 1 and 6 and under Verilator, top_reset_rx
       and top_payload_reset_rx (pass).
   * - 49
     - A receive link drop in the cycle in which the ingress took the last word of a frame left the
       pending cut set with no frame to cut, so the port took no frame until a core reset.
     - high
     - A pending cut is dropped when the frame ends.
     - ingress_link_last and its random start run (pass).
   * - 50
     - A frame of no bytes (GMII SFD then ``gmii_rx_dv`` low, XGMII /S/ then /T/ in lane 0 of the
       next cycle) added 1 to RX_BYTES.
     - low
     - The receive word marks an empty last word, and the ingress counts it as no byte.
     - top_empty_frame, top_payload_empty_frame, gmii_rx and xgmii_rx unit tests (pass).
   * - 51
     - A match stream's first frame after a RESET or a reset timeout left STREAM_HISTORY at 1, and a
       reset timeout of a match stream that kept the history of an earlier vector configuration left
       that history, which wrongly discards frames if the stream is later written back to vector.
     - low
     - A match pass leaves the history alone, and a reset timeout clears it in both modes, as the
       recovery table states.
     - frer_match_history and frer_match_timeout with their random start runs, the frer unit test
       (pass).
   * - 52
     - A copy cut by a flush (CMD.FLUSH, or a LINK or DESCRIPTOR uncorrectable error) went out at its
       full length with zero bytes from the cut on, where the specification ends it with eight zero
       bytes after the bytes already read, and a copy cut right after its metadata word left a
       12-byte runt on the line.
     - medium
     - The transmit word carries a cut flag, and the editor ends a cut copy after eight zero bytes
       and aborts it. The metadata word waits for the first buffer word, and the staged words drain
       before the cut word.
     - top_drop_flush, top_payload_drop_flush and top_payload_flush (pass).
   * - 53
     - A frame under reception when a flush started added only its bytes before the cut to RX_BYTES,
       a number that depends on timing. The specification was silent on this case.
     - low
     - The frame is received to its end in discard mode and counts its whole length, with its
       lookup answer dropped. A receive reset before the end still counts it with no bytes.
     - top_drop_flush, top_payload_drop_flush and the ingress unit test (pass).
   * - 54
     - An uncorrectable DESCRIPTOR error of the third of several held copies also cut the copy ahead
       of it, and the specification did not say which copies a flush may cut.
     - low
     - No RTL change. The specification states that a copy wholly in the transmit FIFO goes out
       whole and that an uncorrectable head word is found when it enters the head, so its flush can
       cut the copy that its port is reading.
     - top_uncorrectable_chain and top_payload_uncorrectable_chain.
   * - 55
     - A frame cut by a flush and still received in discard mode, whose last word came in the cycle
       the receive link fell, counted no bytes, although it had ended whole.
     - low
     - The length is dropped only when the link falls before the last word.
     - ingress_flush_link_last and its random start run (pass).
   * - 56
     - A flush that met a copy whose every word had been read from the buffer, with its last word
       still short of the transmit FIFO, sent the copy whole and counted it as sent, where the
       specification cut every copy until its last word entered the FIFO.
     - medium
     - No RTL change. The specification cuts a copy only until its last word has been read from the
       buffer, because its data then no longer depends on buffer management state.
     - egress_flush_last and its random start run (pass).
   * - 57
     - A take of a head from the enqueue made the next cycle's read-back hold an enqueue, and a flush
       starting in the cycle after withdrew it, as admission does during a flush. The queues cleared
       correctly, but the queue manager's enqueue handshake assertion fired.
     - low
     - The handshake assertion is off while a flush runs, because admission withdraws a held
       enqueue then.
     - queue_mgr_flush_held and its random start run (pass).
   * - 58
     - Two bits of a head word flipped in the cycle between its commit and its take. The take
       counted one ECC_UNCORRECTED and asked for a flush, but the head's valid fell under the
       commit, so the selection's commit check and the queue manager's order checks fired, and the
       specification did not state the outcome.
     - low
     - A committed head stays valid through its take, and the order checks skip an uncorrectable
       head. The specification states that such a copy is taken and cut by the flush it starts.
     - queue_mgr_select_double and its random start run (pass).
   * - 59
     - A ring flip one cycle after the take of a head that entered an empty queue was counted,
       because the ring word is read at the read-back, while the specification placed the read at
       the take.
     - low
     - No RTL change. The specification places the read at the read-back, within ``NUM_PORTS`` + 1
       cycles of the take.
     - queue_mgr_flip_after_take and its random start run (pass).
   * - 60
     - A time step that showed in the first access cycle of a config change, with the new time still
       before the change time, let the gates reopen on the old list 127 cycles after the step for
       320 cycles of the acceptance, where the gates stay closed until the change is pending.
     - low
     - The change start keeps a step of its own cycle.
     - gate_ctrl_first_cycle_step and its random start run (pass).
   * - 61
     - A frame cut by a flush whose last word was the receive MAC's abort word for a full receive
       FIFO counted its bytes plus one in RX_BYTES, where an aborted frame adds nothing.
     - low
     - A flush-cut frame that ends in an abort word counts no bytes.
     - ingress_flush_abort and its random start run (pass).
   * - 62
     - Back-to-back preemptible frames at the minimum XGMII gap, from lane 0 and from lane 4. After
       each mPacket's last word the repacker spent up to two cycles closing it, and the next
       mPacket other than an express frame waited for the close, so the MAC's two-word queue
       overflowed and every third frame was aborted.
     - high
     - An ended frame moves to a closing buffer that drains ahead of the next frame, so the next
       mPacket's first word is taken in the cycle after the last word, and a new SMD-S in the cycle
       that ends the old frame. Counter events wait only for an event of the same counter. The
       remaining waits are listed in doc/architecture.rst with the worst case.
     - mm_rx_gap and mm_rx_new_start, each with its random start run (pass).
   * - 63
     - P_ENABLE cleared one cycle after the start event of an SMD-C that was taken with P_ENABLE
       set. The frame under assembly was ended before the fragment's first word reached the
       reassembly check, and the fragment was dropped as an SMD error.
     - medium
     - Each decision queue entry marks a continuation taken with P_ENABLE set, and the clear ends
       the frame only while no such entry waits and no fragment is being taken.
     - mm_rx_enable_clear and its random start run (pass).
   * - 64
     - A 2,100-octet SMD-S frame with a good FCS, cut by the MAC as oversize, counted an assembly
       error.
     - medium
     - An mPacket that the MAC cut as oversize counts no assembly error. The specification states
       that such an mPacket is judged by its first 2,001 octets and ends its frame.
     - mm_rx_oversize and its random start run (pass).
   * - 65
     - An initial fragment with a receive error and a good mCRC counted an assembly error.
     - medium
     - Only a fragment that ends with neither a good mCRC nor a good FCS counts, and the frame still
       ends with its receive error. The reference model of tb_mm_rx counts the same way.
     - mm_rx_error_mcrc and mm_rx, each with its random start run (pass).
   * - 66
     - Payload variant: an SMD-S fragment of 60 octets with a good mCRC, 12 idle octets, then a
       whole 300-octet SMD-S frame. The new start waited for the old frame's close and a counter
       event, the MAC queue overflowed, and the second frame arrived as 16 octets, aborted, with
       one assembly error too many.
     - medium
     - The fix of row 62: the old frame moves to the closing buffer as the new frame takes its
       first word.
     - mm_rx_new_start (both variants, at 12 idle octets and at the minimum gap) and the same case
       in mm_rx, each with its random start run (pass).
   * - 67
     - A preemptible copy of 1,500 octets by its metadata, cut by a flush after 40 octets (bus) or
       200 (payload), with an express frame ready 6 or 34 cycles after its grant, so the chosen cut
       lay past the copy's end. The cut stayed set after the copy ended, and the next good
       1,500-octet preemptible frame was cut at the stale word with no express frame waiting. The
       express frame after it could place no cut and waited 1,484 cycles on GMII against B = 143
       and 172 on XGMII against 18. A stale word in a later frame's last word sent the cut length
       in place of the word's own.
     - high
     - The chosen cut is cleared at every preemptible grant, frame end (aborted ones included) and
       link down, and an assertion checks that a set cut lies ahead in the frame on the line.
     - mm_tx_flush_cut and its random start run (pass).
   * - 68
     - A flush-cut copy whose end fell in the word of its cut. On GMII at addFragSize 0, a copy of
       64 octets cut at octet 60 lost its abort flag in the fragment and ended with a continuation
       of 4 octets and the inverted FCS, and a copy of 60 octets, where the cut took the whole
       word, ended with a continuation of 8 zero octets that were not part of the frame. On XGMII
       a copy of 60 octets cut at octet 64 sent 8 octets for the 4 left.
     - medium
     - The copy ends in that word, aborted, at its end or the cut, whichever comes first, and no
       continuation follows. The specification states this under Frame preemption, Transmit.
     - mm_tx_flush_cut, copies ending at and 4 octets short of the cut word's end at addFragSize 0
       and 1 on both variants, and its random start run (pass).
   * - 69
     - MM_VERIFY_TIME lowered below the time already waited after a verify mPacket. The verify
       timer compared for equality, so the next verify mPacket waited until the 8-bit ms count
       wrapped.
     - low
     - The timer runs out when its count reaches or passes the verify time.
     - mm_tx_verify_time and its random start run (pass).
   * - 70
     - mm_tx from a random start: a preemptible frame granted in the same cycle as an express frame
       became next left late and differed (first at XGMII cycle 12,368). The line model of
       mts_mm_tx took the grant and its preemptible state did not. Both registers are reset, and
       the cause was the testbench, which derived the editors' idle flags from queues that its
       rising-edge process pops. The pop changed the grant inputs inside the clock edge, so the
       two processes of mts_mm_tx saw different grants depending on the simulator's order.
     - low
     - No design change. The testbench updates the idle flags at the falling edge, with the
       requests, since the editors derive theirs from registers.
     - mm_tx and mm_tx.random (pass).
   * - 71
     - Verify in VERIFYING on either variant, then a receive reset of 200 ns. The transmit side never
       saw the reset, so verification went on with its old timer and no verify mPacket came within
       30 us, where the specification returns the state to INITIAL and starts again.
     - medium
     - mts_port gives mts_mm_tx the read link of the verify and respond crossing, which drops for a
       receive reset of any length and for nothing else. The verify state machine stays in INITIAL
       while it is down, from any state but DISABLED, and an assertion checks that.
     - The case "verify after a receive reset" of port_mm and port_mm.random (passes), and mm_tx
       (receive reset from SUCCEEDED and in mid-verify) with its random start run (pass).
   * - 72
     - An APB write whose setup phase fell in a core reset and whose access phase went on after the
       release completed as a read of address 0, because the setup registers still held their
       reset values. The write was lost without ``pslverr``, and the specification did not state
       the outcome.
     - medium
     - The register block refuses an access phase that has no setup phase since the release, in
       the second cycle after the release, with ``pslverr``, zero ``prdata`` and no effect. The
       specification states this rule and that a domain leaves reset at the second clock edge at
       which its reset input is high.
     - csr and its random start run, top_apb_reset (pass).
   * - 73
     - B was counted from the preemptible frame's start instead of from the later of that start and
       the express frame's floor, so an express frame ready late in an uncuttable remainder was
       projected early and could end after its close. Case: a 1,500-byte preemptible frame cut
       so that 100 octets remain, and a 64-byte express frame that becomes ready 30 octets into the
       continuation, with its class closing 160 ns after the end it would have if it started when
       ready. It was committed and ended 560 ns after its close.
     - high
     - The express start is max(T, X, min(E, max(S, T) + B)). S counts down to the floor T, so its
       countdown holds max(S, T) and B is added to it. A hold that sets while E is later than now
       also moves E and F by the cut's cost once, because the held remainder resumes with a
       continuation.
     - egress_fit_uncut_remainder, and the late ready, future start and hold charge cases of
       egress_fit (both variants), each with its random start run (pass).
   * - 74
     - A held preemptible frame end returns in the cycle in which a flush drops a fresh preemptible
       copy before its metadata word. The egress took the two as one departure, so the stream kept
       a copy that was gone and a class later moved out of it waited for ever.
     - high
     - Both departures count in that cycle, for the stream's count and for the count of a waiting
       class.
     - egress_streams_end_drop_meet and its random start run (pass).
   * - 75
     - Class 2 waits to move to the express stream for its preemptible frame on the line. A class 1
       copy committed to the preemptible stream after the change is dropped by a flush before its
       metadata word and was taken off class 2's count, so class 2 moved while its frame was still
       on the line.
     - medium
     - A dropped copy counts for a waiting class only if it was in the reader at the change. Each
       class keeps a flag for that copy until it loads its metadata word or is dropped.
     - egress_streams_later_drop and its random start run (pass).
   * - 76
     - With preemption active and the next hold time 6 us ahead, a 1,500-byte preemptible frame
       (12.2 us) must be refused and a 64-byte one taken. The test folders did not list the
       projection and countdown modules and did not build.
     - medium
     - The file lists of every egress_streams test now hold both modules. The fit rule with
       preemption was already in the selection and refuses the long frame.
     - egress_streams_hold_time_fit and its random start run (pass).
   * - 77
     - Transmit reset with two 300-byte copies queued in preemptible class 7 and two in express
       class 1. The two readers discarded their heads side by side, express first, in the order
       1, 1, 7, 7.
     - low
     - With the link down only the highest class with a head may be chosen, whatever its stream,
       and it waits for its own reader, giving 7, 7, 1, 1.
     - egress_streams_link_down_order and its random start run (pass).
   * - 78
     - GATE_ENABLE set in mid-entry on a port whose list holds. In the first cycle in which the
       gates and the hold follow the list, every close time and the next hold time were still all
       ones, so a check in that cycle could take a long frame past its class's close. Clearing
       GATE_ENABLE mixed the two settings the same way.
     - low
     - The close times and the next hold time take GATE_ENABLE one register earlier, since they
       have one stage more to go, so they change in the same cycle as the gates. A fit check samples the gates and the close
       times of one cycle and checks the gate again at its choice, so with the cycles aligned a check never mixes the settings. A check that saw
       a port still disabled, or a close time before the cut at a pending change, is one that the
       specification allows in that cycle, and only the later gate check can refuse it.
     - gate_ctrl_enable_close (both directions of GATE_ENABLE) and its random start run (pass).
   * - 79
     - The admission holds off the port while a preemptible frame is cut after 10 words, three
       64-byte express frames end, and the preemptible frame then ends. The express context kept
       the second frame's last word waiting behind the first frame's record and left the third
       frame in its FIFO, so the preemptible frame's end was taken first and it was settled ahead
       of the third express frame.
     - medium
     - The MAC merge sublayer marks every last word with the number of earlier ends of the other
       stream, and the ingress takes a last word only once the other context has taken that many,
       so the frames of a port are settled in the order in which they ended on the line.
     - ingress_order and ingress_streams, each with its random start run (pass).
   * - 80
     - GMII at addFragSize 0: an express frame becomes ready one octet after a 123-octet
       preemptible remainder starts. No cut is allowed, so the line stays busy 8 + 123 + 12 = 143
       octet times (1,144 ns), where the plan had counted 84, and the express frame ended 472 ns
       past its close whenever the guard margin was smaller. Verify mPackets and the XGMII start in
       lane 0 were not counted either.
     - high
     - B = 8 + (123 + 64a) + 12 octet times on the bus variant and the same rounded up to a multiple
       of 8 on the payload variant, never less than a verify mPacket with its gap. The fit rule
       counts B from the later of the express frame's floor and the preemptible frame's start, and
       while a change is under way it counts with the worse setting.
     - top_mm_block and top_payload_mm_block (an express frame ready near the start of a remainder of
       123 + 64a octets at every addFragSize, each wait checked against B), egress_fit and
       egress_fit_uncut_remainder, mm_tx (pass).
   * - 81
     - A 1,000-byte preemptible frame has just sent its SMD-S and an express Sync commits one octet
       later. If the express editor committed without a grant, its SFD came 608 ns after the time
       it was stamped with and its correctionField was 608 ns short.
     - high
     - Both editors request at their release level and commit only on a grant from mts_mm_tx, which
       grants so that the SFD or SMD-S comes exactly TX_EVENT_TO_SFD after the commit event, also
       when the frame cuts another or is cut.
     - top_mm_ptp and top_payload_mm_ptp (PTP event messages in both streams, preempted and
       preempting, at every addFragSize, every correctionField checked against the timestamp FIFO
       entries), mm_tx (pass).
   * - 82
     - A preemptible 1,000-byte frame commits at 90 us with its class open until 100 us, and an
       express frame or a Set-And-Hold-MAC at 95 us holds it, so the whole frame left after its
       window. With preemption not active an express frame waited behind a whole 2,000-byte
       preemptible frame that the projection did not count, and a verify restart turned frames
       committed under the short bound into waits behind whole frames.
     - high
     - Frames start on the line in the core's port-wide commit order and preemption only cuts. Both
       readers share one projection in commit order. A preemptible frame must end before the
       earlier of its class's close time and the next hold time (a ninth precomputed run per
       entry), no preemptible class is selected during a hold, and the active state and
       addFragSize change only between preemptible frames and are reported to the core.
     - top_mm_hold and top_payload_mm_hold (holds inside open preemptible windows, no preemptible
       octet after the hold advance), the commit order and gate checks of every preemption test,
       egress_streams_hold_time_fit, egress_fit, gate_ctrl_hold_edges (see the known failures for
       the hold tests).
   * - 83
     - Class 2 is preemptible and its 200-byte frame F1 has left the reader but is held or was cut
       after 60 octets. Class 2 is set to express and F2 completed before F1.
     - medium
     - The port returns each frame's end on the line per stream, and a class moves to its new stream
       only when every frame that was in its old stream at the change has ended on the line or was
       dropped before its metadata word.
     - top_mm_flip and top_payload_mm_flip (a loaded class flipped during a hold and in mid-frame,
       order checked), egress_streams and egress_streams_later_drop (see the known failures for
       top_mm_flip).
   * - 84
     - With P_ENABLE clear the link partner sends one SMD-S0 frame. Its start-of-frame event waited
       in the preemptible pairing queue with no frame, and once P_ENABLE was set every preemptible
       frame took its predecessor's timestamp.
     - medium
     - mts_mm_rx raises the start-of-frame event, with its stream, only for a start it writes into a
       FIFO (SMD-E or an accepted SMD-S), and an assertion checks one start per event per stream.
     - top_mm_smd and top_payload_mm_smd (SMD-S frames with P_ENABLE clear, rejected and broken
       starts while assembling, then PTP frames with exact corrections), mm_rx (pass).
   * - 85
     - MM_HOLD_ADVANCE and MM_RELEASE_ADVANCE read 0, so software that schedules a
       Set-And-Hold-MAC entry that far ahead of an express window leaves no time for the hold. Case:
       bus variant with preemption active at a = 0, a 123-octet preemptible frame granted in the
       transmit cycle before the hold is seen, whose last octet leaves 1,210 ns after the boundary.
     - medium
     - Both registers read a constant table by the variant and the active state and addFragSize in
       MM_STATUS. The specification derives every entry from the gate latency, the hold
       synchronizer, the commit-to-SFD latency and the longest run that cannot be cut, or a whole
       frame while preemption is not active.
     - csr and its random start run, top_mm_regs and top_payload_mm_hold (pass), and top_mm_hold.
       The hold tests bound every preemptible octet after a hold by MM_HOLD_ADVANCE and every
       continuation after a release on an idle line by MM_RELEASE_ADVANCE. top_mm_hold meets both
       bounds and stays on the known-failures list for a fault of the fit rule.
   * - 86
     - top_mm_resets: the core reset in mid-traffic with preemption active, then traffic again at
       addFragSize 1. Whole 1,000-octet preemptible frames left every port with their first four
       octets ORed with octets of an earlier frame (``4e 4d 54 5b 00 02`` for ``0a 00 00 00 00
       02``) under a good FCS. The realigner of ``mts_mm_tx`` kept the bytes past its count across
       a cut, a frame end and the link down of the transmit FIFOs, and ORed them into the next
       frame's first word.
     - high
     - The realigner masks every byte past its count and is cleared at each preemptible grant. A
       link down of either transmit FIFO (a core reset) now clears the realigner, the cut, the
       pause and every count of the preemptible frame exactly as a transmit reset does, and the
       editors clear their feed and composer state. An assertion checks that the first word of
       every frame on the MAC side is the first word that its editor offered after the grant.
     - mm_tx (link down in mid-fragment on both variants) and its random start run, port_mm,
       tx_editor and top_payload_mm_resets (pass). With the mask and the clears taken out, mm_tx
       fails on the new assertion. top_mm_resets shows no corrupted frame and no frame count error
       any more, but still fails on a later case after the core reset (known failures list).
   * - 87
     - A preemptible copy of 1,500 octets by its metadata, cut by a flush after octet 125 or 128,
       with two holds cutting it after frame octets 60 and 120, on both variants at addFragSize 0.
       The copy ended past the word of its second cut, but the realigner still held octets of the
       first cut's word, so the copy was taken to end in the cut word. The second fragment ended
       aborted at octet 120 and no continuation followed.
     - low
     - A copy counts as ending in its cut word only when the realigner's octets and the last word
       together fit in that word. Otherwise it is cut as usual and its last continuation goes out
       aborted, as the specification states under Frame preemption, Transmit.
     - mm_tx_flush_second_cut and its random start run, mm_tx_flush_cut (pass).
   * - 88
     - Two or three preemptible frames that wait for the line, with or without an express frame
       between, on XGMII at any addFragSize or with preemption not active. A preemptible frame was
       granted only once the preemptible frame before it had handed its last word to the MAC, and
       then took the 16-cycle editor path, so 120 to 128 octet times passed from the end of one to
       the /S/ of the next (top_payload_mm_traffic reached 0.948 of the ideal schedule). On GMII
       the last word is taken more than 16 cycles before the line is free, so the gap was right.
     - medium
     - The next preemptible frame is granted while the one before is on the line, for its
       projected end, when no cut is chosen in it and no mPacket or setting change waits, with up
       to two grants held. While a grant is held the frame on the line is not cut, and the hold
       cuts the granted frame at its first allowed octet instead, as the specification states
       under Frame preemption, Transmit and Hold and release.
     - mm_tx and its random start run (back-to-back cases on both variants, and a hold after the
       next grant), top_payload_mm_traffic, top_mm_traffic and top_payload_mm_hold (pass).
   * - 89
     - Six 200-octet preemptible frames waiting with preemption active, and a verify mPacket
       received while the first is on the line. The next preemptible frame was granted as soon as
       the line was one editor path from free, while an mPacket needs the line free, so the respond
       went out only after the sixth frame, and under saturated preemptible traffic never.
     - medium
     - A waiting mPacket or setting change goes ahead of the next preemptible frame: no preemptible
       frame is granted on an idle stream while either waits.
     - mm_tx_mpacket_wait and its random start run (pass).
   * - 90
     - The same six waiting frames on XGMII with addFragSize changed from 0 to 1 while the first is on
       the line. The setting is applied only in a cycle with no preemptible frame under way and no
       grant, which never came while frames waited, so frames 2 to 6 all went out with a = 0.
     - medium
     - As in the row before, the next preemptible frame waits while a setting change is pending, so
       the change takes effect at the end of the frame on the line.
     - mm_tx_change_wait and its random start run (pass).
   * - 91
     - A class 0 preemptible frame of 8,064 ns on the bus variant (top_mm_hold) ran into the hold at
       PTP 326,290 ns, because the preemptible frame ahead of it, committed on an idle line, started
       889 ns after its fit check against the 512 ns floor. The preemptible editor waits for 16
       transmit FIFO words more than the express one, which the read slot brings in about 480 ns.
     - high
     - A preemptible frame is projected from T_P, the floor plus ``PRE_RELEASE_EXTRA`` (511 ns bus,
       256 ns payload), in the fit check and at its commit, as the specification now states under
       Frame preemption, Fit rule with preemption.
     - egress_fit_hold (preemptible floor case) and its random start run, egress_fit,
       top_mm_hold and top_payload_mm_hold (pass).
   * - 92
     - On the bus variant (top_mm_hold) two express frames committed during a hold, with E stopped at
       497 ns, were compared with the stopped E and placed after it. Their update loaded F with X,
       below the stopped F, so the held remainder that resumes after them was lost and the
       wire-free time moved earlier at about 60 us.
     - high
     - An express frame committed while the hold stops E goes ahead of the held remainder. E moves
       to the later of E and its end, plus C, and F to the later of F, the new E and X.
     - egress_fit_hold (express frames of a hold case) and its random start run, egress_fit
       (held remainder case), top_mm_hold (pass).
   * - 93
     - Transmit domain in reset with the egress idle, and in one cycle MM_CLASS_PREEMPT moves class 7
       from express to preemptible while two 300-byte copies each of classes 1 and 7 reach the
       heads. Class 7 was blocked for the one cycle in which its stream caught up, so class 1 was
       discarded first, in the order 1, 7, 7, 1.
     - low
     - With the link down a higher head whose class is changing stream still holds the lower heads
       back, so the discards keep the order 7, 7, 1, 1.
     - egress_streams_link_down_flip and its random start run, egress_streams_link_down_order
       (pass).
   * - 94
     - A 1,500-octet preemptible frame committed on an idle line, the hold set 10 cycles later, a
       1,500-octet express frame committed during the hold, and the hold cleared 20 cycles after
       that commit. The rule put E at the later of E and the express frame's end, plus C, but the
       held remainder resumes behind the express frame once the hold clears, so F came out
       8,641 ns early on the bus variant and 127 ns early on the payload variant.
     - high
     - An express frame committed while the hold stops E is counted like a cut: E moves to the
       later of E and its start, plus its wire time and C, and F to the later of F, E and X. The
       specification states this under Frame preemption, Fit rule with preemption.
     - egress_fit_held_release, egress_fit_hold and egress_fit, each with its random start run
       (pass).
   * - 95
     - Six 200-octet preemptible frames waiting, and addFragSize changed from 0 to 1 once the second
       has an early grant behind the first. The second frame started with the old setting, where
       the specification said the change takes effect at the end of the frame on the line.
     - low
     - No RTL change. The specification now says that a change takes effect at the end of the
       frame on the line or of the one already granted behind it, which the core covers with the
       worse of the two settings until the port reports the change.
     - mm_tx_change_held_grant and its random start run (pass).
   * - 96
     - Bus variant, every port enabled, then PORT_CTRL of port 1 written with ENABLE 0. A 100-byte
       frame into port 0 whose DA misses (default mask 0xFF) and one whose DA hits an entry with
       MASK 0x0E both also left on port 1, as they did when port 1 was never enabled.
     - high
     - The lookup ANDs the ENABLE bits of every port into its answer, on a hit and on a miss, in the
       cycle in which the answer is registered.
     - lookup unit test with port 1 disabled and random enables between its phases, the lookup
       checker and the lookup proof (pass).
   * - 97
     - A Sync over EtherType 0x88F7 or UDP port 319 with byte H+1 = 0x01, and a Sync over UDP with
       more fragments or fragment offset 1, left with the residence time added, the UDP checksum
       cleared and a new good FCS, and pushed timestamp entries.
     - high
     - The parser takes a frame as PTP only with versionPTP 2 and, over IPv4, bytes I+6 and I+7 AND
       0x3FFF equal to 0. Nothing parses the copy again on its way out, because the transmit editor
       uses the parser's result.
     - ingress unit test with other versionPTP values and MF, offset, DF-only and unfragmented
       headers (pass).
   * - 98
     - PTP_CMD written with 0x3 (SNAPSHOT and SET) or 0x5 (SNAPSHOT and ADD) at access cycle n. SNAP
       and RES held the clocks of cycle n + 3, one increment low.
     - medium
     - The snapshot is always taken at cycle n + ``PTP_CMD_LATENCY``, whose time the step changes
       only from the next cycle on.
     - csr unit test for both commands and the plain snapshot, top_ptp_time_step (pass).
   * - 99
     - A stream with REC_ENABLE and MATCH 1 passed numbers 10, 11 and 12, then a STREAM_CMD WRITE set
       MATCH 0 and HISTORY_LENGTH 8 without a RESET. A second frame with number 12 passed, because
       the vector path found the duplicate through history bit 0, which a match stream leaves at
       zero, and the recovery stage's history assertion fired.
     - high
     - A copy of RecovSeqNum is discarded before the algorithm is chosen, whatever the history, and
       the assertion states that rule. The specification now says that a late copy of an older
       number can still pass after a WRITE that turns MATCH off or lengthens HISTORY_LENGTH, which a
       RESET avoids.
     - frer unit test config_changes (MATCH off and on, history longer and shorter, with and without
       RESET) and the FRER proof (pass).
   * - 100
     - A Sync into port 0 whose PORT_DEFAULT_MASK held only port 0, one whose only destination queue
       had PORT_QUEUE_LIMIT 0, and the second of two copies of one R-TAG number on a vector
       recovery stream each left an entry in port 0's receive FIFO and raised TS_PUSHED. The
       entries of frames that never left filled the FIFO, and real entries were then refused.
     - medium
     - The frame record carries the receive stamp, and admission pushes the entry with the event of
       an admitted frame, after its last copy is enqueued. The ingress pushes nothing.
     - admission unit test (pushes checked against every outcome), top_repair_ptp and
       top_payload_repair_ptp (pass).
   * - 101
     - A 200-byte frame from port 1 to port 3 and CMD.FLUSH written 30 core cycles (bus) or 24
       (payload) after its last octet. DROP_FLUSH was 1 at port 1 and 1 at port 3, and FLUSH_LOST 2,
       because the clear counted the queue levels, which hold the places that admission had
       reserved for the frame before it dropped it.
     - low
     - The clear counts the descriptors each queue holds, less the copies already enqueued of a
       frame whose enqueues the flush stopped, so such a frame counts at its ingress only.
     - csr unit test (reserved places beyond the descriptors, and a multicast frame stopped after
       two enqueues), top_repair_flush and top_payload_repair_flush at every flush offset (pass).
   * - 102
     - The assertion added to the recovery stage with the mend of row 99 required a copy of
       RecovSeqNum to be discarded under exactly the condition on which the stage discards it, so
       it could never fire.
     - low
     - The stage now asserts that its duplicate and in-order flags equal the compare of the frame's
       number with the RecovSeqNum of the entry that forwarding chose, that a vector pass leaves its
       own number marked in the window, and that a marked number is discarded.
     - frer unit tests (pass). Each assertion fired on a fault planted in a copy of the tree.
   * - 103
     - RESET, a vector stream with HISTORY_LENGTH 8 passing 10, 11 and 12, a WRITE with MATCH 1 and a
       match pass of 15 read back STREAM_HISTORY 0x7, where the recovery notes said a match stream
       holds a history of zero. A WRITE back to vector then discarded the first copy of 14, which
       was never passed, through the stale bit, which the specification did not say.
     - low
     - No RTL change. The notes say that a match stream keeps the history it held when MATCH was
       set, and 802.1CB says that a stale bit can discard a number that was never passed, and that
       a RESET after the WRITE avoids both hazards.
     - top_repair_forwarding checks the late copies after both WRITEs (passes). The discard of 14
       was checked in a simulation that is not kept.
   * - 104
     - PORT_CTRL of port q written to clear ENABLE while a long frame from another port is under
       reception and its lookup has been answered. The frame is still enqueued for q when it ends,
       which no row of Requests that meet said.
     - low
     - No RTL change. Requests that meet states that a lookup answered from the second cycle after
       the write's access cycle takes the new ENABLE, so a frame that starts on the line after the
       write takes the new value and one that started before it may take either.
     - lookup unit test, which flips the enables every few cycles under full traffic and checks each
       answer against the enables of the cycle before it (passes).
   * - 105
     - Payload variant, a 200-byte frame from port 1 to port 3 and CMD.FLUSH 68 core cycles or more
       after its last octet, when 96 bytes of the copy had been read. Nothing appeared on port 3's
       line until the next copy for port 3 arrived, and then a 108-octet aborted frame left right
       ahead of it. The editor released a frame only with enough words in hand or with every word
       that its length announced in the FIFO, and a cut copy brings fewer. The bus variant's
       preemptible stream had the same fault.
     - high
     - Each transmit FIFO flags a last word or a metadata word in it, one cycle late and never for a
       word already read, and the editor also releases the frame it is reading once the flag is
       set, in both streams.
     - tx_editor unit test (cut copies of 8 to 96 bytes at the express and the raised preemptible
       release level), port_mm (case_cut_copy in each stream), cdc_fifo (mark checked on every read
       cycle), top_payload_repair_flush and top_repair_flush (pass).
   * - 106
     - Frames of 64 to 80 bytes at the minimum gap to port e and tx_rst_n of port e asserted while a
       copy was on its line. TX_FRAMES counted copies that were cut on the line or never left, and
       DROP_LINK_DOWN missed them (bus: TX_FRAMES 5 for 4 whole copies, DROP_LINK_DOWN 1 for 2
       lost; payload: TX_FRAMES 3, DROP_LINK_DOWN 3 for 6 lost), because TX_FRAMES counted at the
       last word's entry into the transmit path and the copies in the FIFOs and editors at the
       reset were forgotten.
     - medium
     - Each stream of the egress keeps the copies whose last word entered its FIFO in order, and
       counts one in TX_FRAMES (or DROP_UNCORRECTABLE) at each frame end on the line. A transmit
       reset moves the rest into DROP_LINK_DOWN. The port side returns a frame's end only after its
       last FCS octet, so a reset that cuts the FCS also drops the end.
     - egress (link_down_in_fifo with and without a flush), egress_streams
       (link_lost_on_line_case), port_mm (case_fcs_reset), top_repair_link_down and
       top_payload_repair_link_down at four reset points (pass).
   * - 107
     - The mend of row 101 subtracted, at the clear, one copy at every port of a frame whose
       enqueues the flush stopped. A bus broadcast from port 0 with port 1 in transmit reset and
       CMD.FLUSH 35 cycles after its last octet, or a frame from port 6 to ports 1 to 5 followed by
       a broadcast from port 7 with the flush 51 cycles after, had a copy leave its queue before
       the flush, so the clear subtracted it from a held count of 0, and DROP_FLUSH and FLUSH_LOST
       wrapped by 2,047 or 2,048.
     - high
     - Admission drops a frame for a flush only before its first enqueue. A frame with a copy in a
       queue is admitted, finishes its enqueues during the flush and pushes its receive entry, and
       each of its copies counts once at its egress port. The clear counts every descriptor held.
     - top_repair_flush_stopped, top_payload_repair_flush_stopped, admission and csr unit tests
       (pass).
   * - 108
     - An XGMII start in lane 0 with six 0x55 octets and then 0x55 again. Frame preemption's Receive
       said that 0x55 followed by any octet other than the SMDs is an unknown SMD, but the receive
       MAC takes no start there and counts no SMD error.
     - low
     - No RTL change. The specification says that 0x55 followed by 0x55 is no start.
     - Read from the receive MAC. No test sends this start.
   * - 109
     - Oper list {gates 0x8A for 884 ns, 0x7C for 290 ns}, OperCycleTime 562 ns,
       OperCycleTimeExtension 1,542 ns, and a change whose CT falls 1,735 ns after the start of an
       old cycle, which is therefore extended. gate_state showed 0x8A from the cycle's start until
       CT, where IEEE 802.1Q-2018 clause 8.6.9 runs the list on (0x7C from offset 884 ns), because
       the entry that OperCycleTime cuts was stored as the last one.
     - high
     - Entries keep their uncut ends. The engine cuts the running entry at the cycle end itself, and
       in an extended cycle runs the rest of the list with the next entry fetched ahead. Close and
       hold times follow the same list, the close times cut at the cycle end until then.
     - gate_ctrl (extended_cut_entry, extended_cycles with random lists), gcl_store (uncut ends),
       top_repair_gates and top_payload_repair_gates against the corrected gate model, the gate
       control proof (pass).
   * - 110
     - A change pending with CT and a CONFIG_CANCEL whose access cycle was the first cycle whose time
       is at or after CT. No swap happened and PENDING cleared, because the engine compares the time
       with CT through a register and swaps a cycle later, while the cancel reached it in the access
       cycle.
     - medium
     - Each engine copy takes the cancel through a register beside the change-time compare, so a
       cancel in the first cycle at CT loses to the swap and one a cycle earlier still wins.
     - gate_ctrl (cancel_near_swap), top_repair_gates and top_payload_repair_gates at the cycles
       before, at and after the swap (pass).
   * - 111
     - The MAC hold left the gate control as the AND of GATE_ENABLE's flop and the voted hold,
       straight into the port's synchronizer on tx_clk. With GATE_ENABLE taking effect in the cycle
       in which a Set-And-Release-MAC boundary drops the voted hold, the AND can pulse, and a tx_clk
       edge in the pulse gives the MAC merge sublayer a hold that no schedule asked for.
     - medium
     - The hold leaves the gate control from a reset flop, one cycle after the gate states.
       holdAdvance and releaseAdvance count the added cycle.
     - gate_ctrl_enable_close (enable_meets_hold), which checks the registered cycle of the hold,
       because a zero-delay simulation shows no pulse; top_mm_hold, top_mm_regs and their payload
       twins against the new advances (pass).
   * - 112
     - The shipped constraints recognized the payload variant and the line pins by the top-level
       names only, so the port side laid out alone had its rx_clk and tx_clk at 8,000 ps in both
       variants and its line pins timed against clk, which never meets them. The false path from
       rst_n removed every recovery and removal check inside a unit laid out alone, where rst_n is
       already the synchronized core reset (0 such endpoints in the payload queue manager), and no
       crossing carried a delay bound.
     - medium
     - The constraints take the variant from the port side's MAC cells, time the line pins on their
       own clocks, keep the reset false path only into the reset synchronizers, and bound every
       crossing by the shorter period of its two clocks (the destination period from FIFO storage).
     - A timing run on the synthesized and routed port side of both variants and the payload queue
       manager (real periods, line pins on their clocks, 1,213 recovery and removal endpoints, the
       crossing bounds in force), and ``make pnr`` of the units listed in doc/signoff.rst under the
       repaired constraints (pass).
   * - 113
     - Bus variant with preemption active, a preemptible copy whose R-TAG is stripped, cut by a flush
       after eight words and by an express frame at octet 60, resumes with a continuation of six
       octets. tx_frame_end came 8 transmit cycles before the last FCS octet, because the port
       delayed every end by n + 4 cycles whatever the word, while the MAC first sends the preamble,
       SMD-C and fragment count. A transmit reset in those cycles cut the FCS after the end had
       been counted.
     - low
     - Both MACs raise their frame end in the cycle in which the last FCS octet is on the line, never
       for an mCRC or an underrun, and the port returns that pulse in place of its delay lines.
     - port_mm (end cycle checked for every frame, case_short_continuation with and without a reset
       in the window) (pass).
   * - 114
     - The transmit FIFO's new mark flag, which releases a copy that ends short of its length, had
       no concurrent assertion, and the CDC FIFO proof ran with no marked word, so the flag was
       never proved across the reset handshake.
     - low
     - The FIFO asserts that the flag shows only unread marked words, shows a marked word in hand
       from the next cycle, and is clear in a read reset and from the cycle after the link falls.
       The proof marks words from a free input and checks the same rules.
     - cdc_fifo unit test and the CDC FIFO proof (pass).
   * - 115
     - A transmit reset, then a flush before the reader has finished discarding a copy whose last
       word the preemptible FIFO took in the cycle after the link fell. The copy counts once, in
       DROP_LINK_DOWN, where Flush step 2 said DROP_FLUSH.
     - low
     - No RTL change. Flush step 2 names this copy.
     - egress and top_repair_link_down (pass).
   * - 116
     - Stream 11 with GEN_ENABLE 1, an FDB entry to it with MASK 0x08, a 64-byte frame from port 1 and
       CMD.FLUSH 22 to 34 core cycles (bus) or 16 to 30 (payload) after its last octet. DROP_FLUSH
       counted 1 at port 1 and GEN_SEQ also counted up, because admission asked FRER before the
       flush dropped the frame. On a recovery stream PASSED counted the dropped frame, so the other
       path's copy was discarded and the listener got neither.
     - low
     - The flush decides at the point where admission offers a frame to FRER. A frame not yet past
       it asks nothing and counts DROP_FLUSH at its ingress. A frame past it, a request already
       offered included, settles by its FRER answer, and an admitted one finishes its enqueues
       during the flush.
     - top_repair_flush_stream and top_payload_repair_flush_stream (generation and recovery at every
       flush offset), admission unit test (pass).
   * - 117
     - Oper list {gates 0x01 for 11 us; gates 0x00 with Set-And-Hold-MAC for 5 us}, OperCycleTime
       10 us, extension 8 us, CT = S + 13 us. In the cycle before the extended one, class 0's close
       time read CT and the next hold time CT + 66,535 ns, while the gate closes and the hold starts
       at S + 11 us, because the class is open in every cut cycle, so its open run saturates. A
       frame fit-checked in that cycle ran into entry 1 of the extended cycle.
     - high
     - In every old cycle before the last one, with a non-zero extension, a saturated close or hold
       time is cut to CT minus OperCycleTimeExtension.
     - gate_ctrl_extended_edges and its random start run (close and hold times checked in every
       cycle against the specification's rule), top_repair_gates and top_payload_repair_gates
       (frames before and in the extended cycle, gate compliance check) (pass).
   * - 118
     - {0x11 for 2,000 ns; 0x22 for 3,000 ns; 0x44 for 1,000 ns}, cycle 5,000 ns, extension
       5,000 ns. Entry 1 ends exactly at the cycle end, and 0x44 showed two cycles after
       GATE_LATENCY, because the extended cycle waited for two more registered compares.
     - low
     - Each engine copy also compares the time with the running entry's uncut end, so a boundary at
       or just after the cycle end shows at GATE_LATENCY.
     - gate_ctrl_extended_edges (pass).
   * - 119
     - {0x01, 0x02, 0x04, 0x08} of 1 us each, cycle 2.5 us, extension 200 us, CT = S + 200 us and a
       CONFIG_CANCEL at S + 150 us. The engine started the next cycle from the past cycle end and
       waited for a fetch of every past entry, so the gates were off the schedule for about 2.3 us
       and the close times lay in the past. A fetch returned in the cut entry after an earlier
       cancel could also start entry 0 up to three cycles late.
     - medium
     - After a cancel past the cycle end of an extended cycle the engine finds its place as after a
       time step (RESYNC). A fetch returned in the cut entry is marked stale. Requests that meet has
       a row for a cancel against the cycle end of an extended cycle.
     - gate_ctrl_extended_edges, late cancel with RESYNC and the schedule checked for 3,000 cycles
       after it (pass).
   * - 120
     - The MAC hold flop added with row 111, and the enable flops that drive gate_state, are single
       after the engine voter. An upset gives a one-cycle gate error or a 1.876 ns hold pulse, which
       the GMII synchronizer catches about a quarter of the time.
     - low
     - No RTL change. Protection boundary names these flops.
     - Read from the gate control. No test.
   * - 121
     - A cancel whose access cycle is the first cycle at the cycle end of an extended cycle, and a
       cancel during a fetch of a cut entry of 12 to 20 ns. Neither case had a directed test after
       the mend of row 119.
     - low
     - No further change. Both cases behave as the specification states.
     - gate_ctrl_extended_edges (cancel_at_extended_end, cancel_in_cut_entry), which fail on the RTL
       before the mend of row 119 and pass on it.
   * - 122
     - Oper list {0x01 for 15 us, 0x01 for 5 us}, OperCycleTime 20 us, extension 20 us, and PENDING
       first set one cycle after the engine started the cycle at S, with CT = S + 10 us. The cycle
       compares still held the old cycle end, so the cycle that CT cuts short was marked extended
       and class 0 read S + 20 us as its close time until the swap, past the close at CT. A fetch
       returning in the first pending cycle also delayed the cut of row 117 to 8 cycles after
       PENDING.
     - medium
     - Each engine copy counts the cycles since the cycle end last moved, which a fetch return does
       not restart, and marks an extended cycle or a cycle before the last one only when the count
       reaches 4. Config change states which cycle a change armed at a cycle start counts for.
     - gate_ctrl_extended_edges (armed_after_cycle_start) and its random start run, the gate control
       proof (pass). The 8-cycle case rests on reading, with no test.
   * - 123
     - One bit of one engine copy's settle count of row 122 flipped in the first cycle after a cycle
       start, with a change pending whose last old cycle is extended. The count was kept outside
       the voted state and counted on from its own value, so that copy marked the cycle as before
       the last one in four cycles and TMR_GATE counted 4 for one upset.
     - low
     - The settle count is part of each copy's voted state, so the next cycle rewrites it from the
       vote like any other field.
     - gate_ctrl_extended_edges (settle_count_upset) and its random start run, the gate control
       proof (pass).
   * - 124
     - Oper list {0x01 for 1,000 ns, 0x02 for 1,000 ns}, OperCycleTime 1,001 ns, extension 5,000 ns,
       CT = S + 500 ns and PENDING first set two cycles after the time reaches S. Config change said
       the engine takes the start in the cycle after that, so the new cycle would be cut short, but
       the one-nanosecond cut entry before S delays the start, and the cycle before S runs on to CT.
     - low
     - No RTL change. Config change says that the start can come up to two cycles later when the
       entry before S is cut to less than two cycles.
     - Read from the gate engine. No test.
   * - 125
     - Class 2 express, its 200-byte frame on the line with its end held back, the next hold time
       about 8 us ahead, then MM_CLASS_PREEMPT moves class 2 to the preemptible stream with a
       1,500-byte frame at its head. In the cycle in which the frame's end let the class move, the
       selection's hold was at zero, so it chose the frame as preemptible on a fit checked under
       the express rule, with no check against the hold time or T_P. The copy was committed to end
       near 15,391 ns, 5.5 us past the hold time at 9,908 ns. The nine quiet cycles after a change
       of a class's stream start one cycle late.
     - medium
     - The selection makes no choice in the cycle in which a class's stream changes, found by
       comparing the class streams with their copy of a cycle before, and its quiet count then
       runs eight more cycles, so the nine quiet cycles start with the change. This holds in both
       directions. An assertion in the selection checks that every copy sent was checked under the
       stream and the active state of its commit.
     - egress_streams_change_fit, egress_streams_change_back (the move back to the express stream)
       and their random start runs, and top_mm_stream_change_hold and
       top_payload_mm_stream_change_hold, which check every frame of a preemptible class against the
       hold windows of its port with preemption not active (pass). The unit tests and both top-level
       tests fail on the RTL before the mend, egress_streams_change_back on the new assertion.
   * - 126
     - Full-size synthesis of the bus top missed the period by 21.1 ps from the last-entry flag of
       one gate engine copy, through its fetch request, the request vote and the store's arbiter,
       into the index of every writer copy. Synthesis had folded the writer's grant into the carry-in
       of the index add, and the grant also loaded the copied word, the open runs and entry 0 of
       every copy. The store alone missed by 173.6 ps from a copy-back request through the job pick
       into the start values of the precompute.
     - medium
     - The writer works out every value that a grant moves from its flops and the grant picks it
       last. A copy-back moves its index on in the cycle after its read is granted, the second
       backward pass steps its index and runs in the cycle after each write, and an idle writer
       loads the start values of a precompute in every cycle. Every job takes the same cycles.
     - ``make synth TOP=mts_gcl_store`` (no path from a fetch request into the index, worst slack
       105.5 ps) and ``make synth TOP=mts_gate_sched`` (no failing path in the store), the gcl_store
       unit tests with the exact job lengths and the writer upsets, the gate_ctrl unit tests, the
       gcl, gate, upset and repair_gates top-level tests of both variants, and the bus store's
       layout, proof and routed TMR check (pass). ``make synth TOP=mts_switch_bus`` at
       commit 2e159f5 shows no failing path in the store.
   * - 127
     - List {0x8A for 300 ns, 0x7C for 272 ns, 0x33 for 400 ns}, OperCycleTime 562 ns, extension
       9,000 ns, and a new list whose change time extends the cycle that ends at S, with PENDING set
       k = 4 cycles before the first cycle whose time reaches the end of the cut entry. The engine
       waits 8 - k cycles for the entry after the cut, as ``CUT_FETCH_DELAY`` allows, and the gate
       engine's check that it never waits at a boundary stopped the simulation in all three copies.
     - medium
     - The check leaves out the wait at the end of the cut entry of an extended cycle and keeps
       every other boundary. Only simulation code changed.
     - gate_ctrl_late_arm and its random start run, k from -1 to 10 at d = 10 ns and d = 1 ns, the
       delay checked against 8 - k (pass; both fail before the mend).
   * - 128
     - Read from the mend of row 127: increment 4.0 ns, list {0x8A for 300 ns, 0x7C for 263 ns, 0x33
       for 64 ns, 0x55 for 400 ns}, k = -1. Config change lets the entries after the entry after the
       cut show late too at such an increment, each less late than the one before, and the check
       fired on 0x55. Its first mend then let a later entry wait as long as the one before, and did
       not count the first cycle of the wait of a cut entry that ends at the cycle end.
     - medium
     - Each later boundary of the extended cycle may wait one cycle less than the boundary before
       it, so the chain ends at the first boundary without a wait, and the wait of the cut entry
       counts from the cycle of the stretch start.
     - gate_ctrl_late_arm_increment and its random start run at 3.2 ns and 2.5 ns (pass). With a free
       store no entry after the entry after the cut is late at those increments, so only the end of
       the chain is checked there. The chain itself was run outside the suite at 6 ns a cycle.
   * - 129
     - Port 0 fetches about a cycle after the other seven ports, so its fetch waits for the store's
       grant, and in a cycle of that wait a time step, a cancel past the cycle end of an extended
       cycle or a swap abandons the fetch. The engine drops or moves the request, which is safe
       because the arbiter keeps nothing of a request it has not granted, but the store's check that
       requests are held until taken stopped the simulation.
     - medium
     - Each gate engine checks its own fetch requests. A time step or a cancel past the cycle end may
       drop a waiting request, a swap or a cancel in the cut entry may move it, and in every other
       cycle it is held with its bank and index. Only simulation code changed.
     - gate_ctrl_withdrawn_fetch and its random start run (pass; both fail before the mend). The test
       meets a waiting fetch with a cancel past the cycle end, a time step and a swap, not with a
       cancel in the cut entry.
   * - 130
     - ``COPY_BUSY_MAX`` counted a fetch for every swap in its window, but not the fetch that a change
       armed late in the cut entry of an extended cycle adds, so the bound could be passed. Its
       formula also gave 15,400 and 6,060 cycles, not the 15,408 and 6,064 of the table.
     - low
     - Gate control list registers counts at most N + 2 such fetches, one for each precompute and one
       for the change armed last before the window, and the bound is the first time that reaches the
       sum, 15,418 cycles (bus) and 6,070 (payload). A second derivation, which counts late starts
       per engine, gives 15,416 and 6,068, so the table holds.
     - Worked out twice by reading. No test reaches the bound (longest 4,007 cycles in
       gcl_store).
   * - 131
     - Read from the mend of row 125: preemption active, and in the cycle in which a class's stream
       changes the port's flush starts or the core stops being ready (``hold_off``). The change of
       stream takes priority and loads the eight further quiet cycles of a change of stream, not
       the nine of ``hold_off`` with preemption active, so the selection can choose one cycle early
       on a projection that has not settled.
     - low
     - Not mended. Loading the longer of the two counts mends it, and was read and passed the egress
       tests, but with it the full-size synthesis of the bus top missed the period by 46.3 ps in a
       gate engine copy's boundary decision, a path the mend does not touch, so it waits for more
       margin there.
     - None. No test sends a flush in the cycle of a change of stream.
   * - 132
     - Read from the sign-off targets: ``make gatesim`` listed the full tops' gate-level results
       before their folder was set, so it asked for files at the root, and a full-top result once
       written was never run again, on whatever netlist lay in the synthesis folder.
     - medium
     - ``make pnr`` and ``make gatesim`` run both full tops every time, on a netlist that passed
       synthesis after the last change to rtl/, and synthesize again where there is none.
     - ``make pnr``, whose table names both full-top runs.
   * - 133
     - Read from the sign-off targets: the cell manager's flush control is held in TMR copies, but
       its routed netlist was never checked for copies that the layout had merged.
     - low
     - The cell manager is counted with the other units that hold TMR copies, in both variants.
     - ``make pnr`` (``tmr.txt`` of both cell manager runs).
   * - 134
     - Read from the sign-off targets: a unit's layout passed with a register that had no clock or an
       endpoint without a constraint, because it then showed no slack at all, and ``make synth``
       passed with negative setup slack.
     - medium
     - The layout report runs the constraint checks and a unit fails on any finding, and synthesis
       fails on negative setup slack.
     - ``make pnr`` (every unit's ``constraints`` figure), ``make synth``.
   * - 135
     - A flush cut a copy whose last unread buffer word held only stored FCS bytes, for example a
       74-byte copy on the bus with 72 bytes read. With its eight zero bytes the cut copy was longer
       than its metadata length. The bus editor stopped feeding at the metadata word count and left
       the closing word ahead of every later frame, and the payload composer closed the frame at the
       metadata length and then began a second closing word, so in both variants the egress port
       never sent again.
     - high
     - A frame ends only at its last stored word or at the closing word of its cut, and the zero
       bytes of a cut copy stop at the end of the whole copy, edited and padded, so a cut copy is
       never longer than the whole copy (Flush, step 2).
     - tx_editor and tx_editor_cut_between (unit), top_flush_fcs_word, top_flush_cut_sweep,
       top_flush_cut_start and their payload runs (pass).
   * - 136
     - Payload variant: copies waiting behind closed gates, a C-tagged copy of 65 bytes and then an
       untagged one of 66 bytes, both with their R-TAG stripped and padded to 64 bytes. The second
       started 12 transmit cycles after the first instead of 11, because the padding of the first
       held up the second's first stored word, and the strip's short words then left the edit
       buffer one word short of its release lead when the gap ended.
     - medium
     - Padding and the zero bytes of a cut come from the emits of the last words, and the next
       frame's first stored word enters the composer in the cycle of the last emit of the frame
       before, so a frame boundary costs the reader no cycle.
     - tx_editor_short_pairs (unit), top_spacing and top_payload_spacing (pass).
   * - 137
     - Config change defined the change time against T0 with its fraction, while the design drops
       the fraction. With ADMIN_BASE 0, ADMIN_CYCLE 1,000 ns and a first access cycle at
       4,808.5 ns the text gave 14,000 ns and the design 13,000 ns.
     - low
     - The specification now defines T0 as the whole ns of that time, as the design has it. The
       margin is then short of CHANGE_MARGIN by less than 1 ns.
     - A directed case of gate_ctrl, and the change time check of top_repair_gates, which read the
       fraction (pass).
   * - 138
     - Read from the mend of row 135: the release rule allowed one stored word per edited word plus
       one for a strip, but the last edited word now waits for the last stored word, which can hold
       only FCS bytes, so a stripped copy of 1,025 bytes takes 129 stored words for 127. The text
       also still said that the closing word of a cut stands for eight zero bytes, and that every
       frame ends at its last stored word, where a frame cut short at its source is filled with zero
       bytes to its length.
     - low
     - Worked out for every length and R-TAG action: at most two stored words beyond one per edited
       word, which the fill surplus after a pause pays, with two word times to spare. The comments
       and doc/architecture.rst state it.
     - tx_editor_release_pause (unit, a pause of RELEASE_WORDS word times after each commit from
       an idle editor, pass).
   * - 139
     - Read from the mend of row 135: Flush did not say whether a cut copy keeps an inserted R-TAG
       whose place, byte 16 after a C-tag, lies exactly at the end of the bytes read.
     - low
     - The specification now states that an inserted R-TAG belongs to a cut copy only when the
       stored byte at its place was read, and that a stripped one loses only the bytes read.
     - tx_editor_cut_between and top_flush_cut_sweep (pass).
   * - 140
     - Read from the tests of row 136: preemptible copies released behind closed gates, a plain copy
       of 64 bytes and then one of 1,499 bytes with an R-TAG inserted. The second started 2 transmit
       cycles later than back to back on the bus and up to 7 on the payload variant, because a
       preemptible frame is released only with ``PRE_RELEASE_WORDS`` words in hand, and the
       back-to-back rule did not say so.
     - low
     - The specification now states that a preemptible frame waits for the line only from its
       release on, and that one committed while a short frame is on the line can start up to
       ``PRE_RELEASE_EXTRA`` later than back to back.
     - top_spacing_preemptible and top_payload_spacing_preemptible, which allow that lateness and
       no early start (pass).
