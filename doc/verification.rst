mts switch verification
=======================

Formal proofs
-------------

SymbiYosys proves a few properties at small sizes where simulation is weakest: ordering,
exclusive ownership, nothing lost or duplicated, fixed latencies, the transmission fit rule, and
the error correction and voting that protect the state. ``make formal`` runs every proof in formal/ and fails on any failed,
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
- The queue manager, cell manager, FRER and lookup proofs inject no upsets, and read the RAM wrappers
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
- The lookup proof reads a package copy of 2 sets and a 12-bit key (8 address and 4 VID bits)
  at two ports, so the init walk takes 2 cycles. Its FDB commands name only the tracked key, so
  the table never holds another key and every other request must miss. The latency is proved
  without the answers, by induction, and the answers in a bounded run.
- The admission proof runs no flush. It reads a package copy in which cell numbers, lengths,
  sequence numbers and residence stamps are 4 bits wide, and holds at zero the record fields
  that the unit only copies into the frame info. The tracked record is named by its head cell
  and its sequence number, which no other record holds while it is in flight, its event by its
  place in the order of events, and its FRER answer by its place in the order of answers.
- The egress proof checks ``mts_egress_select``, the part of ``mts_egress`` that chooses,
  through two commits at two classes and through the first commit at four (package copies).
  The configuration is fixed at the unit test's values (increment
  0x1_E041_8937 in units of 2^-32 ns, guard 100 ns, floor 512 ns), the time stays below 2^16 ns
  and every close time below 2^17 ns unless it is infinite (all ones). At full width or with a
  free configuration, the solver did not get past the first commit within a few minutes, and
  four classes through two commits took too long as well. The backlog is kept in the harness from the rule in doc/interface.rst, and a
  discarded copy adds nothing to it, since it never reaches the wire. A hold-off that is raised
  within two cycles of a reset is held for three cycles (see below).
- The gate control proof reads a package copy of 2 traffic classes and lists of 4 entries, so the
  search for the place after a time step takes two fetches. The harness stands in for the list
  store, the precompute, the copy-back and the shared divider. A fetch is granted in the cycle
  it is asked for and answered one or two cycles later with the entry as the precompute stores
  it (the running sum of the intervals, cut at the cycle time, and the cycle time for the last
  entry). The precompute and the divider answer one or two cycles after they are asked, and the
  copy-back is done a cycle after it is taken. Open runs are zero, so close times are not
  checked. One config change is made, in the first cycle after reset, with no cancel. A time
  step can come in any cycle, while the change is being accepted as well. Times stay below 2^15 ns and advance by 0 to 3 ns a cycle unless
  they are stepped, to any value in that range. Intervals are from ``MIN_INTERVAL`` to 1,023 ns,
  and the cut at the cycle end leaves every entry that runs at least ``MIN_INTERVAL`` long, since
  the spec lets the boundary after a shorter one show up to two cycles late.
- Cycle times in the gate control proof are ``MIN_INTERVAL`` times 1, 2, 4 or 8, so that the
  divider in the harness and the reference schedule take a floor modulo as the low bits of a
  difference. With a modulo by any cycle time, written through a free quotient, the solver
  stalled at the first check of the change time. The engine has no special case for such cycle
  times.
- A list comes into force through a change only after ``CHANGE_MARGIN`` (8,192 ns) or a time
  step, and the place is found some 30 cycles or more after a step, so the gates could not be seen
  following the list within a depth that the solver reaches. The follow and cover tasks
  therefore read a package copy in which ``CHANGE_MARGIN`` is 64 ns and ``MIN_INTERVAL`` is
  32 ns, which the harness's fast fetches still cover. The progress task keeps both values.

Bounded proofs start at reset and count depth in clock cycles, or in steps of the global clock
for the CDC FIFO, whose two clocks run free. Most of each depth goes into the unit's RAM init, so
the table gives the cycles left for traffic as well. Each bounded proof has a cover task beside
it that must reach its key event within the same depth, so that the depth is known to be long
enough to matter:

=========  =================================================================  ==========
Proof      Event covered                                                      Reached at
=========  =================================================================  ==========
queue_mgr  The tagged descriptor leaves behind one that was queued before it  step 44
cell_mgr   The frame holding the tracked cell is released to zero             step 27
cell_mgr   Two releases are taken in adjacent cycles                          step 24
frer       The slow table answers the last operation                          step 84
lookup     The tracked key hits after its insert has completed                step 19
admission  The tracked record is admitted with two copies                     step 10
egress     A second copy is sent after the first one grew the backlog         step 20
gate_ctrl  The gates follow the list across a boundary                        step 30
gate_ctrl  RESYNC clears after a time step                                    step 43
gate_ctrl  RESYNC is still set 43 cycles after a time step                    step 57
=========  =================================================================  ==========

A cover task writes each trace as a Yosys witness and a Verilog testbench, but no VCD file
(``cover: vcd off``), because the VCD took minutes: the queue_mgr cover task used 248 CPU
seconds with it and 109 without, and the lookup one 113 and 64. Reaching the event is the check,
and ``vcd on`` in the task's options writes the VCD again for a look at the waves.

The queue manager depth is short because the solver time grows steeply after about ten cycles
of traffic. Its cover event lies one cycle later than before the heads were protected, because the
read-back of the first copy's ring word now goes to the RAM ahead of the refill of the tagged one. The lookup, admission and egress depths are set in the same way, one or two cycles
past their cover event, because each further cycle made the solver time grow by half or more. The longer
unit tests, with the same rules bound in, carry the rest.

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
     - 45 cycles (13 after the ring init)
     - pass
     - 1,536 s at a load average of about 45
   * - cell_mgr (16 cells, 1 port)
     - A tracked cell is granted only while it is in no open, ended or admitted frame. The count of
       an admitted frame reaches zero only after its last release, exactly once, and within 6
       cycles of it, with releases taken back to back through the release pipeline. With no frame
       held anywhere and the unit idle, every cell is free.
     - smtbmc bitwuzla
     - 42 cycles (26 after the init walk)
     - pass
     - 481 s at a load average of about 45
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
   * - lookup (2 ports, 2 sets)
     - Every granted request is answered exactly six cycles later, for its own port, and nothing
       else is answered, so answers keep the order of grants. The answer for the tracked key is
       that of its entry before or after the FDB commands running meanwhile, a miss gives the
       port's default mask, and the ingress port is never in the mask. No command completes that
       was not taken.
     - smtbmc bitwuzla
     - latency by induction (depth 8), answers 21 cycles (18 after the init walk)
     - pass
     - 395 s
   * - admission (3 ports)
     - The tracked record reserves every port of its mask but its own in the next cycle, asks
       FRER once with its own stream, port and R-TAG when it has a stream and a destination, and
       is settled exactly once: one event, in the order records were taken, with the drop reason
       of the first step of the admission table that applies (a FRER drop only when the answer to
       its own request was a discard), and a free of its cells if it was dropped. An admitted record writes its reference count once, equal to the reserved
       copies, before its first enqueue, and enqueues each of them once. No event comes without
       a record, and none is owed once the unit reports idle.
     - smtbmc bitwuzla
     - 13 cycles
     - pass
     - 92 s
   * - egress (2 classes, and 4 to the first commit)
     - A copy that is sent fit before its class's close at the cycle of its check, seven cycles
       (``SELECT_LATENCY``) before, with the backlog of the rule, and is the head seen there. No
       higher class that fit at that check and stayed open with a head until the choice was
       passed over. Nothing is committed while the selection is not enabled.
     - smtbmc bitwuzla
     - 21 cycles (two commits) at 2 classes, 14 cycles (one commit) at 4
     - pass
     - 300 s
   * - gate_ctrl progress (2 classes, 4 entries)
     - The change time is the first cycle start from the base at or after T0 plus
       ``CHANGE_MARGIN``, and the divider is asked with the cycle time of the list. Every gate is
       closed while RESYNC has been set for three cycles, and a pending change swaps within 44
       cycles of the time reaching its change time and of the last time step. RESYNC clearing
       within 44 cycles of a step (of the end of the acceptance and of the swap, after a step
       during the acceptance) is asserted too, but the depth holds no whole resync (see below),
       and at 62 cycles it fails.
     - smtbmc bitwuzla
     - 58 cycles
     - pass
     - 126 s
   * - gate_ctrl follow (2 classes, 4 entries, short times)
     - The same but the resync bound, and once the list runs, with no time step and RESYNC clear
       in the last ``GATE_LATENCY`` cycles, the voted gates are those that the list gives for the
       time of ``GATE_LATENCY`` cycles earlier. The reference takes the place in the cycle as the
       time minus OPER_START, floor modulo the cycle time, and gives the gates of the first entry
       whose running sum of intervals is past it, or of the last entry.
     - smtbmc bitwuzla
     - 36 cycles
     - pass
     - 161 s
   * - gate_ctrl vote
     - With the state of one engine copy replaced by a free value in every cycle, every output of
       the gate control equals that of an undisturbed gate control on the same inputs, and the
       other two copies equal the undisturbed copies.
     - smtbmc bitwuzla
     - unbounded (k-induction, depth 2)
     - pass
     - 139 s

The simulation checks in dv/bind/ are bound into the unit tests hsiao, tmr, queue_mgr, cell_mgr,
cdc_fifo, frer, lookup, admission, egress and gate_ctrl. There they watch every queue, cell,
stream, request and commit of the unit tests' traffic at full size, where the proofs track one
of each. The lookup check tracks the first key inserted and takes an insert that reports a full
set as changing nothing, and stops checking that key after an uncorrectable error until the
next CLEAR. The admission check follows one record at a time and leaves out the outcome of a
record that meets a flush, whose event it still expects once. Unlike the proof, it accepts a FRER
drop for any record that asked FRER, without matching the answer to the record.

The lookup latency of six cycles is the unit's own figure, not one of the port latencies in
doc/interface.rst, and the proof holds the unit to it.

Run times are for one proof at a time on two cores, shared by the tasks of a proof. The lookup
and egress times are from ``make -j3 formal`` on the eight-core machine while it was shared with
other jobs, at a load average of about 50, so they are upper figures. The admission proof took
221 s in that run and 92 s alone at a load average of about 30 once its FRER match was added. The whole
``make formal`` took about thirteen minutes before these three proofs were added. In that loaded
run the cdc_fifo and frer proofs were cut at the limit of the time (600 s) and failed, and the
other proofs passed (hsiao 130 s, tmr 4 s, queue_mgr 335 s, cell_mgr 299 s). Run again as a
pair on the same loaded machine, cdc_fifo passed in 411 s and frer in 513 s. In a run of .ci/run
beside coverage and another test run, at a load average of about 30, all nine proofs passed in
938 s, the slowest being cdc_fifo (547 s) and cell_mgr (466 s). The frer proof later took
1,051 s at a load average of about 20, so ``FORMAL_TIMEOUT`` is now 1,800 s. After the FRER data
cycle and forwarding hits were restructured, it was cut at 1,800 s once at a load average of about
65, and passed in 2,309 s with ``FORMAL_TIMEOUT=3300`` at about 60, so ``FORMAL_TIMEOUT`` is now
3,000 s. The queue_mgr proof with protected heads took 1,536 s at a load average of 35 to 55.
The gate_ctrl times are from ``make -j3 formal FORMAL_PROOFS=gate_ctrl``, which ran the four
tasks side by side on three job slots at a load average of about 14 and passed in 162 s. The
cover task took 121 s. With the wait for the end of the acceptance after a step, ``make -j1
formal-gate_ctrl`` passed in 1,194 s at a load average of about 40.

The gate_ctrl proof runs the gate control from reset through one config change. In the progress
task the list comes into force only through a time step to the change time or later, because
``CHANGE_MARGIN`` lies far beyond the depth, and that is the case the spec singles out: the swap
comes first and the engine then finds its place in the new list. The change is pending from
cycle 12, and in the runs below the longest resyncs followed a step at cycle 15, so the depth of
58 cycles holds no whole resync of 44 cycles and the task does not really check the bound. Run
deeper, it fails: at a depth of 62 cycles RESYNC is still set 44 cycles after a step, and at 68
cycles a bound of 50 cycles fails as well. In the trace of the first failure the engine reaches
its running mode 31 cycles after the step, and the time (3 ns a cycle) has by then passed the end
of the entry that the search found for the time of the divider grant. The engine then advances
entry by entry, each advance waiting for the next fetch and three cycles, and RESYNC stays set
while it catches up. The length of a resync thus grows with the increment and shrinks with the
intervals, and no bound for the proof's sizes has been shown. The simulation check of
``RESYNC_CYCLES`` (1,280 cycles) at full size is the only check of the bound. With the short times of the follow and cover tasks,
the cover task reaches a resync that is still under way 43 cycles after a step, at cycle 57.

The follow task reaches the first boundaries of a list that came into force at its change time,
but not the end of a resync, which the cover task reaches at cycle 43 at the earliest. The gates
after a resync are therefore checked against the list by the simulation check only. The vote
task frees copy 1 alone, because the three copies are instances of one module and meet in voters
that treat their inputs alike. Its registers without reset start at zero in both gate controls,
as one chip would start with or without the upset.

The proof was checked against planted faults in a copy of the RTL. With the next entry's gates
replaced by the running entry's at an entry boundary, the follow task failed at cycle 30. With
the state voter of the outputs fed from copy 1 in place of copy 2, the vote task failed in its
base case at cycle 1. With the engine held at the cycle end whenever the place found is even, so
that such a resync never ends, the progress task passed at its depth of 58 cycles and failed at
62 cycles, at cycle 59.

Time steps may come while the change is being accepted and in its first pending cycles. Both
cases once sent the engine into the new list at entry 0 of the change time with RESYNC clear,
and the follow task found them at cycles 20 and 21 while the proof still excluded steps during
the acceptance. The engine now keeps a flag from such a step until its change time compare has
seen the new time, and a swap with the flag set finds its place in the new list. After a step
during the acceptance, the harness counts the resync bound from the swap, as the spec does.
Counted from the step, the progress task failed at cycle 48 on a step at cycle 2, during the
acceptance, whose swap came at cycle 15. The engine later also waited in its step state until the
end of the acceptance, so that it never shows the old list before the swap, and the harness counts
the bound from the end of the acceptance as well.
The gate_ctrl unit test has both cases as directed tests (ports 2 and 3 after the reset in
mid-traffic), and they failed on the RTL before the fix. At the top level a time step is itself
a register write, and a CONFIG_CHANGE write completes only once the change is pending or
refused, so a step during the acceptance cannot be made there. No top-level test steps the time
in the first pending cycles either.

The gate_ctrl simulation check takes the oper list from the entries that the engine reads from
the store, with entry 0 from the precompute, and checks the gates only where every entry up to
the place is known. The change time, OPER_START, the cycle time and the length come from the
config change requests that it sees. It does not check while a change is pending, because of
the cycle extension rule, and it lets a boundary show up to two cycles late, as the spec allows
after an entry that the cycle end cut short, where the proof holds the exact latency. Like the
testbench model and the spec, it takes the difference between the base time and T0 as signed, so
a base time more than 2^63 ns ahead counts as past.

The egress proof first failed at the first commit. A hold-off that ends within two cycles of a
reset reloads the hold counter with 7, below the 9 cycles that a reset sets, so the first fit
check can use the backlog of 0 that it holds before it settles to the floor. In the switch the
hold-off follows the core's ready signal, which stays low through the init walks, so this cannot
happen there. The proof's environment holds such a hold-off for three cycles.

The cdc_fifo proof first failed at step 50. A write reset of two write cycles ended while the
read side was still settling on an earlier request, the write side took the old acknowledge as the
answer to its new request, and its one-cycle idle pulse fell between two read clock edges, so the
read side came up holding the write pointer of the aborted session. The handshake now catches
every drop of the write request asynchronously and holds the acknowledge low until the read side
has seen the drop. The unit test sweeps the same reset across the handshake.

Upsets
------

top_upsets flips single bits in every protected RAM and in TMR copies, and checks every count that
doc/interface.rst specifies exactly (ECC_CORRECTED of each RAM, TMR_GCL, TMR_TIME, TMR_RESIDENCE
and TMR_GATE), along with no uncorrectable error, no flush and every frame intact against the
model. A flip counts only when its word is read, so each count is predicted from a reader that is
certain:

- FDB, stream table and gate control lists: the scrubber reads every word once a pass and writes it
  back corrected. FDB flips go to sets that no frame looks up, so the scrubber is their only
  reader, and the count equals the flips.
- PTP clock, gate engine and list store read pipeline copies: the copy is outvoted and counted in
  the next cycle. A read pipeline flip counts in TMR_GCL beside the list flips.
- Buffer, link, frame info, reference count and descriptor ring: these are flipped in their RAM
  macro models. A probe bound into every macro model (dv/top/mts_tb_ram_probe.sv) logs the writes
  and reads at its pins and flips one bit of one word. The macros of a RAM are found by the
  instance names that the upset sites use.

The gcl_store unit test upsets the list store's writer as well. In each phase of a job (the take
of a precompute, its load, its forward scan, both backward passes and its report, and the take
and the entry copies of a copy-back) it inverts a 128-bit window of one copy's state, every window
in turn, and then the whole state of one copy. After each job it fetches every entry the job wrote,
which reads all three list copies, and expects the list that the testbench computes and exactly
one TMR_GCL event, so a wrong word in any copy would show as a second event. A further case piles
up owed events: the scrubber reads 24 words with an upset copy while one writer or read pipeline
copy is upset in each of 40 cycles in a row, and TMR_GCL must count 64. In the seed 1 run, 20
events were owed at most.

Two more unit tests reuse the gcl_store testbench with a parameter, each in its own folder, and
upset the store's flops outside the read pipeline and the writer after two admin entries are
written. gcl_store_init_flip sets the init flag in one copy of the init sequence. Both entries must
read back as written, within 64 cycles of the request, and TMR_GCL must count one.
gcl_store_busy_flip, with no register read in flight, sets the valid flag in one copy of the
register response and the valid bit of one copy of each of the four tag stages. No answer may
appear, TMR_GCL must count five, and a later admin read must be granted and answered within 64
cycles. Before the init sequence and the response were triplicated, the first flip reran the init
walk and cleared both entries in all three copies, and a flip of the single register access flag
held off every later admin access.

The same test measures two waits. A register read of the admin list waits while a copy-back of
another port runs and the engines ask for a fetch in every cycle in which the read would be
granted, each at most once in 20 cycles, with one write-back. The longest wait for the grant was
19 cycles against ``GCL_GRANT_MAX`` (83), which counts every source at its worst alignment at once.
COPY_BUSY was measured while the writer ran 24 ConfigChange precomputes back to back, one at a
time, with every port swapping again a change margin after its change and every engine fetching
once in 20 cycles. It lasted at most 4,007 cycles against ``COPY_BUSY_MAX`` (15,418). The job
lengths with a free store, ``COPY_BACK_CYCLES`` and ``PRECOMPUTE_CYCLES``, are checked exactly.
An assertion in the store checks the job part of the COPY_BUSY bound in every test: the cycles of
COPY_BUSY in which the writer was not held by a fetch or a write-back.

In top_upsets_held these five RAMs are flipped in twelve frames held behind closed gates on ports 5 and 6
(ports 2 and 3 in the payload variant). The words that the frames wrote are taken from the pins,
one bit of each is flipped, and the gates then open, so every flip is read when its copy leaves.
Every held frame is unicast. A buffer word, a chain link and a reference count are read once for
its copy, and so are the frame information and the descriptor by the read rule of
doc/interface.rst (ECC). Every ECC_CORRECTED must therefore equal the flips of its RAM. The test
also checks each count against the reads of flipped words seen at the pins, since every read
counts, and that the frames wrote one frame information word each and one descriptor per copy.
In top_upsets the flips land at blind addresses under traffic. A blind word may belong to no
frame or to several copies, which the testbench cannot tell, so there every count must equal the
reads seen at the pins. ``make test-top_upsets_held`` gave these figures for the held frames:

==================  =====  ==============================  ===============
RAM                 Flips  Reads of flipped words at pins  ECC_CORRECTED
==================  =====  ==============================  ===============
buffer              1,171  1,171                           1,171
link                140    140                             140
frame info          12     12                              12
reference count     12     12                              12
descriptor ring     12     12                              12
==================  =====  ==============================  ===============

top_payload_upsets_held gave 12 flips, reads and counts for the descriptor ring as well. The held
frames fill five queues, so five of the twelve descriptors entered an empty queue and are read
back from the ring at their take, and the other seven are read by their refill after the flip. A
freed chain goes back to the free list with its links as they are, so the flipped links are read
again when later frames take those cells. In the same run LINK ended at 280, twice the flips,
matching the reads at the pins.

Upsets in the queue heads themselves are flipped in the queue manager's unit test, by the queue
manager's own flip task, which site 11 of the upset sites (``flip_head``) also calls. Each of the
four fields (length, R-TAG action, cell and check bits) is flipped in a head that entered an empty
queue and in a refilled head, once 20 cycles before the take, with the head checked at the
selection outputs every cycle, and once in the cycle before the take. Each must count one
ECC_CORRECTED and leave the head as enqueued. Further cases flip the ring word under a head from
the enqueue (one count), both words of such a copy (one count), the ring word before a refill (one
count) and after it (none), a ring flip together with a head flip of a refilled head (one
uncorrectable error and a flush), and two bits of a waiting head of each kind, which must never be
shown, count one uncorrectable error and request a flush. Four more cases flip one copy of a
head's valid or refill flag, on an empty queue and under a waiting head. The vote must hide each
flip, so no head is shown on the empty queue, the waiting head stays shown until its take, no
error is counted and the copies agree again. Site 11 flips a copy of the valid flag as well, with
the field ``HeadValid``.

The cell manager's unit test flips one copy of the flush sequence's init done flag, of its walk
flag and of its state (from idle to the rebuild) while the buffer is idle. INIT_DONE must stay set,
no flush or walk may start and the copies must agree again, and a flush requested afterwards must
run and leave 1,024 free cells.

top_scrub_writes uses the same probes for finding 8 of the design review. It flips an FDB way and
a gate control list admin entry just after a scrub read, and aims a new write at the cycles around
the next scrub read, so that some writes land while the correction is pending. The stream table
lanes are held in flops, not macros, so their reads cannot be seen. There the stream's entry is
flipped through the upset site under traffic, and the count is only checked to lie between the
flips counted at once and twice the flips.

top_scrub_writes, top_frer_quota and top_frer_burst also run on the payload variant, as
top_payload_scrub_writes, top_payload_frer_quota and top_payload_frer_burst. In the burst test
each XGMII side waits two words more before every round than a GMII side, because the XGMII
driver holds a start until 12 idle bytes have passed. Without the wait, a side that was silent in
the last round starts a word ahead of the other. The frames of a payload pair therefore have 24
to 31 idle bytes between them, where a bus pair has 12 or 13, so they run a little below line
rate. The three payload runs pass under both simulators, and top_payload_upsets_held fails under
both on the same descriptor count as top_upsets_held.

Uncorrectable errors and drop reasons
-------------------------------------

The tests in dv/top/mts_tb_error_tests.svh put a double-bit error into every protected RAM under
traffic, once through INJ_ECC with DOUBLE set and once by flipping two bits of a word at its upset
site, and drop every drop reason at every port. Scrubbing is turned off, so every read of a bad
table word comes from a frame or a command, and INT_MASK enables ECC_UNCORRECTED and FLUSH_DONE
onto ``irq``. After each step the test compares ECC_CORRECTED and ECC_UNCORRECTED of every RAM,
FLUSH_COUNT, FLUSH_LOST, bits 2 to 0 of INT_STATUS and the ``irq`` pin with the model, then clears
the bits and checks that ``irq`` falls. The end of every test compares all port and queue drop
counters with the model, as every top-level test does.

A second monitor on every transmit port keeps the frames that leave aborted, beside the
scoreboard's own, so that each one can be matched to the copy it stands for. A copy aborted for
an uncorrectable buffer read must carry the copy's bytes with the inverse of its FCS. A flip of two
data bits may change the bytes of one buffer word, and the FCS is then the inverse of the one over
the bytes sent. A copy cut by a flush must be a prefix of its copy followed by eight zero bytes, or
fewer where the whole copy, edited and padded, ends ahead of its FCS sooner, and the inverse of the
FCS over the bytes sent.

The buffer-management RAMs are tested on five unicast frames of 600 bytes held behind closed gates
at port 2, with the error in the third. Admission can write a frame's information, count and
descriptor some time after the frame ends (in the payload variant after the next INJ_ECC write has
completed), so both kinds of run wait 2 us after the second frame before they act. The INJ_ECC
runs then arm the injection and read ARM back as still set, so the next write of the RAM is the
third frame's own. The flip runs log the words that the third frame writes at the macro pins and
flip bits 0 and 1 of one of them (the first, or for the buffer one from the middle of the frame).
When the gates open, a flush follows the read that finds the error. The model gives the copies
that leave whole before it from the rules of the Flush and ECC sections, at most one more copy may
be cut on the line, and the rest count in DROP_FLUSH. The test also reads
STATUS until FLUSH_BUSY has risen and fallen, and then FREE_CELLS, which must be 1,024, and sends
frames between every pair of ports afterwards, which must all arrive.

==============================  ============================================================================
Test (bus and payload)          What it checks
==============================  ============================================================================
top_uncorrectable_buffer_fdb    A held frame with copies at ports 2 and 3 whose first buffer word (INJ_ECC)
                                or a middle word (flip) is bad: both copies leave aborted and count in
                                DROP_UNCORRECTABLE and TX_FRAMES, and the reads seen at the pins equal the
                                count. An FDB entry made bad by its INSERT (INJ_ECC) or by a flip of way 0:
                                three frames to its key flood, READ misses, READ_INDEX sets DOUBLE, and a
                                new INSERT takes the bad way again, after which the key hits.
top_uncorrectable_stream        A stream entry made bad by its WRITE (INJ_ECC) or by a flip of lane 0: R-TAG
                                frames, duplicates included, pass unchanged as frames of no stream. READ,
                                RESET and WRITE set DOUBLE, RESET leaves the entry bad, and WRITE repairs it
                                with the state of a RESET, after which recovery discards a duplicate.
top_uncorrectable_count_info    FRAME_INFO, read after the commit of the faulty copy, and REFCOUNT, read at
                                its release. Two copies leave intact before a FRAME_INFO flush and three
                                before a REFCOUNT flush.
top_uncorrectable_chain         LINK, read while the faulty copy is read out, and DESCRIPTOR, found as the
                                faulty ring word enters the head just after the take of the copy ahead.
                                Two copies leave intact before a LINK flush, and one before a DESCRIPTOR
                                flush, which cuts the second copy.
top_drop_reasons                At every port: FCS error, receive error, runt, oversize, no destination (a
                                key behind the ingress port), quota (PORT_QUOTA of 0), FRER (a number sent
                                twice on one stream), buffer full (the buffer filled exactly by 2,000-byte
                                frames held at every port, then one frame from every port), link down
                                (every transmit domain in reset while two broadcasts arrive) and an
                                uncorrectable buffer read (an INJ_ECC error in the first word of a broadcast
                                from port 0 and one from port 1).
top_drop_flush                  CMD.FLUSH written while every port receives a 2,000-byte frame and sends
                                one, so each port drops a frame at admission and cuts a copy on the line.
==============================  ============================================================================

Each test ran once in the simulator of ``make test`` (``make test-NAME``) in both variants. Buffer,
FDB, stream table and every drop reason but flush behave as specified in both, and every count and
interrupt matched the model wherever the run got that far. top_uncorrectable_count_info and
top_uncorrectable_chain pass in both variants. In every LINK, FRAME_INFO, REFCOUNT and DESCRIPTOR
run no copy was cut on the line, and the flipped word was read once at the pins. These cases
failed in the first runs:

- A RESET or WRITE of a bad stream entry leaves STREAM_STATUS.DOUBLE at 0, although both reads
  count in ECC_UNCORRECTED and the WRITE repairs the entry. READ sets it.
- A copy cut by a flush goes out at its full length, with zero bytes from the cut on and the
  inverse of the FCS over them. After a LINK error the whole copy is zero. Expected is the prefix
  already read, eight zero bytes and an FCS.
- A frame under reception when a flush starts adds only the bytes received before the cut to
  RX_BYTES (536 of 2,000 in the bus run), a figure that depends on timing. The spec counts the
  length of every frame handed to the core, and says nothing of a flush cut, where it does say
  that a receive reset cut adds nothing. The model counts the whole length.

The model gained the behaviour that these tests need, each from doc/interface.rst: a stream
entry with an uncorrectable error counts as no stream until a WRITE repairs it, a RESET of it
changes nothing, a frame cut at admission by a flush counts in RX_FRAMES, RX_BYTES and DROP_FLUSH,
and the flush count, the frames lost and the three interrupt bits follow the errors. Its own tests
cover each rule (``make test-model``), the copies that a flush leaves whole included.

The bus-variant tests also ran under Verilator, each by its run target of ``make coverage``
(``make -j3 BUILD/coverage/run/NAME.dat``). top_drop_reasons, top_uncorrectable_buffer_fdb and
top_uncorrectable_count_info passed, and top_uncorrectable_stream, top_uncorrectable_chain and
top_drop_flush failed on the same cases as in the simulator of ``make test``. top_uncorrectable_chain
has not run under Verilator since the DESCRIPTOR rule and the arming changed. Their per-run counts
show every reason-by-port bin of both drop crosses hit but the flush bins, every egress port with a
dropped copy, and the double-bit bins of the buffer, FDB, frame information and reference count.
The payload-variant build was stopped for time on a loaded machine, so the payload tests have not
run under Verilator, and ``make coverage`` has not been run as a whole.

With these tests the double-bit bins of the buffer and the FDB, the uncorrectable egress drop and
every drop reason at every port are no longer waived. The double-bit bin of the stream table and
the flush bins of both reason-by-port crosses stay waived, because only the known failures above
reach them at every port, and the counts of a failed run are left out.

Flush cuts
----------

The tests in dv/top/mts_tb_cut_tests.svh cut a copy with a flush while only its last buffer word,
or its last two, are still unread, so the cut falls at the end of the copy (Flush, step 2, in the
interface specification). Port 0 sends a frame A and, 12 idle bytes later, a frame B, both to port
1 through PORT_DEFAULT_MASK. B's copy is committed behind A's, and its reads stop while the transmit
path holds A, so they come one buffer word at a time in the read slots of port 1. The test takes
B's buffer words from the writes at the RAM macro pins and watches the read of each. A rehearsal
sends both frames whole and gives the slot and the pace of the reads. In each try CMD.FLUSH is
written so that the flush, whose first cycle the flush probe reports, starts midway between the
slot expected to read the last word to be read and the slot after it. A word read at the pins at
least three cycles ahead of that cycle counts as read, and a word read after it as unread. A try
that finds another count than the one aimed at is judged by the count it found, and one with a read
in between by the general rule for cut copies alone. Either is repeated with the pace it showed
and an A shorter by 3 bytes, six times at most, and a case that never gets its count fails.

The expected cut copy is worked out in the test from the model's whole copy: the edited bytes of
the stored bytes read, without the stored FCS bytes among them, then eight zero bytes, or as many
as reach the end of the whole copy ahead of its FCS, then the inverse of the FCS over them. On GMII
``gmii_tx_er`` must be high with its last byte and with no other. A must leave whole. A frame of
100 bytes from port 0, sent after FLUSH_BUSY clears, must leave within the time that the same frame
takes on an idle switch, with two port cycles and four core cycles of slack, and QUEUE_LEVEL of
port 1, CELLS_USED of port 0 and FREE_CELLS must then read 0, 0 and 1,024. TX_FRAMES and DROP_FLUSH
of port 1, FLUSH_COUNT and FLUSH_LOST are compared with the model after every try, and every
counter at the end of the test. A case that finds the port hung, with the frame after the flush
still missing 20 us after it was sent, ends the test. ``+cut_case=NAME`` runs one case alone.

The rule that the line stays idle for the rest of the whole copy's wire time is not observed here.
A copy can follow the cut copy only from a frame that arrives after FLUSH_BUSY has cleared, and by
then the whole copy's wire time has long passed.

==============================  ============================================================================
Test (bus and payload)          What it checks
==============================  ============================================================================
top_flush_fcs_word              B of 74 bytes (130 in the payload variant), whose last buffer word holds two
                                stored FCS bytes, behind an A of 400, 300 and 1,000 bytes (1,200, 800 and
                                2,000). The cut copy is the 70 data bytes (126) and the inverted FCS, with
                                no zero byte.
top_flush_cut_sweep             B of every length from 8k + 1 to 8k + 8 bytes for k = 9 and 16 (32k + 1 to
                                32k + 8 for k = 4 and 8, and 140 and 148 bytes) with its last word unread, so
                                that the last word holds FCS bytes alone or a few data bytes as well. B of
                                74 and 80 bytes (130 and 136) with its last two words unread. B with its
                                R-TAG stripped (76 bytes, and 80 with a C-tag, or 132 and 136), with an R-TAG
                                inserted (74, or 130), and stripped from 66 bytes, so padded to 64, with one
                                word unread, and on GMII also with two.
top_flush_cut_start             B with its first buffer word alone read: unedited (64 bytes, or 96), stripped
                                from 66 bytes and with an R-TAG to be inserted. On GMII also with the first
                                two words read, which takes the inserted R-TAG whole and removes the four
                                bytes read of the R-TAG to be stripped.
==============================  ============================================================================

Each test ran once in the simulator of ``make test`` in both variants, and each case also alone
(``+cut_case=NAME``). On commit bc979f2, before the transmit editor ended frames at their last
word, 50 of the 62 cases failed. On GMII the 74-byte B left as 76 bytes, its 70 data bytes, two
zero bytes and the inverted FCS, so longer than the whole copy, and port 1 then sent nothing more,
with the frame after the flush still missing 20 us later. On XGMII the 130-byte B left with the
right bytes, and port 1 hung the same way. The 12 cases that passed there are the starts on GMII
and the end cuts whose eight zero bytes fit inside the whole copy. With the mend (commits cf3d855 to
2c8cd04) every case passes but the three of top_payload_flush_cut_start, which fail before the mend
as well. In each, B's first word is read at the pins 4 cycles before the flush's first cycle, and B
then leaves nothing on the line and counts in DROP_FLUSH. On GMII, with the read 8 cycles ahead,
the word goes out with eight zero bytes and the inverted FCS. The interface specification cuts by
the bytes read and drops a copy with nothing sent yet, but does not say from which cycle a first
word that has been read has started into the transmit path, so the test takes the read as that
start, and the test stands in dv/known_failures.txt until the specification settles it.
top_drop_flush, top_repair_flush, top_uncorrectable_count_info and top_uncorrectable_chain pass in
both variants with the check of cut copies above, as does top_payload_flush, before and after the
mend.

Hardening and bounds
--------------------

These top-level tests run in both variants (the payload ones as top_payload_NAME) and check every
frame and counter against the model.

=================  ==========================================================================
Test               What it checks
=================  ==========================================================================
top_head_upsets    Eleven unicast frames wait behind closed gates on two ports (5 and 6, or 2
                   and 3), in queues of classes 0, 1, 4, 6 and 7. Single bits are flipped
                   through ``flip_head`` in the length, R-TAG action, cell and check bits of
                   heads that came from the enqueue, in the ring words under two of them, and in
                   ring words of later copies before their refill. Once the gates open, three
                   refilled heads are flipped while the copy ahead of them is on the line, and
                   one ring word after its refill, which must never count. The model follows
                   the read rule (ECC in the interface specification) and gives 10 corrections
                   at the takes, which DESCRIPTOR ECC_CORRECTED must equal, with no
                   uncorrectable error, no flush, every copy intact and FREE_CELLS back to
                   1,024. A second round flips two bits of one head with three copies queued.
                   It must count one ECC_UNCORRECTED, run one flush that adds the three queued
                   copies to DROP_FLUSH and FLUSH_LOST, and leave the switch forwarding.
top_rx_gap         Every port sends bursts to its partner port at the minimum receive gap (8
                   idle bytes on GMII, 5 on XGMII, with a lane 4 start wherever lane 0 would
                   leave more). Each burst puts an oversize frame, a runt, a receive error, an
                   FCS error and, on XGMII, a lost /T/ right ahead of a good frame. GMII frames
                   carry preambles of 7 bytes, 1 byte or none, and the short frames of 64 to 71
                   bytes put the /T/ in every lane, so both start lanes follow at the minimum
                   gap. No frame may be lost or merged, and every counter must match.
top_cell_return    Two ports send frames of 1,000 bytes (2,000 in the payload variant), each
                   multicast to one pair of the other ports, behind gates that open at once.
                   The pairs send frames of one length in step, so the last releases of several
                   frames are offered in the same cycles, while the released ports receive
                   short frames toward the two senders, every fifth with a bad FCS. A probe
                   bound into the cell manager measures each return of the senders' chains from
                   the offer of the last release to CELLS_USED showing the cells back, and
                   fails the test past ``CELL_RETURN_MAX``.
=================  ==========================================================================

Every top-level test also checks ``EGRESS_LATENCY_MAX``. A probe bound into each transmission
selection notes the cycle of the fit check of every copy sent (``SELECT_LATENCY`` cycles before its
dequeue), and a checker on the transmit pins takes the time to its first preamble byte, the rising
``gmii_tx_en`` or /S/ in lane 0. A copy that is checked while the copy ahead of it is still on the
line leaves back to back, so its time runs from the later of its check and the free line (the end
of the copy ahead plus 12 idle bytes). A concurrent assertion fails when a copy waits past the
bound on a free line, and a flush event of a port forgets the copies it cuts.

The figures below are the worst seen in one run of each target.

==========================================  ==============  ============================
Target                                      Worst latency   Copies checked on a busy
                                                            line, worst from the check
==========================================  ==============  ============================
``make test-top_line_rate_64``              413.9 ns        1,208, 445.9 ns
``make test-top_line_rate_1518``            413.6 ns        88, 444.5 ns
``make test-top_payload_line_rate_64``      203.0 ns        1,724, 219.0 ns
``make test-top_payload_line_rate_1518``    212.3 ns        108, 225.9 ns
``make test-top_rx_gap``                    445.1 ns        91, 1,769.0 ns
``make test-top_payload_rx_gap``            212.3 ns        284, 295.7 ns
``make test-top_head_upsets``               420.6 ns        12, 1,816.6 ns
``make test-top_payload_head_upsets``       213.0 ns        12, 295.9 ns
``make test-top_cell_return``               444.7 ns        220, 1,937.9 ns
``make test-top_payload_cell_return``       213.9 ns        210, 302.5 ns
==========================================  ==============  ============================

The bound counts from the later of the fit check and the free line, as the table of bounds in the
interface specification states it. The egress commits to a copy once the last word of the copy ahead
has left the buffer, which on GMII is up to about 1.9 us before the line is free and on XGMII up to
about 300 ns, and the backlog already holds that wait, so the fit rule is not affected. The last
column gives the longest wait measured from the fit check alone.

The spacing tests (top_spacing and top_spacing_preemptible, each also as top_payload_NAME) queue
copies from port 0 to port 1 behind closed gates, clear GATE_ENABLE, and measure in transmit cycles
from each SFD or SMD-S to the next. The copies are short ones of every R-TAG action with and without
a C-tag, stripped ones on both sides of the padding edge and long ones, and a tour of the kinds puts
every kind behind every kind once. In the express runs every copy must start the wire time of the
copy before it (Transmission selection) after that copy's start. The preemptible runs send the same
copies in the preemptible stream with preemption active. A preemptible frame is released only with
``PRE_RELEASE_WORDS`` words in hand, so there a start may also be late by up to
``PRE_RELEASE_EXTRA`` in whole transmit cycles, rounded up (64 on GMII, 40 on XGMII), but never
early. Each run prints how many starts were exact and how many late, and the latest. In one run of
each, top_spacing_preemptible had 154 of 155 starts exact and one 2 cycles late (a 1,499-octet copy
with an R-TAG inserted behind a 64-octet copy), and top_payload_spacing_preemptible had 149 exact
and 6 late by at most 7 cycles, each a copy of 300 octets or more right behind a short one.

top_cell_return measured 18 returns of the two senders from three port pairs, the longest 11
cycles, and top_payload_cell_return 16 returns from one pair, the longest 10 cycles with at most one
admit or free offered in between, against the 64 cycles of ``CELL_RETURN_MAX``. Under Verilator the
same tests measured 18 returns (longest 8 cycles) and 16 returns (longest 10 cycles). The probe reads
the return from CELLS_USED of the sender, which allocates nothing while its chains return. FREE_CELLS
also moves with the allocations of the other ports, so its part of the bound is not measured.

Coverage
--------

``make coverage`` measures line and branch coverage of rtl/ and the cover points of the
testbenches with Verilator. It runs outside CI since release 1.0 (see Continuous integration),
and its rules are in dv/coverage.mk. It builds every unit testbench, and the top-level testbench once for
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

Test plan cover points
~~~~~~~~~~~~~~~~~~~~~~

The cover points of the test plan are in dv/top/mts_tb_plan_cover.svh, which the top-level
testbench includes. Unlike the counter block covergroups above, they look at nothing inside the
switch. They take the frames driven in and seen leaving, once the scoreboard has matched a copy
against the model, the APB transfers as they complete on the bus, the reset inputs, the frame
activity on every port line and ``gate_state``. The port lines are sampled at the core clock, which
is faster than any port clock, so every GMII byte and XGMII word is seen.

=====================  ========================================  ==========================================
Covergroup             Bins                                      Sampled when
=====================  ========================================  ==========================================
``cg_rtag_edit``       insert, strip and keep, each for a        a matched copy has an R-TAG on the way in
                       received length of 64, 65 to 1,999 and    or out. The R-TAG is looked for at byte 12,
                       2,000 bytes                               or 16 after a C-tag.
``cg_frer_outcome``    passed, duplicate, out of order, rogue    the five stream counters have been read
                       and timeout reset                         after a stream READ. A bin is hit when its
                                                                 counter is not zero, and duplicate when
                                                                 DISCARDED is larger than ROGUE.
``cg_ptp_event``       Sync, Delay_Req, Pdelay_Req and           a matched copy that the model marks as PTP
                       Pdelay_Resp, on L2 and UDP/IPv4, in       carries an event message by the parsing
                       each variant                              rules of doc/interface.rst, read from the
                                                                 bytes seen leaving
``cg_core_reset``      with traffic, idle                        ``rst_n`` asserts while every port reset
                                                                 stays high
``cg_port_reset``      receive and transmit reset of every       a port reset asserts while every other
                       port, each with traffic and idle          reset stays high
``cg_time_step``       SET, ADD                                  PTP_CMD is written while the scoreboard
                                                                 still waits for copies
``cg_gcl_change``      pending, cancelled, swapped               GCL_STATUS is read (see below)
``cg_gate_fit``        every class committed with its gate       see below
                       open, and refused by the fit rule near
                       its close
=====================  ========================================  ==========================================

A reset counts as alone when every other reset input is high one core cycle after it asserts,
because the testbench asserts several resets one after another in the same time step. A port
reset has traffic when a frame is on that port's line in the reset's direction as the reset
asserts, and is idle when that line is idle and, for a transmit reset, no copy waits for the port.
A core reset has traffic when a frame is on any line, and is idle when every line is idle and no
copy is outstanding.

A config change counts as pending when GCL_STATUS of a port reads PENDING. The next read that finds
PENDING clear counts as cancelled if CONFIG_CANCEL was written in between without ``pslverr``, and
otherwise as swapped when OPER_VALID is set.

A copy counts as committed with its gate open when it starts on the line while ``gate_state`` shows
its class open, on a port where that class has been seen closed since the last core reset. A copy
counts as refused at the close when the class gate closes at the pins while the copy heads its class
queue and has waited with the gate open and the line idle for no more than its wire time plus
``EGRESS_LATENCY_MAX``, the guard margin and 16 ns, and the copy later starts more than
``EGRESS_LATENCY_MAX`` after that close. The scoreboard's gate check already fails a copy that
waits while it fits, so such a copy was held by the fit rule.

These tests, in dv/top/mts_tb_cover_tests.svh, reach the points that the other tests leave. Each
runs in both variants (``top_cover_NAME`` and ``top_payload_cover_NAME``) and is checked by the
scoreboard, the model's counters and the tshark check like every other top-level test.

======================  =========================================================================
Test                    What it does
======================  =========================================================================
cover_rtag              Frames of 64, 1,000 and 2,000 bytes, with and without a C-tag, on a
                        generating stream whose copies get an R-TAG (insert), on a stream whose
                        copies leave without one (strip) and on one that keeps it. The stream
                        counters and GEN_SEQ are read back against the model.
cover_frer              One stream, vector recovery with a history of 4 and a timeout of one unit
                        (2^20 ns). Numbers 0, 1, 1, 3, 2, 2 and 40 from one port give a pass, a
                        duplicate, two passes out of order, a second duplicate and a rogue frame.
                        After the residence clock crosses a timeout unit, number 100 resets the
                        recovery and passes, and 101 passes. The counters are read after each part.
cover_ptp_messages      Sync, Delay_Req, Pdelay_Req and Pdelay_Resp over L2 and over UDP/IPv4, with
                        non-zero latency registers. Both timestamp FIFOs must give each message's
                        messageType and sequenceId, and each correction must equal the difference
                        of its two stamps.
cover_resets            For every port in turn, the receive reset cutting a frame while the other
                        ports send, the receive reset of the idle port, the transmit reset cutting
                        a copy on the line, and the transmit reset of the idle port. Each is
                        followed by an access in the first cycle after the release, a check of
                        RX_READY or TX_READY, and frames that must pass. Then a core reset of the
                        idle switch, with an ID read in its first cycle.
cover_gate_classes      Port p gates the classes c with c modulo the port count equal to p. Each
                        class opens first for a window one byte time (four at 10 Gb/s) too short for
                        the 64-byte copy waiting in it, and then for 20 us, in which the copy must
                        leave.
======================  =========================================================================

The figures below come from the coverage runs of these ten tests and of top_reset_core,
top_ptp_time_step and top_gcl_pending_writes, each made by its run target of ``make coverage``
(``make -j3 BUILD/coverage/run/NAME.dat``), merged with ``verilator_coverage`` and summed by
scripts/coverage_summary.sh. Every bin of the eight covergroups is hit and none is waived. The
counts include the bins of each coverpoint as well as those of the crosses.

=====================  ====  ===  ================================================================
Covergroup             Bins  Hit  Hit by
=====================  ====  ===  ================================================================
``cg_rtag_edit``       15    15   top_cover_rtag, top_payload_cover_rtag (keep also by cover_frer)
``cg_frer_outcome``    5     5    top_cover_frer, top_payload_cover_frer
``cg_ptp_event``       24    24   top_cover_ptp_messages for the bus bins,
                                  top_payload_cover_ptp_messages for the payload bins
``cg_core_reset``      2     2    top_reset_core with traffic, both cover_resets runs idle
``cg_port_reset``      44    44   top_cover_resets for ports 0 to 7, top_payload_cover_resets for
                                  ports 0 to 3
``cg_time_step``       2     2    top_ptp_time_step
``cg_gcl_change``      3     3    top_gcl_pending_writes
``cg_gate_fit``        26    26   top_cover_gate_classes, top_payload_cover_gate_classes
=====================  ====  ===  ================================================================

All thirteen runs passed under Verilator, and the ten new tests also pass in the simulator of
``make test``. The longest new runs under Verilator were top_cover_resets (985 s) and
top_cover_frer (714 s), beside other jobs at a load average of about 30. top_cover_frer waits
about a millisecond of simulated time for the residence clock to cross a timeout unit. A run of the
whole ``make coverage`` target with these tests has not been made, so the line, branch and cover
point totals under Results are still those from before the test plan's cover points were added.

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
tx_editor              The other random stream found a design fault, kept as a directed case.
                       On XGMII a stripped L2 PTP copy right after a copy with a bad buffer
                       word committed one cycle after the wire time. The fix is described
                       under Payload variant below.
=====================  ======================================================================

With assertions on, the unit tests admission, buffer, cell_mgr, gate_ctrl, gcl_store and lookup,
and the payload smoke test, failed under Verilator in a concurrent assertion inside a generate loop,
never in the loop's first instance. This is a third Verilator defect. ``$stable`` or ``$past`` of a
signal declared inside a generate loop gives wrong results in every instance but the first, and
``$stable`` of an element of a port array can stop Verilator with an internal error. The
assertions now compare with previous values that a register of their own keeps in a module-level
array (``rec_past``, ``bw_addr_past`` and the like), and these tests pass under both simulators.

The payload-variant tests failed under Verilator at first because the XGMII monitor judged the
line before the transmit reset had reached the MAC, where Verilator shows zeros instead of unknown
values. The monitor now judges a line from its first idle. The timestamp FIFO check of the csr
unit test read the FIFO model in the time step of the rising edge that took a push, and now reads
it after that edge. top_flush and top_upsets pass under Verilator, and top_upsets_held fails there
only on the descriptor count given under Upsets, as in the simulator of ``make test``.

cell_mgr, top_frer_burst and the two chain return tests failed under Verilator only for longer,
and the causes were these. These tests now pass under both simulators.

=====================  ======================================================================
Tests                  Cause and fix
=====================  ======================================================================
cell_mgr,              The nonblocking write defect of the ingress row. The phase of splices
cell_mgr.random        under allocation freed its grown chains with one call of free_chain
                       each, which raised ``free_valid`` and dropped it after the handshake,
                       so the drop of one call and the raise of the next fell in one time
                       step. Verilator committed the raise first, the later frees were never
                       offered, and because ``free_ready`` does not wait for ``free_valid``
                       the testbench took them as done. Their 17 or 18 cells stayed in use.
                       The phase, and the two loops of frames_without_cells that free a full
                       buffer, now use free_chains, which drops the valid once after the last
                       free.
top_frer_burst         A fourth Verilator defect. Once an event control or a fork inside an
                       automatic task uses locals of the task, Verilator keeps these, and some
                       others, in one static copy. The test called such a task (one round of
                       a port pair, waiting on the upper port's clock bit and forking the two
                       copies) from four processes at once, one per stream, so the streams
                       sent on each other's ports and compared end times of copies not yet
                       sent, both still zero. Each side of a pair now sends from a process of
                       its own, waits on the whole clock vector and checks its bit, and meets
                       the other side after every round through a shared event.
top_cell_return and    The static initializer of the first table, in the chain return probe.
its payload form       Its sampling block declared the released head, the CELLS_USED sample
                       and three other locals with initializers, so under Verilator they kept
                       their values of time 0, CELLS_USED never seemed to fall and no return
                       was counted. The test's check of the number of returns failed, as it
                       must when the probe sees nothing. The locals are now automatic.
=====================  ======================================================================

The minimal cases are in dv/tests/cases/: verilator_partselect_top.sv, verilator_nba_order.sv,
verilator_generate_past.sv and verilator_task_locals.sv show the four Verilator defects, and
static_initializer.sv the static initializer. Each prints ``TEST PASSED`` in the simulator of
``make test`` and ``TEST FAILED`` under Verilator 5.052. To avoid the defects in a testbench,
write random data into a word at least as wide as the part-selects, never let one process write
a variable twice with ``<=`` in one time step from two statements whose source order differs from
the order in which they run, and never call a task from several processes at once if an event
control or a fork inside it uses one of its locals.

The Verilator runs also show that the testbenches are worth linting. slang reports each static
initializer as ``-Wexplicit-static``.

Results
~~~~~~~

The figures below are from one run of ``make coverage`` on commit 39f7b2c, with the list store
testbench's runs repeated after its fix for Verilator. 194 of the 196 runs passed and were merged.
The two left out are the known failures top_cell_return and top_payload_cell_return, whose chain
return probe counted nothing under Verilator. The probe has been fixed since (Simulator
differences), and both runs pass under Verilator, but the figures below do not include them.

=======================  ===================  ===================
RTL file                 Lines                Branches
=======================  ===================  ===================
mts_admission.sv         37 / 37 (100.0%)     74 / 74 (100.0%)
mts_buffer.sv            17 / 17 (100.0%)     20 / 20 (100.0%)
mts_cdc_event.sv         5 / 5 (100.0%)       8 / 8 (100.0%)
mts_cdc_fifo.sv          19 / 21 (90.5%)      36 / 36 (100.0%)
mts_cell_count_ram.sv    5 / 5 (100.0%)       10 / 12 (83.3%)
mts_cell_flush.sv        15 / 16 (93.8%)      20 / 20 (100.0%)
mts_cell_mgr.sv          17 / 17 (100.0%)     16 / 16 (100.0%)
mts_cell_pool.sv         46 / 46 (100.0%)     40 / 40 (100.0%)
mts_cell_release.sv      36 / 36 (100.0%)     28 / 28 (100.0%)
mts_crc32.sv             4 / 4 (100.0%)       4 / 4 (100.0%)
mts_csr.sv               47 / 47 (100.0%)     36 / 36 (100.0%)
mts_csr_counters.sv      57 / 57 (100.0%)     42 / 42 (100.0%)
mts_csr_inject.sv        9 / 9 (100.0%)       12 / 12 (100.0%)
mts_csr_read.sv          52 / 52 (100.0%)     20 / 20 (100.0%)
mts_csr_tables.sv        90 / 91 (98.9%)      74 / 74 (100.0%)
mts_ecc_codec.sv         3 / 3 (100.0%)       10 / 10 (100.0%)
mts_egress_reader.sv     19 / 19 (100.0%)     72 / 76 (94.7%)
mts_egress_select.sv     24 / 24 (100.0%)     19 / 22 (86.4%)
mts_frer.sv              33 / 41 (80.5%)      36 / 36 (100.0%)
mts_frer_recovery.sv     20 / 20 (100.0%)     28 / 28 (100.0%)
mts_gate_adder.sv        3 / 3 (100.0%)       no points
mts_gate_ctrl.sv         21 / 21 (100.0%)     20 / 20 (100.0%)
mts_gate_divider.sv      17 / 18 (94.4%)      28 / 28 (100.0%)
mts_gate_engine.sv       25 / 27 (92.6%)      144 / 146 (98.6%)
mts_gcl_precompute.sv    42 / 43 (97.7%)      74 / 74 (100.0%)
mts_gcl_store.sv         56 / 56 (100.0%)     43 / 44 (97.7%)
mts_gmii_rx.sv           15 / 19 (78.9%)      43 / 44 (97.7%)
mts_gmii_tx.sv           9 / 10 (90.0%)       20 / 20 (100.0%)
mts_hsiao_enc.sv         0 / 2 (0.0%)         no points
mts_hsiao_table.svh      0 / 6 (0.0%)         no points
mts_ingress.sv           50 / 55 (90.9%)      139 / 142 (97.9%)
mts_ingress_parser.sv    16 / 20 (80.0%)      14 / 14 (100.0%)
mts_lookup.sv            69 / 71 (97.2%)      98 / 98 (100.0%)
mts_ptp_clock.sv         16 / 16 (100.0%)     26 / 26 (100.0%)
mts_queue_heads.sv       3 / 3 (100.0%)       2 / 2 (100.0%)
mts_queue_mgr.sv         56 / 56 (100.0%)     40 / 40 (100.0%)
mts_ram_1r1w.sv          8 / 8 (100.0%)       16 / 16 (100.0%)
mts_ram_sp.sv            8 / 8 (100.0%)       14 / 14 (100.0%)
mts_reset_sync.sv        1 / 1 (100.0%)       2 / 2 (100.0%)
mts_rx_queue.sv          8 / 8 (100.0%)       10 / 10 (100.0%)
mts_switch_core.sv       1 / 1 (100.0%)       2 / 2 (100.0%)
mts_sync.sv              1 / 1 (100.0%)       2 / 2 (100.0%)
mts_time_copy.sv         3 / 3 (100.0%)       8 / 8 (100.0%)
mts_tmr_copy.sv          1 / 1 (100.0%)       2 / 2 (100.0%)
mts_tmr_reg.sv           2 / 2 (100.0%)       no points
mts_ts_capture.sv        5 / 5 (100.0%)       12 / 12 (100.0%)
mts_ts_fifo.sv           5 / 5 (100.0%)       8 / 8 (100.0%)
mts_tx_editor.sv         17 / 18 (94.4%)      62 / 68 (91.2%)
mts_tx_editor_reader.sv  38 / 42 (90.5%)      69 / 76 (90.8%)
mts_xgmii_rx.sv          26 / 27 (96.3%)      49 / 50 (98.0%)
mts_xgmii_tx.sv          20 / 21 (95.2%)      19 / 20 (95.0%)
total                    1095 / 1142 (95.9%)  1573 / 1604 (98.1%)
=======================  ===================  ===================

Both totals meet the 90% target. RTL files with no point of their own (the tops, the switch core
wrapper, mts_port, mts_egress, the ECC RAM wrappers, mts_hsiao_dec, mts_tmr_vote and
mts_gate_sched) hold only instances and wiring. Most uncovered lines in mts_hsiao_enc and
mts_hsiao_table.svh are constant functions that run only at elaboration. What the tests really
miss shows in ``BUILD/coverage/annotated/``, marked with ``%000000``: the stream WRITE and RESET
commands of mts_frer, some transmit editor corners, and some receive
parser and MAC corners.

All 288 cover point bins are hit, and none is waived. The top-level tests of uncorrectable errors
and of every drop reason at every port reach the crosses of drop reason and port and the RAM error
bins that were waived before.

Run time
~~~~~~~~

Most of the coverage time goes into the C++ compile of the Verilator models. The runtime library
is compiled once and copied into every build, and every compile runs under make's own job limit,
so ``make -jN coverage`` never runs more than N compiles. All bus-variant top-level tests share
one build and the payload-variant tests a second one, and each unit testbench is built once for
its run from X and its run from a random start. The top-level build is the longest single step,
with about 230 C++ files, most of them the testbench's own tasks. Only rtl/ is counted, so the
testbenches and macro models get no line or branch points (scripts/coverage_waivers.sh turns
them off), which keeps their code out of the counters while their cover groups stay.

The size sweeps repeat the same states for every frame length, so ``make test`` and coverage
take every fourth length (``SHORT.NAME`` in the Makefile). ``make soak`` runs the whole sweep of
both variants outside continuous integration.

Continuous integration
----------------------

.ci/run has a budget of 150 CPU minutes in all, the install included, and should finish in about
half an hour on the eight-core machine, so that it passes with room on a two-core machine under
CI's hard stop of two hours.

Steps
~~~~~

.ci/run first installs tshark and zlib1g-dev (.ci/install), then runs ``make formal``, ``make
lint``, ``make elab`` and ``make test`` as child makes of one job server (.ci/steps.mk) with a job
per core, so the long proofs start first and the tests fill the cores around them, and then ``make
mutants`` alone, which runs as many mutants at once as it has cores. Each step runs under bash's
``time``, which counts the CPU of every process below it, and the log ends with a table of wall
and CPU minutes per step and their total, and then the test step's closing line
``N passed, N failed`` again. A step that fails, or leaves no time record because it did not run,
fails the run. CPU minutes are the figure to compare, because wall time on a shared machine says
little; two cores need at least half the total in wall time. Every test run also records its own
wall and CPU time (``BUILD/test/NAME.time``), and scripts/run_test.sh prints both with its verdict.

``make coverage`` ran in CI up to release 1.0 and now runs outside it, by hand, like ``make soak``
(the whole size sweeps), ``make model``, ``make mutants-prove`` and the synthesis and layout
targets. Both should be run before a release and after a change to rtl/ or a testbench.

Cost
~~~~

The release's clean-clone run took 52 minutes of wall time on eight cores and 362 CPU minutes:
coverage 227, test 94, formal 31, mutants 7 and lint 3. These changes took it under the budget,
each without leaving out a check:

- Coverage left CI (227 CPU minutes).
- The C files of a testbench are compiled once, with the options the simulator used, into a
  shared library that every run of that testbench loads, instead of being handed to the
  simulator, which compiled them again in every run (about 0.5 s of CPU for the top-level model).
- The pcap check of a top-level test runs one tshark over all its pcap files joined into one,
  and deals the lines back to the files by their frame counts, instead of starting tshark once
  per file (16 files in a bus test, 8 in a payload test, about 0.3 s of CPU per start). On the
  outputs of all 120 top-level tests of ``make test``, 1,480 files and 34,735 frames, the joined
  run gave exactly the fields of the per-file runs for every frame, and it still reports each
  error with its file and its frame number within that file.
- A mutant's random-start run runs only when its run from X did not catch it, which gives the
  same verdict for every row (mutants: 3.9 CPU minutes, from 7 to 8).
- The cover tasks of the proofs write no VCD trace (see Formal proofs).

Measured back to back at a load average of 12 to 27, top_runt took 24.8, 25.7 and 18.5 CPU
seconds before the library and the joined check and 14.4, 15.6 and 16.7 after, and top_smoke
13.9, 17.0 and 16.1 before and 10.8, 9.9 and 10.7 after. Over a whole ``make test``, the 56 bus
top-level tests went from 43.2 to 38.3 CPU minutes and the 64 payload tests from 23.3 to 19.8
(the first figures from ``make -j8 test`` at a load average of about 30, the second from the CI
run below at 10 to 27).

What the simulator keeps was measured as well (tools/README.rst has the details). Its cache and
its batch runs keep a build only of a design that loads no foreign code, and a C library loaded
with ``-sv_lib`` counts as foreign code even when the design never calls it. The random-start
runs use no cache at all. So neither the top-level tests that differ only in plusargs nor a unit
test's run from X and its random-start run can share a build. The build is also the small part
of a top-level test: about 2 s of CPU for tb_top (a run without the C library, cut at time 0),
against 11 s for the whole of top_runt, 28 us of simulated time. Grouping the tests by their parameters would therefore save little even where it worked,
and the Makefile keeps one simulator run per test.

No run was shortened beyond the size sweeps' every fourth length, which was already in place:
the cost of a top-level test is in the traffic it checks, and no shorter form was shown to reach
the same cases.

The proofs took, in CPU seconds, with all ten run at once at a load average of 25 to 30 and
before their cover tasks stopped writing VCD traces: queue_mgr 417, gate_ctrl 324, frer 315,
cdc_fifo 220, lookup 150, cell_mgr 95, egress 78, admission 75, hsiao 43 and tmr 1, 28.6 minutes
in all. They all stay in CI. The formal step of the CI run below took 29.1 CPU minutes, so the
traces' share (about 3 minutes in the two cover tasks measured alone) is within the spread of CPU
time between loaded runs. The queue_mgr bmc task took 164 s with bitwuzla and 128 s with ``abc
bmc3``, and neither yices nor boolector had finished when bitwuzla did, so the engines stay as
they were.

Measured runs
~~~~~~~~~~~~~

A clean clone of commit 3d4768d run as ``env -i HOME=$(mktemp -d) PATH=$PATH CI=true bash
.ci/run`` on the eight-core machine, while other work shared it (one-minute load average 10 to 27,
median 18, this run's own jobs included), passed every step:

==========  ==========  ==========
Step        Wall (min)  CPU (min)
==========  ==========  ==========
install     0.2         0.1
formal      20.6        29.1
lint        10.2        3.4
elab        0.2         0.1
test        25.6        63.0
mutants     1.0         3.9
total       26          99.6
==========  ==========  ==========

The same run limited to two cores with ``taskset -c 0,1``, on a clean clone of commit d288f01,
which only sets the number of mutants run at once to the cores that the run may use instead of
the cores of the machine, passed every step in 44 minutes, well inside CI's hard stop of two hours.
The machine's one-minute load average was 3 to 19 (median 13) while it ran, from other work on the
other six cores and this run's own jobs. A step's CPU time comes out lower on two cores, where
fewer jobs share the caches and memory:

==========  ==========  ==========
Step        Wall (min)  CPU (min)
==========  ==========  ==========
install     0.1         0.1
formal      27.6        22.8
lint        2.9         2.7
elab        0.1         0.1
test        38.5        56.2
mutants     1.5         2.7
total       44          84.6
==========  ==========  ==========

The tests added since, most of them for frame preemption, bring 77 more runs. A clean clone of
commit 92a1c81, which holds them, run the same way on the eight-core machine with less other work
on it, passed every step with 278 tests passed and none failed:

==========  ==========  ==========
Step        Wall (min)  CPU (min)
==========  ==========  ==========
install     0.1         0.1
formal      8.2         23.3
lint        5.6         4.2
elab        0.1         0.1
test        17.9        101.7
mutants     0.6         3.3
total       18          132.7
==========  ==========  ==========

That is inside the budget of 150 CPU minutes, and two cores need at least 66 minutes of wall time
for it. The two-core run was not repeated on this commit.

The repairs after frame preemption add 16 test runs. A clean clone of commit 0d0020c, run the same
way with a full-top synthesis on the machine for its first minutes, passed every step with 294 tests
passed and none failed:

==========  ==========  ==========
Step        Wall (min)  CPU (min)
==========  ==========  ==========
install     0.1         0.1
formal      12.7        28.3
lint        3.9         4.2
elab        0.1         0.1
test        17.4        94.4
mutants     0.5         3.3
total       18          130.4
==========  ==========  ==========

The same commit run while layouts and coverage builds kept the load average at 20 to 25 passed too,
but took 154.5 CPU minutes (formal 31.1, test 114.9) and 30 minutes of wall time, so the budget
holds only on a machine that CI has to itself. The CDC FIFO proof now also proves the transmit
FIFO's mark flag, which took it from about 95 seconds to between 330 and 470 seconds of wall time
under load.

A clean clone of commit 99c8da0, run the same way while one unit layout shared the machine, passed
every step with 308 tests passed, none failed and none on the known-failures list. It took 14
minutes of wall time and 108.7 CPU minutes (formal 16.6, lint 2.8, test 86.1, mutants 3.1). An
earlier run of commit d0c83f9, with nearly the same tests, took 218.4 CPU minutes, although its
slowest tests, its proofs and its lint cost about the same as on commit 0d0020c when measured alone
on two cores, and its mutant step, which does the same work on every commit, took 52% more CPU.
We take that run for a machine effect, which has not been explained.

With the transmit editor's mends and their 15 new test runs, a clean clone of commit 94d3e41, run
the same way with nothing else on the machine, passed every step with 323 tests passed, none failed
and one on the known-failures list (top_payload_flush_cut_start). It took 23 minutes of wall time
and 187.6 CPU minutes (formal 25.1, lint 3.8, test 154.5, mutants 4.1), over the budget of 150. The
new runs take 10 of those minutes, and most other top-level tests cost about 1.5 to 2 times their
CPU time in the run of commit 99c8da0.

Mutants
-------

dv/mutants.tsv holds 30 deliberate one-line faults, each applied to a copy of the tree under
BUILD/mutants and run against its unit test by ``make mutants``. The rows marked equivalent were
proved with eqy, and ``make mutants-prove`` proves them again on the present RTL, outside
continuous integration. Its last run, on commit 1980e1c, proved all six. The job takes the RTL as gold and the mutated copy as gate, with the
row's own module as top, one partition per matched word and abc pdr as the engine. A row that
needs more, such as unmatched state, has its settings in dv/mutants/ID.eqy. The two transmit
reader rows m09 and m10 were proved again on their present lines, 67 partitions each in about
two minutes at a load average near 60. slang refuses the select past the end of a vector that
m10 makes, so the proof reads it as a warning, and the bits past the end read as x, as in the
simulator. m04 is proved with the feed state unmatched and both sides started from reset
(dv/mutants/m04.eqy). With the PTP correction field of the four contexts (ctx_field) in one
partition, pdr was still open on it after 28 minutes, while the other 132 partitions passed. The
job now splits that field into one partition per byte lane, each holding its lane of all four
contexts, because the contexts share the lane's capture bits. Single bits took about 6 s of CPU
time each and a byte lane about 20 s, where the 64 bits of one context had not closed in 5 minutes.
The whole proof of 142 partitions passed in 6 minutes on commit 9df827f, at a load average of 17
to 27.

Payload variant
---------------

The top-level testbench builds ``mts_switch_payload`` when its parameter ``VARIANT`` is 1, with
the same scoreboard, C model and tshark check as the bus variant. Every test of
dv/top/tests.list whose name starts with top_payload runs with ``-GVARIANT=1``. Most bus tests run
there as they are. A bus test that names ports 4 to 7 or relies on 1 Gb/s timing has a payload
version in dv/top/mts_tb_payload_tests.svh (``+test=payload_NAME``), with its ports moved into 0
to 3 and its times and frame counts scaled for 10 Gb/s. No bus test is left out, since the GMII
receive error has its XGMII counterpart, the /E/ character.

XGMII stimulus and checks
~~~~~~~~~~~~~~~~~~~~~~~~~

The receive driver starts each frame with /S/ in lane 0, or in lane 4 where a test allows it,
after at least 12 idle bytes counted from the /T/. The line-rate tests start every frame in lane 0,
which is also the rate of the transmit MAC, so a port pair runs at the same rate in and out. The
broadcast, lane and PTP tests take a lane 4 start wherever it comes first, so the receive side
runs at the full 10 Gb/s. A test can also put another control character in place of a data byte
or of the /T/.

The monitor on every transmit port checks that each frame starts with /S/ in lane 0, followed by
six 0x55 bytes and the SFD, and that at least 12 idle bytes, the /T/ among them, stand between two
frames. Idles inside a frame end it as cut, which the scoreboard accepts only at a transmit reset.

Tests of the payload variant alone
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

============================  ==============================================================================
Test                          What it checks
============================  ==============================================================================
top_payload_broadcast         160 broadcast frames of 64 bytes from every port at once, with lane 4 starts.
                              Every egress port gets three copies for each one it can send. Classes 0 to 6
                              stay under their queue limits and must leave back to back. Class 7 is held by
                              its gate with a queue limit of 4, and each port sends its class 7 frames in
                              slots of its own, so the model predicts every class 7 drop exactly. Then
                              broadcasts from idle ports, all four in one cycle and one at a time, so that
                              the releases of one frame's copies meet.
top_payload_broadcast_burst   160 broadcast frames of 64 bytes from every port held behind closed gates on
                              every port, then released at once, so the four egress ports drain the same
                              frames side by side and the releases of each frame's copies come close
                              together. Every queue level is known while nothing leaves.
top_payload_lanes             PTP frames that start in lane 0 and in lane 4 alternately, with the receive
                              stamp checked against the SFD's time on the line (below), then frames of 64
                              to 600 bytes at line rate with lane 4 starts.
top_payload_ptp               Bursts of four PTP event messages back to back on two port pairs at once,
                              first untagged L2 Sync, whose correctionField comes earliest, then L2 and UDP
                              with and without a C-tag, with non-zero latency registers. Every
                              correctionField must equal the difference of its two timestamp FIFO entries,
                              and every stamp must match the SFD's time on the line within the spread of
                              the clock crossing.
top_payload_xgmii_errors      An idle character in place of a data byte, and a frame that ends in idles
                              without a /T/, both received as receive errors.
top_payload_length_edges      Frames of 60 to 65 and of 1,999 to 2,009 bytes, each followed by a good frame,
                              from lane 0 and from lane 4.
top_payload_odd_lanes         Frames whose /S/ stands in lane 1, 2, 3, 5, 6 or 7, which must be ignored, each
                              followed by a good frame that must be received.
top_payload_link_error        A double-bit error taken by a LINK word while the switch is idle. The read
                              that finds it must count and start a flush, after which every port forwards.
============================  ==============================================================================

Timestamps against the line
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A receive stamp is taken in the core cycle in which the synchronized start-of-frame event arrives,
so its distance from the SFD on the line moves by up to a port cycle and a core cycle from frame to
frame. A single frame therefore cannot show a 3.2 ns error. top_payload_lanes sends 24 frames, half
of them with a lane 4 start, and compares the mean of the stamp minus the SFD time of each lane.
A missing or doubled lane 4 correction moves the lane 4 mean by 3.2 ns, and the test allows 1.6 ns.
The SFD time is that of the driver's word edge plus one lane time per byte, and the PTP time of the
simulation time comes from one snapshot, so both lanes share any constant error. In the last run
the lane 0 mean was 25.13 ns and the lane 4 mean 24.68 ns, all frames between 24.25 and 25.99 ns.

top_payload_ptp checks exactness another way: the correction added to each copy must equal its
transmit residence stamp minus its receive residence stamp, as read from the FIFOs, to the last of
the 16 fraction bits. It also bounds the spread of each stamp against the line.

Results
~~~~~~~

Each line-rate test sends about 30 us of frames from every port to its partner port. Throughput is
the wire time of the copies sent, from the third copy on, over the time they took, where the wire
time of a copy is its XGMII bytes from /S/ to the next lane 0 start (the spec's W, a multiple of 8).
Latency runs from the SFD in to the SFD out. With random sizes the egress waits for each copy to be
received whole, so its figure against the ideal store-and-forward schedule is the one that counts.

=======================  ==========  ==================  ======================================
Frames                   Throughput  Latency mean / max  Target
=======================  ==========  ==================  ======================================
64 bytes                 1.0000      328 / 331 ns        ``make test-top_payload_line_rate_64``
512 bytes                0.9999      693 / 696 ns        ``make test-top_payload_line_rate_512``
1,518 bytes              1.0000      1,499 / 1,502 ns    ``make test-top_payload_line_rate_1518``
2,000 bytes              0.9999      1,883 / 1,886 ns    ``make test-top_payload_line_rate_2000``
random sizes, 8 classes  0.9901      1,116 / 1,601 ns    ``make test-top_payload_line_rate``
=======================  ==========  ==================  ======================================

Throughput is given as a share of the XGMII line rate with lane 0 starts. With random sizes it is
1.0000 of the ideal store-and-forward schedule.

In these runs the transmit line goes idle between most copies. A copy that starts on an idle line
is released by the same rule as one that follows another copy. When every copy still carried two
metadata words and a copy on an idle line waited for a full edit buffer, the mean latencies of the
four fixed sizes were 346, 703, 1,509 and 1,892 ns. A probe added to a copy of the testbench then
measured the worst time from the commit of transmission selection to the /S/ on the line, in
top_payload_gate_fit_edge and top_payload_smoke, as 219.2 ns, which is about 232 ns with the seven
cycles of the fit check pipeline against the 256 ns of ``EGRESS_LATENCY_MAX``. That probe has not
been run on the present RTL. We expect the figure to be lower, because a copy on an idle line no
longer waits for a full edit buffer and the reader reaches a copy's stored words one cycle sooner,
but this is reasoning and not a measurement.

With 64-byte frames the latency of each port grew by 1.5 to 2.8 ns over 430 copies.

top_payload_broadcast sent the copies of classes 0 to 6 at 0.9999 to 1.0000 of the line rate on
every egress port, 26 class 7 copies were dropped at each port as the model predicted, and the
free cell count came back to 1,024. top_payload_broadcast_burst drained 420 copies of classes 0 to
6 on every port at 0.9999 to 1.0000 of the line rate.

top_payload_xgmii_errors failed at first, because the receive MAC ended a frame at any control
character other than /E/, so RX_BYTES added only the bytes before an idle that stood in place of a
data byte. The MAC now follows the rule for control characters under Receive in doc/interface.rst.
The xgmii_rx unit test sends idles, runs of up to seven idles and other control characters in place
of data bytes in every lane, and frames whose /T/ is an idle.
A probe run of top_payload_length_edges with gaps down to 5 bytes lost 4 of the frames that
followed oversize frames, while with 8 bytes or more every frame was received. The specification
now gives the minimum receive gap (Receive gap in the interface specification), and the MACs were
changed to meet it.

The top-level drivers leave 12 idle bytes unless a test sets ``ifg_bytes`` of the GMII or XGMII
driver class, which top_rx_gap and top_payload_rx_gap do (Hardening and bounds). The gap rules
below the minimum are tested in the unit tests.
gmii_rx sends each kind of frame end (good, oversize, runt, receive error, FCS error and a fragment)
followed by two good frames, at every gap from 1 to 8 cycles, and then 200 64-byte frames at the
minimum gap. xgmii_rx sends the same kinds and a lost /T/ at the minimum gap of 5 bytes, with the
/T/ of the ending frame in every lane, so the good frames that follow start in lane 0 and in
lane 4. It adds 300 frames of 64 to 71 bytes at the minimum gap, gaps of 1 to 4 bytes, a /S/ right
after the last byte of a frame whose /T/ was lost, and a /S/ in the cycle after a start, which must
start no frame. Expected frames come from the test's own lane stream. The MAC as it was before
lost 6 of the 468 frames of the minimum-gap phase and merged every frame whose /T/ was lost with
the frame after it. A probe with the drivers' gap set to 5 bytes (XGMII) and 8 bytes (GMII), not
part of ``make test``, passed top_payload_line_rate_64, top_line_rate_64,
top_payload_length_edges and top_payload_xgmii_errors with every frame matched.

The ingress unit test offers 64-byte frames back to back with its neighbours always ready. The
payload ingress took one every 17.7 cycles against 34.1 at the minimum gap, and the bus ingress one
every 128.0 cycles against 311.4. It also runs 300 frames with the start events 12 frames ahead of
the data, which fills the timestamp pairing queue, and an ingress with a 4-entry queue fails it on
its queue assertion. The payload tests
were not yet run in ``make coverage``.

Frame preemption at the port
----------------------------

The MAC merge sublayer is checked at ``mts_port`` by dv/unit/port_mm, which runs a bus and a
payload port side by side. The testbench plays the core on both transmit FIFOs and a link partner
on the receive pins, and it judges both directions with the MAC merge part of the reference model
(dv/model/mts_merge.c), which is written from the Frame preemption section of the interface
specification and checks CRCs with zlib.

On the transmit side the line monitor hands the octets of every mPacket to the model's line check,
which reassembles the frames per stream and reports the preamble length, the SMD, the frame count
(from 0 after a transmit reset), the fragment count, the mCRC or FCS, the size of every non-final
fragment at the addFragSize in force, the 60 octets plus FCS left after every cut, the 12-octet
gap, the verify and respond bodies, and any verify or respond inside a frame. Reassembled frames
must equal the committed frames in commit order, and they are written to tx_bus.pcap and
tx_payload.pcap in the test's output folder. A probe bound into every ``mts_tx_editor`` pairs each
commit event with the frame's commit sequence, and the SFD or SMD-S must come exactly
``TX_EVENT_TO_SFD`` transmit cycles later. An express frame committed while a preemptible frame is
on the line may start no later than ``B`` after the time it takes on an idle line, which the
testbench measures first with preemption off. We allow three transmit cycles on top of ``B`` for
the clock crossings. While the hold is set and preemption is active, no preemptible octet may leave
later than the synchronizer, the commit latency and ``B`` after the hold.

On the receive side the model applies the Receive table to the same mPackets that the link
partner sends, with P_ENABLE as the port sees it, and predicts the frames of each stream with
their status, the start events of each stream, the ``mm_count`` pulses and the respond mPackets
that the port owes for valid verify mPackets.

=============================  ===============================================================
Case                           Stimulus
=============================  ===============================================================
preemption off                 frames of both streams in one commit order, all sent as express
preempted traffic              an express frame at a random octet of a preemptible frame, and
                               one octet after the start of the longest remainder that cannot
                               be cut, at every addFragSize, then mixed traffic
hold and release               a hold set inside a 1,500-octet preemptible frame for 20 us
verify                         answered, ignored for 30 us, a respond after P_ENABLE was
                               cleared, and verification disabled
receive                        cuts at the first, a middle and the last allowed octet at every
                               addFragSize with express frames between fragments, five
                               fragments, and every reassembly error followed by a good frame
transmit reset                 in a continuation, with frames offered during the reset
receive reset                  in a continuation, with a frame in the first cycle after it
=============================  ===============================================================

A single case can be run alone with the plusarg ``+case=NAME`` (express_receive, inactive,
preempt, hold, verify_answered, receive, verify_ignored_late, tx_reset or rx_reset).

The covergroups of the testbench count every SMD and every fragment count in both directions,
every verify state, every reassembly error kind and the three cut position classes at each
addFragSize. The verify time is at least 1 ms, so a run of a few hundred microseconds sees only
the first verify mPacket of each attempt. The retries and the FAILED state are not reached.

Frame preemption at the top level
---------------------------------

In the preemption tests (top_mm_* and top_payload_mm_*) the wire monitor of every port hands each
mPacket to the line check of the MAC merge model, which checks the SMD and fragment count order,
the mCRC and FCS by zlib, the fragment sizes at the addFragSize that MM_STATUS last reported, and
the gap. The reassembled frames go to the scoreboard and the pcap files. Every other test keeps
the release 1.0 monitors, so with P_ENABLE clear nothing changes for them. The link partner of
every port encodes preempted frames, verify and respond mPackets and broken sequences with the
same model, and its receive half predicts what each stream of the port takes in. A frame that
leaves a stream goes to the reference model at its last octet.

The rules below are checked at every port while preemption is on.

==============================  ===================================================================
Rule                            Check
==============================  ===================================================================
stream                          every copy leaves in the stream of its class while preemption is
                                active, and as an express frame while it is not
express blocking                an express frame starts within B (plus three transmit cycles) of
                                the latest of its idle-line latency, the end of the express frame
                                ahead of it with its gap, and the start of the preemptible frame
                                committed ahead of it
hold                            no preemptible octet leaves later than the gate latency, three
                                transmit cycles, ``TX_EVENT_TO_SFD`` and B after a Set-And-Hold-MAC
                                boundary, while the hold of the gate model is set
timestamps                      the timestamp FIFOs are read during the run, every correction
                                equals its two entries, every transmit stamp lies within
                                ``TX_EVENT_TO_SFD`` of its SFD or SMD-S with one spread per port,
                                and the transmit entries come in line order
gates                           only a cut preemptible frame may end after its window, and an
                                uncut preemptible frame ends before the next hold
counters                        MM counters against the line and the receive model
==============================  ===================================================================

The gate check of release 1.0 also fails a copy that waits while its class is open and it would
fit. A class that is preemptible while the hold is set cannot be selected, so when MM_CLASS_PREEMPT
then makes it express, we count the wait of its copies from the later of their arrival and the
class's move. The scoreboard takes the move as the write, or the end on the line of the last
preemptible frame that arrived before the write if that is later, plus the nine cycles in which
the port commits nothing after a change of a class's stream.

Frames start in commit order is seen at the pins through the transmit stamps, which are taken at
the commit. The release 1.0 probe of ``EGRESS_LATENCY_MAX`` is off in these tests, because an
express frame may wait behind the preemptible frame committed ahead of it.

=====================  =========================================================================
Test                   Stimulus
=====================  =========================================================================
mm_verify              verify answered on even ports and ignored on odd ones, a respond for
                       every verify of the partner, frames through both kinds of port; make soak
                       also waits 3.2 ms for FAILED
mm_traffic             express and preemptible frames at line rate from every port, half of the
                       preemptible ones sent cut by the partner, PTP in both streams
mm_block               a preemptible frame of the first fragment and the longest remainder, cut
                       by one express frame and met by a second near the start of the remainder,
                       at every addFragSize (finding 15)
mm_ptp                 PTP preempted, preempting and received preempted, at every addFragSize
                       (finding 16)
mm_hold                a hold in the second half of every cycle with all gates open (finding 17)
mm_flip                class 2 flipped during a hold and in mid-frame (finding 18)
mm_smd                 SMD-S, SMD-C and verify with P_ENABLE clear, broken starts, then PTP in
                       both streams (finding 19)
mm_resets              transmit reset in a continuation, receive reset in a reassembly, core
                       reset under preempted traffic, each with an access in the first cycle.
                       The link partners send nothing after the mPacket on the line at the core
                       reset, and the new traffic starts once every line is idle
=====================  =========================================================================

Measured in mm_traffic (seed 1), express latency from the ingress end to the SFD and the wait of
express frames beyond the earliest start allowed above:

==================  ================================  =====================  =====================
Variant             Throughput against the ideal      Express latency,       Express wait, median
                    schedule with the cut costs       median / 99% / max     / max
==================  ================================  =====================  =====================
bus, 8 ports        1.007 (108 cuts)                  815 / 4,882 / 5,047    254 / 2,648 ns
                                                      ns
payload, 4 ports    0.948 (229 cuts), known failure   331 / 764 / 810 ns     53 / 224 ns
==================  ================================  =====================  =====================

The express latency includes the wait for preemptible frames committed ahead of an express frame,
which frames may do under the commit order rule, and for express frames ahead of it.

Tests of review findings
------------------------

These tests come from readings of the RTL against doc/interface.rst, each written to fail on the
RTL it was read on, and each passes now (doc/design_review.rst gives every finding). The unit tests
reuse their unit's testbench with a parameter that picks the case, in a folder of their own
(gcl_store_init_flip, gcl_store_busy_flip, gate_ctrl_accepted_step, gate_ctrl_first_cycle_step,
frer_match_history, frer_match_timeout, ingress_link_cut, ingress_link_last,
ingress_flush_link_last, ingress_flush_abort, egress_flush_last and the queue_mgr cases). The one
exception is queue_mgr_select_double, whose small bench joins the queue manager to the
transmission selection of port 0, since its fault needs both. Some of them are described below.

queue_mgr_flush_held has a port take a head that entered an empty queue, and its read-back holds
the next enqueue with ``enq_ready`` low. In the next cycle a flush starts and the enqueue is
withdrawn, as admission withdraws every enqueue during a flush. The queues must clear with no
error. The queue manager's enqueue handshake assertion fired until it was disabled during a flush,
as admission's own is.

queue_mgr_select_double has port 0 commit to the only head of class 3, and two bits of that head
word are flipped in the commit cycle, before the take. The take must count one ECC_UNCORRECTED and
ask for a flush. ``head_valid`` used to fall under the commit, which fired the selection's commit
assertion and the queue manager's two order checks. The head now stays valid through its take, and
the order checks skip a head that is uncorrectable at the take.

queue_mgr_flip_after_take takes a head that entered an empty queue and flips its ring word one
cycle after the take, then repeats this with the flip ``NUM_PORTS`` + 2 cycles after the take. The
specification used to make the ring read at the take, so the first flip was expected never to be
seen, and the read-back counted it. The specification now places the read at the read-back, at
most ``NUM_PORTS`` + 1 cycles after the take, so the first flip must count one ECC_CORRECTED and
the second none.

top_flush_at_clear times a CMD.FLUSH write so
that its access cycle is the last cycle of a running flush, in which FLUSH_BUSY still reads 1, and
FLUSH_COUNT must then read 1. A second flush ran until the register block dropped the command
while the flush is active. gate_ctrl_accepted_step steps the time 1 ms past the change time three
cycles into the acceptance of a 64-entry change on a port with an oper list. The gates showed the
old list's gates for 322 cycles before the swap, until the engine waited in its step state for the
end of the acceptance. The register port cannot produce this step, because the ConfigChange write
holds APB until it is accepted.

top_apb_reset holds APB transfers across a core reset on the idle bus variant. A read of ID is cut
in its wait states, and a write of INT_MASK has its setup phase in the last cycle of the reset. Both
must see ``pready`` low until the second cycle after the core reset ends, and then ``pslverr`` with
zero ``prdata``, and INT_MASK must keep its reset value. A write whose setup phase is the first cycle
after the release must take effect without ``pslverr``, and frames must pass afterwards. The csr
unit test runs the same cases on the register block alone, and also an FDB_CMD write that waits for
INIT_DONE when the reset comes and must start no command. Before the fix the read and the write
completed as reads of address 0, without ``pslverr``. The top-level reset sequence of the testbench
now waits for the reset synchronizer before its first access, because the accesses in the first
cycle after a core reset (top_reset_core, top_cover_resets) had their setup phase in the
synchronizer's last cycle and read ID only because address 0 is ID.
