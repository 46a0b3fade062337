# mts switch

The mts switch is a radiation-tolerant, time-triggered Ethernet switch IP for a satellite onboard
computer ASIC,
written in SystemVerilog for a 533 MHz core clock on ASAP7. It comes in two variants that share
one parameterized core: `mts_switch_bus` with eight GMII ports at 1 Gb/s and
`mts_switch_payload` with four XGMII ports at 10 Gb/s. The specification is
[doc/interface.rst](doc/interface.rst), and [doc/architecture.rst](doc/architecture.rst)
explains the design.

```
 rx_clk[p]          core clk (533 MHz)                                       tx_clk[p]
 +---------+  CDC  +----------+   +-----------+   +-------------+  +--------+  CDC  +--------+  +---------+
 | GMII or |-FIFO->| ingress  |-->| admission |-->| queue mgr   |->| egress |-FIFO->| tx     |->| GMII or |
 | XGMII rx|       | parser   |   | (FRER,    |   | 8 classes   |  | gates, |       | editor |  | XGMII tx|
 +---------+       +----------+   |  resv.)   |   | per port    |  | fit    |       | R-TAG, |  +---------+
      | sof event     |    |      +-----------+   +-------------+  +--------+       | corr.  |
      v               v    v            |                              |  ^        +--------+
 +-----------+   +--------+ +-----------+-----------+   +-----------+  |  |  commit event / stamp
 | PTP clock |   | lookup | | cell mgr  | buffer    |   | gate sched|--+  +--------------------
 | TMR, TS   |   | FDB    | | SECDED    | SECDED    |   | TMR, GCL  |
 +-----------+   +--------+ +-----------+-----------+   +-----------+        APB: mts_csr, irq
```

## Features

This is release 1.0 with frame preemption added. Release 1.0 holds every feature listed here but
the last, and no data corruption or hang is known in it. Frame preemption is built in both variants
and tested at the top level, synthesized at full size and laid out unit by unit, but the rest of
its sign-off (coverage, proofs and planted faults of its units, and the layout of the payload gate
list store) is still to come, so it is not part of a release yet. The known issues below give the sign-off figures
that are missed, the checks not yet run and the parts that the specification leaves unhardened.

- Store-and-forward switching through a shared buffer of 1,024 cells with Hsiao SECDED on every
  64-bit lane, a fixed slot wheel, per-port quotas and reference-counted multicast. The cell
  manager takes one release, free or admit every cycle through a pipelined count update.
- A hashed 4-way FDB of 512 entries with software insert, delete, read and clear, background scrub
  and default masks on a miss.
- Eight traffic classes per port, strict priority, and 802.1Qbv gates: gate control lists held in
  three RAM copies with voted reads, a triplicated read pipeline and writer, and scrubbing, gate
  engines in TMR with voted outputs, open runs precomputed at config change, and a fit rule
  against the absolute close time.
- Queue heads held as SECDED code words and corrected before selection and at the take, with
  their valid flags in TMR, so an upset in a copy waiting behind a closed gate changes nothing.
- 802.1CB generation and vector or match recovery per stream, with the reset timeout, R-TAG insert
  and strip per egress port. The recovery rules were model-checked in Murphi (`make model`).
- A TMR PTP time base and a separate residence clock that is never stepped, receive and transmit
  timestamps, and the exact residence time added to PTP event messages (L2 and UDP/IPv4).
- Receive MACs that take every frame at the minimum gaps of IEEE 802.3 clause 4.4.2 (8 bytes at
  1 Gb/s, 5 bytes at 10 Gb/s), also right after an errored, oversize or truncated frame.
- SECDED on every control RAM, an automatic flush after an uncorrectable error in buffer
  management state, error injection registers, and per-port, per-queue and protection counters.
- An APB3 register block with a pipelined read path and the C header
  [sw/include/mts_regs.h](sw/include/mts_regs.h).
- Frame preemption (IEEE 802.1Qbu and 802.3br): an express and a preemptible stream on every
  port, joined on the line by a MAC merge sublayer with SMD and fragment counts, mCRC, reassembly
  checks, the verify and respond handshake and the clause 30 counters. Frames start in the core's
  commit order across both streams, an express frame cuts a preemptible one at the last octet that
  keeps it on time and waits at most the blocking bound B behind it, and every egress timestamp
  stays exact in both streams. Gate control list entries carry Set-And-Hold-MAC and
  Set-And-Release-MAC, and the fit check projects both streams with B, the cut's cost and the next
  hold time.

## Running

Debian packages `tshark` and `zlib1g-dev` are needed, and `rumur` for `make model`.
`.ci/run` installs them. [tools/README.rst](tools/README.rst) names the tool that runs each step and
its version.

| command | what it does |
|---|---|
| `make test` | every unit test and top-level test of both variants in the simulator, closing with `N passed, N failed` |
| `make test-NAME` | one test, for example `make test-cell_mgr` or `make test-top_upsets` (the bus variant end to end under injected upsets) |
| `make lint` | Verilator `-Wall` and slang on both tops and on every module alone |
| `make elab` | synthesis lint of both tops: no latch, loop, undriven or multiply driven net |
| `make formal` | the SymbiYosys proofs of formal/ |
| `make mutants` | the planted-fault table [dv/mutants.tsv](dv/mutants.tsv) against the unit tests |
| `make coverage` | line, branch and cover point coverage from Verilator over the same tests, assertions on (outside CI) |
| `make mutants-prove` | the equivalence proofs of the table's equivalent rows (outside CI) |
| `make soak` | the whole frame size sweeps of both variants, of which `make test` runs every fourth length (outside CI) |
| `make model` | the Murphi models of 802.1CB recovery (outside CI) |
| `make synth` | full-size synthesis of both tops at the slow corner, failing on negative setup slack, with the TMR copy check (`TOP=mts_switch_bus` for one; outside CI) |
| `make pnr` | layout of the design unit by unit in both variants, then the gate-level runs of the routed cell manager and of both synthesized tops; it fails when any check of any unit misses (outside CI, after `make synth`) |
| `make gatesim` | the gate-level runs with the routed upset sweeps (outside CI) |

Outputs go to `build/`. CI runs `.ci/run`, which installs the Debian packages, runs `make formal`,
`make lint`, `make elab` and `make test` on one job server, then `make mutants`, and ends with a
table of the wall and CPU minutes of each step, the install included. Every other target runs
outside CI. `make coverage` ran in CI up to release 1.0 and has left it, because it builds and runs
every testbench again in Verilator, which took 227 of the 362 CPU minutes of the release's CI run,
while CI has 150 in all. The whole size sweeps of `make soak` had already left it (`make test` runs
every fourth length). Run both by hand before a release and after a change to rtl/ or a testbench.
Tests that are known to fail are listed with their reason in
[dv/known_failures.txt](dv/known_failures.txt); they still run but do not fail `make test` or
`make coverage`.

The full tops are far too large for one layout run (about 1.7 and 1.1 million cells after
synthesis), so `make pnr` lays the design out unit by unit at full size, each unit from the same
config and SDC: the units that the core instantiates, with a port's core side taken as its egress
and its ingress and the gate scheduler as one port's gate control, the gate list store and the
divider, and the port side. Units whose parameters differ between the variants run in both. Only the
core's flush-end flop, its ready AND, the scheduler's OR of each port's copy-back flags and the top's
core reset synchronizer lie outside every unit. They, and every path between units, are timed by
`make synth`. [doc/signoff.rst](doc/signoff.rst) lists the units and their figures.

## Results

Each figure below names the make target that measured it. The tests, proofs and mutants come from a
run of `.ci/run` on a clean clone of commit 94d3e41 with an empty HOME, and the full-size synthesis,
layout and gate-level figures from one run of `make synth` and then `make pnr` on a clean clone of
commit fcc32e9, whose RTL differs from the present one in comments only. The coverage figures come
from commit 39f7b2c. The throughput, latency and bound
figures come from earlier runs of the named tests, which still pass on commit 94d3e41 but whose
figures were not read again, and those of frame preemption from runs during its integration
(commits b07854c to c3bf222). Detail is in [doc/verification.rst](doc/verification.rst) and
[doc/signoff.rst](doc/signoff.rst).

| what | result | target |
|---|---|---|
| unit and top-level tests, both variants | 323 passed, 0 failed, 1 on the known-failures list (commit 94d3e41) | `make test` |
| bus throughput, 8 GMII ports at once, 64 / 512 / 1518 / 2000-byte frames back to back | 0.9999 / 1.0000 / 0.9999 / 1.0000 of line rate | `make test-top_line_rate_64` (and `_512`, `_1518`, `_2000`) |
| bus latency, SFD in to SFD out, mean / max, same runs | 1,077 / 1,083 ns, 4,659 / 4,665 ns, 12,707 / 12,715 ns, 16,561 / 16,568 ns | the same |
| payload throughput, 4 XGMII ports at once, 64 / 512 / 1518 / 2000-byte frames | 1.0000 / 0.9999 / 1.0000 / 0.9999 of the XGMII line rate with lane 0 starts | `make test-top_payload_line_rate_64` (and `_512`, `_1518`, `_2000`) |
| payload latency, SFD in to SFD out, mean / max, same runs | 334 / 337 ns, 693 / 696 ns, 1,499 / 1,502 ns, 1,883 / 1,886 ns | the same |
| random frame sizes, all ports, bus / payload | 0.9871 / 0.9983 of line rate, 0.9999 / 0.9991 of an ideal store-and-forward schedule | `make test-top_line_rate`, `make test-top_payload_line_rate` |
| 64-byte broadcast from all 4 payload ports | every egress port at 0.9999 to 1.0000 of line rate, every class 7 drop as the model predicts | `make test-top_payload_broadcast` |
| bus variant end to end under injected upsets | every RAM and TMR site flipped under traffic, every frame and count as the model predicts | `make test-top_upsets`, `make test-top_upsets_held`, `make test-top_head_upsets` |
| double-bit errors in every protected RAM, and every drop reason at every port, both variants | every frame, drop, counter, interrupt and flush as the model predicts | `make test-top_uncorrectable_chain` (and `_buffer_fdb`, `_stream`, `_count_info`), `make test-top_drop_reasons` |
| frames at the minimum receive gap on every port, both variants | no frame lost or merged, also right after an oversize, runt, errored, bad-FCS or /T/-lost frame | `make test-top_rx_gap`, `make test-top_payload_rx_gap` |
| `EGRESS_LATENCY_MAX`, checked on every copy of every top-level test | worst 445.1 of 512 ns (bus), 213.9 of 256 ns (payload) | `make test-top_rx_gap`, `make test-top_payload_cell_return` |
| PTP at 10 Gb/s | every correctionField equal to its timestamp FIFO entries, lane 4 starts corrected | `make test-top_payload_ptp`, `make test-top_payload_lanes` |
| line and branch coverage of rtl/, and cover points | 95.9% of lines, 98.1% of branches; all 288 cover point bins hit, none waived (commit 39f7b2c, with the list store testbench fix) | `make coverage` |
| formal proofs: Hsiao, TMR, queue order, cell ownership, CDC order across resets, FRER bypass, lookup latency, admission settlement, egress fit rule, gate control progress and voting | all 10 pass, the bounded ones with their depth in doc/verification.rst | `make formal` |
| planted faults (deliberate test bugs, each applied to a copy) | 30 rows: 23 killed, 6 proved equivalent, 1 waived with its reason; no row lies in the frame preemption units yet | `make mutants` |
| CI on the 8-core machine, clean clone of commit 94d3e41, empty HOME, nothing else running | every step passed; 187.6 CPU minutes (install 0.0, formal 25.1, lint 3.8, elab 0.1, test 154.5, mutants 4.1) and 23 min wall, over the budget of 150 CPU minutes | `.ci/run` |
| CI on the 8-core machine, clean clone of commit 99c8da0, empty HOME, one unit layout sharing the machine | every step passed; 108.7 CPU minutes (install 0.0, formal 16.6, lint 2.8, elab 0.1, test 86.1, mutants 3.1) and 14 min wall, against a budget of 150 CPU minutes and about 30 min | `.ci/run` |
| CI on the same machine, clean clone of commit 0d0020c, a full-top synthesis sharing the machine in its first minutes | every step passed; 130.4 CPU minutes (test 94.4) and 18 min wall | `.ci/run` |
| the same CI while layouts and coverage builds loaded the machine (load average 20 to 25) | every step passed, 154.5 CPU minutes and 30 min wall, over the budget | `.ci/run` |
| CI on two cores of the same machine (`taskset -c 0,1`), clean clone of commit d288f01, before frame preemption's tests | 44 min wall and 84.6 CPU minutes; with the 130.4 CPU minutes above, two cores need at least 65 min | `.ci/run` |
| frame preemption at the top level, both variants: verify, mixed traffic, the five findings of the plan's review, holds, class changes, SMD errors and every reset | every test passes, with frames, counters, mCRC, FCS, fragment sizes, gaps, commit order and every correctionField as the model and the specification predict | `make test-top_mm_verify`, `_traffic`, `_block`, `_ptp`, `_hold`, `_flip`, `_smd`, `_resets` (and `top_payload_mm_...`) |
| mixed express and preemptible traffic at line rate, every port | 1.0068 (bus) and 1.0132 (payload) of an ideal schedule of the same traffic that counts each cut's cost | `make test-top_mm_traffic`, `make test-top_payload_mm_traffic` |
| express latency in the mixed traffic, ingress end to SFD, min / median / 90% / 99% / max | bus 550 / 815 / 3,025 / 4,882 / 5,047 ns, payload 270 / 331 / 588 / 764 / 810 ns, on commit b07854c before the early grant of waiting preemptible frames | the same |
| longest express wait behind a preemptible remainder, a = 0 / 1 / 2 / 3 | payload 70 / 122 / 173 / 224 ns against B of 115 / 166 / 218 / 269 ns | `make test-top_payload_mm_block` |
| latest preemptible octet after a Set-And-Hold-MAC boundary | 91 ns bus, 87 ns payload, against MM_HOLD_ADVANCE (1,210 ns and 240 ns at a = 0) | `make test-top_mm_hold`, `make test-top_payload_mm_hold` |
| 802.1CB recovery models | both pass: 7,713,064 states in 92 s and 433,140 states in 8 s, 8 threads at a load average of about 20 (commit 3bead75) | `make model` |
| full-size synthesis, slow corner, 1,876 ps | present RTL (commit fcc32e9): bus 23.8 ps, 1,680,141 cells; payload 2.4 ps, 1,075,316 cells; no failing endpoint, every TMR copy kept apart in both | `make synth` |
| synthesized full tops from unknown state | both netlists of commit fcc32e9 pass their smoke test, every frame as the model predicts, control outputs known after every reset | `make pnr` |
| routed gate control, upset sweep (netlist of commit 9d7d5b4, not repeated on the present one) | all 1,194 state bits of one engine copy flipped over 12 runs, every upset outvoted with one mismatch cycle, gates and close times as the schedule model | `make gatesim` |
| routed PTP clock, upset sweep (netlist of commit 9d7d5b4, not repeated on the present one) | all 606 count bits of the six copies flipped over 6 runs, time, stamps and corrections exact | `make gatesim` |
| layout at 533 MHz, WC and BC corners, port sides at 125 MHz and 156.25 MHz, recovery and removal and the crossing bounds timed | every unit of both variants laid out on the present RTL (commit fcc32e9), 26 runs: every net routed, every register clocked and every endpoint constrained, no router DRC violation, every routed netlist proved equal to its RTL, routed TMR copies kept apart in all 11 runs that hold them, no negative setup or hold slack but -6.7 ps of setup at one output of the payload gate list store, so `make pnr` fails | `make pnr` |

## Known issues

Each line is a test that fails, a target that is missed, a check that does not run in CI, a
weakness found in review, or a feature not yet built.

- Not built: 802.1CB latent error detection, cyclic queuing, asynchronous shaping and the 25 Gb/s
  trunk variant.
- Frame preemption is not signed off. Every unit is laid out on its RTL, both full tops meet the
  clock in synthesis and pass their gate-level smoke tests, but one unit misses its layout (below),
  coverage was not run on it, there is no proof of `mts_mm_tx` or `mts_mm_rx`, and the
  planted-fault table holds no row in its units, because the table's 30 rows were all drawn before
  they landed.
- Frame preemption, by specification: the payload variant's `PRE_RELEASE_EXTRA` (256 ns) is set
  from a top-level measurement with 34 ns of margin, not from a worst case worked out from the
  design. A class changes stream only when every frame of its old
  stream at the change has ended, of whatever class, so a held preemptible frame of another class
  delays the change until the release. The receive timestamp FIFO takes its entries in the order
  the frames are settled, not captured, so a preempting express frame's entry goes ahead of the
  preemptible frame it interrupted. A change of MM_CTRL made after a preemptible frame is committed
  but before it starts can leave an express frame committed behind it waiting longer than
  projected, because the worse-setting rule covers only frames committed after the change. An
  express frame's latency is dominated by the commit order: the preemptible reader commits its
  next frame as soon as the one before has been read, and an express frame that comes later waits
  for that frame to start and then up to B.
- Frame preemption, tests: the verify FAILED state is checked at the top level only in `make soak`
  (its 3.2 ms wait), releaseAdvance is checked for continuations only, and the top-level tests do
  not run under Verilator, whose coverage run has not been repeated on this RTL.
- Both full-size tops meet the 533 MHz clock at the slow corner with little margin (`make synth`,
  bus 23.8 ps, payload 2.4 ps). Synthesis stops improving a path once it meets the period, so
  many paths end just above it, and a change in one unit tips paths in others. In trials on the
  gate list store alone, a flop at its TMR event output left the payload top at -0.7 ps, and the
  shallower writer compare below left it at -18.0 ps and the bus top at -47.1 ps, on paths in
  gate engines, an egress selection, an ingress word buffer and the cell manager. A setup margin
  of 50 ps kept free during synthesis still left the payload top at -19.5 ps. Any RTL change
  therefore needs both runs again.
- `make pnr` fails. The payload variant's gate list store misses setup at WC by 6.7 ps after
  layout, at its output `evt_tmr_correct`, against the 30% of the period that the SDC leaves a
  unit's outputs. The path runs from a writer copy's state through its voter and its 6,721-bit
  compare of state and vote. Comparing the three writer copies directly in the store, which is
  exactly equivalent (proved, and read against the specification), closes that unit with 72.0 ps
  at WC (bus 17.9 ps) and every proof and TMR check, but was not kept, because both full-top
  syntheses then miss the clock (above). Every other unit of both variants passes, and in the full
  top that output reaches register block flops through one OR within the period.
- `make pnr` lays the design out unit by unit, so paths between units are timed only by
  `make synth`. The payload cell manager closes only with V4 obstructed over its count RAM
  register files, and the bus cell manager only without it (190 violations and shorts with it,
  where the macro placer leaves 2.2 um channels), so the two variants take different settings.
- The routed gate control of the present RTL has had no gate-level run, neither the upset cases
  of its unit test nor the upset sweep.
- The constraints bound the paths from FIFO storage toward every port clock, its own write clock
  included, so the loop from a storage word back to itself through its load mux is checked against
  the port period rather than the write clock's period. That loop is one mux deep, far inside
  either bound, but the bound is wider than its reason.
- CI misses its budget of 150 CPU minutes: commit 94d3e41 took 187.6 with nothing else on the
  machine, 154.5 of them in `make test`, of which the 15 test runs added with the transmit editor's
  mends take 10. Two cores need at least 94 minutes of wall time at that figure.
- CI's CPU time varies between runs on the same machine. Commit 99c8da0 took 108.7 CPU minutes,
  but commit d0c83f9, of nearly the same tests, took 218.4, over the budget of 150, although its
  slowest tests and every other step cost about the same as on earlier commits when measured
  alone. Its mutant step, which does the same work on every commit, also took 52% more CPU in that
  run, so we take it for a machine effect, which has not been explained. Two cores need at least
  54 minutes at the lower figure.
- Coverage (`make coverage`) no longer runs in CI, which cannot afford it: it took 227 of the 362
  CPU minutes of the release's CI run, and CI has 150. It has to be run by hand, so a change can
  lower coverage or miss a cover point unseen until the next such run; the figures above come
  from commit 39f7b2c, before frame preemption. A run on commit 72c9f5c was stopped unfinished
  after an hour: Verilator refused the six mm_rx testbenches (an empty queue literal), and
  egress_streams failed under Verilator on its commit order check while it passes in the simulator,
  which is not yet explained. gate_ctrl_extended_edges failed there too, as it then did in the
  simulator. The whole size sweeps (`make soak`) also run by hand only.
- The CI rework moved the coverage rules into dv/coverage.mk and the mutant draw into
  scripts/mutant_draw.py, so the Makefile (521 lines, 627 before) and scripts/mutants.py (227
  lines, 495 before) are shorter, but the scripts as a whole are not.
- Not hardened, as the specification's protection boundary states: configuration and status
  registers, counters, timestamp FIFOs, clock-crossing FIFOs, the MACs and the control flops of the
  ingress, lookup, admission, egress and FRER pipelines. Also single: the queue manager's ring
  pointers and counts and its read-back flops (one upset there can send a copy twice, lose one, or
  turn a clean take into a flush), the cell manager's flush walk address and drain counter, the
  list store's round-robin pointer, scrub address, injection flags and owed TMR_GCL count, the
  close-time adders, the GATE_ENABLE flops and the MAC hold flop after the gate engine voters, and
  the time base's shared step value and delayed increment. The gate engines have no fetch time-out, which matters only for two upsets in
  one cycle.
- Formal: the gate_ctrl proof is bounded (progress 58 cycles, follow 36 cycles) with a 64 ns
  change margin and a 32 ns minimum interval, and its depth holds no whole resync, so the resync
  bound is checked at full size by simulation only. The egress fit rule proof runs at two classes
  through two commits with a fixed configuration and short times, the lookup and admission proofs
  are bounded (21 and 13 cycles), the admission proof has no flush, and the cell manager proof uses
  one port and 16 cells. On a loaded machine the FRER proof took 2,309 s and the queue proof
  1,536 s, so every proof gets 3,000 s.
- The time steps of a config change (during its acceptance, or in its first pending cycles) are
  tested in the gate_ctrl unit test and proof only, because at the top level a step is itself a
  register write. After a step during the acceptance, `RESYNC_CYCLES` counts from the swap, or from
  the end of the acceptance when the step stays before the change time.
- A base time more than 2^63 ns after T0 counts as in the past, as the specification states. The
  resync place after a time step is taken from a 64-bit signed difference, so a step more than
  2^63 ns from the oper list's start finds a wrong place.
- Model and tests: top_upsets checks blind flips under traffic against the reads seen at the RAM
  pins, because the testbench cannot tell which frame owns such a word. top_scrub_writes checks the
  stream table's corrections as a range. top_frer_burst checks FRER drops per port pair, so the
  ascending-port order within one admission cycle is not checked at the top level. The C model
  predicts queue drops exactly only while a queue cannot drain. The uncorrectable error tests wait
  2 us after the frame before for its admission writes, which the specification does not bound.
  Receive gaps below the minimum are tested in the MAC unit tests only.
- XGMII fragments of at most 3 bytes back to back at the minimum receive gap arrive faster than the
  ingress takes them, so a long run of them fills the receive FIFO, which then cuts frames as the
  specification states.
- Bounds never reached in a test: `CELL_RETURN_MAX` (longest 11 of 64 cycles bus, 10 payload,
  `make test-top_cell_return`), `GCL_GRANT_MAX` (longest 19 of 83 cycles) and `COPY_BUSY_MAX`
  (longest 4,007 of 15,418 cycles), both `make test-gcl_store`.
- The frer_messages Murphi model took 288 s of its 5-minute limit once at a load average of about
  45 (92 s at about 20), so `make model` can time out on a busier machine. The models leave out
  the parts listed in doc/frer_recovery.rst, among them a match stream's stored history and
  configuration changes of a running stream.
- By specification, a STREAM_CMD WRITE that turns MATCH off or lengthens HISTORY_LENGTH keeps the
  stream's history, so a late copy of a number passed before can pass again, and a stale history
  bit can discard a number that was never passed (`make test-top_repair_forwarding` checks both
  outcomes). A RESET after the WRITE avoids both, but the specification does not require it.
- Weaknesses of the repairs after frame preemption, found in their readings and not mended: an
  INJ_ECC DESCRIPTOR injection armed before a flush can land on a ring word written during the
  flush, which the clear drops unread, so ARM clears and nothing is counted. The CDC FIFO proof
  reaches the transmit FIFO's mark flag only in the last 15 of its 60 steps. `STREAM_CMD_WINDOW` and
  `SETTLE_SKEW` are worked out for express frames of at least 64 bytes, and the bus figures add the
  worst case of every part, which no run reached (the closest came within 2 ns). The specification
  leaves the order of a preemptible frame against other ports free. The constraints tell the payload
  port side by its MAC cells' names and bound FIFO storage by the name `storage`. Synthesis warns
  that the reset of the CDC FIFO's `rd_ack`, the AND of two synchronized resets, can pulse; the
  pulse can only release the flop between clock edges, when its input is 0, so we left it.
- Weaknesses of the gate engine's checks, found in their readings and not mended. The boundary
  check cannot tell the increment, so at the reset increment it allows the later late entries
  that the specification rules out there, which only the testbench checks, and it sets no upper
  limit on the wait at the end of the cut entry. In the suite no entry after the entry after the
  cut is ever late, so the chain rule of Config change is checked only at its end, and
  gate_ctrl_withdrawn_fetch meets a waiting fetch with no cancel in the cut entry. After a swap
  the engine may raise its next fetch request up to about 6 cycles late, which at 3.2 ns a cycle
  with a busy store might show a boundary about 2 cycles late, which the specification does not
  allow. That was found by reading and not confirmed by a run. A cancel after the cycle end of an extended cycle starts a resync with
  search fetches, but the texts of `GCL_GRANT_MAX` and `COPY_BUSY_MAX` name only time steps as
  adding resync time.
- Weaknesses of the egress selection, found in the readings of its last mends. When a flush of the
  port starts, or the core stops being ready, in the cycle in which a class's stream changes with
  preemption active, the selection waits eight cycles instead of nine and can choose on a projection
  that has not settled (doc/design_review.rst, row 131, not mended). A restart followed in the next
  cycle by a flush or a core not ready, with preemption not active, reloads the count with seven, so
  a choice can come one cycle before the nine quiet cycles of the restart end. Its fit assertion
  reads the live PORT_GUARD, so a guard write during traffic could set it off falsely. Writes of
  PORT_GUARD and changes of the next hold time in the cycle of a change of stream were not worked
  through, and no test sends a flush in that cycle.
- Tests of the repairs: the flush tests sweep a window of flush offsets, not every offset, and
  top_repair_flush checks its counts per case, not against the model. tshark reads every L2 PTP
  header as version 2, so only the model comparison checks versionPTP there. A zero-delay
  simulation shows no pulse on the MAC hold before its register, so gate_ctrl_enable_close checks
  the cycle of the registered hold. The C gate model counts hold times by the plain cycle time in
  an extended cycle, and no run of port_mm produces a flush-cut preemptible copy that stops at a
  cut in its zero bytes, whose acceptance rule is therefore not exercised.
- Flush cuts: the specification does not say from which cycle a copy whose first buffer word has
  been read counts as started into the transmit path. `make test-top_payload_flush_cut_start`
  takes the read at the RAM pins, and the payload design drops such a copy, with nothing on the
  line, when the flush starts 4 cycles after that read, so the test fails and is on the
  known-failures list. The flush-cut tests aim the flush at a count of words read through the RAM
  pins, with a margin of 3 cycles, and cannot see the rule that the line stays idle for the rest of
  the whole copy's wire time, because the next copy comes from a frame received after the flush.
  A copy that its source ends early, a metadata word in place of a stored word, is filled with zero
  bytes to its whole length, which the specification does not describe.
- The preemptible back-to-back runs (`make test-top_spacing_preemptible`, and its payload run)
  accept any start up to `PRE_RELEASE_EXTRA` late, so a late start where no release wait can arise
  passes them.
- An error injected into the LINK RAM shows only at the next read of that word, which for a free
  list word can be long after.
- Every RTL change of this release was read against the specification by an engineer who did not
  write it (doc/design_review.rst, rows 28 to 61), except the last two fixes, which came from the
  last reading: a time step in the first cycle of a config change, and a flush-cut frame that ends
  in an abort word. Found by reading, with no test: the egress check that a committed copy has a
  valid head no longer sees a head that was already uncorrectable when chosen, and for a head that
  entered an empty queue the flush from an uncorrectable ring word comes at the read-back, up to
  `NUM_PORTS` + 1 cycles after the take, which may be too late to cut a short copy. The RTL changes
  made after release 1.0, frame preemption included, were each read by an engineer who did not
  write them (doc/design_review.rst, rows 62 to 95), and every fault found has its test, except the
  last change of the fit rule (row 94, an express frame committed during a hold counted like a
  cut), which follows the last reading's own proposal and was not read again. The repairs after
  frame preemption and every mend that their readings caused were read in the same way (rows 96 to
  124), and every fault found there has its test but rows 108, 120 and 124, which the specification
  now states and no test sends, and the delay of row 122's close times by a fetch return, which
  rests on reading. Rows 125 to 131 come from the latest repairs and their readings. Every fault
  there has its test but row 130, a bound that no test reaches, and row 131, which is not
  mended, and the chain of late entries of row 128 is reached only by a run outside the suite. The
  transmit editor's mends of flush-cut copies and back-to-back starts were read in the same way
  (rows 135 to 140), and every fault found there has its test.
- Coverage counts the cover points of dv/top/mts_tb_cover.sv from the counter block's event
  inputs, not from the top's pins and registers, and the FRER outcome points from the stream
  counters, so they show that each outcome happened, not each event. The coverage figures come
  from a `make coverage` run on commit 39f7b2c, before the last fixes of the ingress, the gate
  engine and the list store testbench, whose runs were repeated alone.
- mts_switch_core holds only declarations and named connections of its units, and is long for it.
