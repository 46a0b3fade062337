# mts switch

The mts switch is a time-triggered Ethernet switch IP for a satellite onboard computer ASIC,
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

- Store-and-forward switching through a shared buffer of 1,024 cells with Hsiao SECDED on every
  64-bit lane, a fixed slot wheel, per-port quotas and reference-counted multicast. The cell
  manager takes one release, free or admit every cycle through a pipelined count update.
- A hashed 4-way FDB of 512 entries with software insert, delete, read and clear, background scrub
  and default masks on a miss.
- Eight traffic classes per port, strict priority, and 802.1Qbv gates: gate control lists held in
  three RAM copies with voted reads and scrubbing, gate engines in TMR with voted outputs, open runs
  precomputed at config change, and a fit rule against the absolute close time.
- 802.1CB generation and vector or match recovery per stream, with the reset timeout, R-TAG insert
  and strip per egress port. The recovery rules were model-checked in Murphi (`make model`).
- A TMR PTP time base and a separate residence clock that is never stepped, receive and transmit
  timestamps, and the exact residence time added to PTP event messages (L2 and UDP/IPv4).
- SECDED on every control RAM, an automatic flush after an uncorrectable error in buffer
  management state, error injection registers, and per-port, per-queue and protection counters.
- An APB3 register block with a pipelined read path and the C header
  [sw/include/mts_regs.h](sw/include/mts_regs.h).

## Running

Debian packages `tshark` and `zlib1g-dev` are needed, and `rumur` for `make model`.
`.ci/run` installs them. [tools/README.rst](tools/README.rst) names the tool that runs each step and
its version.

| command | what it does |
|---|---|
| `make test` | every unit test and top-level test of both variants in the simulator, closing with `N passed, N failed` |
| `make test-NAME` | one test, for example `make test-cell_mgr` or `make test-top_payload_ptp` |
| `make lint` | Verilator `-Wall` and slang on both tops and on every module alone |
| `make elab` | synthesis lint of both tops: no latch, loop, undriven or multiply driven net |
| `make coverage` | line, branch and cover point coverage from Verilator over the same tests, assertions on |
| `make formal` | the SymbiYosys proofs of formal/ |
| `make mutants` | the planted-fault table [dv/mutants.tsv](dv/mutants.tsv) against the unit tests |
| `make model` | the Murphi models of 802.1CB recovery (outside CI) |
| `make synth TOP=mts_switch_bus` | full-size synthesis at the slow corner with the TMR copy check (outside CI) |
| `make pnr`, `make gatesim` | layout of the units of both variants, and the gate-level runs (outside CI) |

Outputs go to `build/`. CI runs `.ci/run`, which calls `make lint`, `make elab`, `make mutants`,
`make formal` and `make coverage` and closes with `make test`. Tests that are known to fail are
listed with their reason in [dv/known_failures.txt](dv/known_failures.txt); they still run but do
not fail `make test` or `make coverage`.

## Results

Each figure below names the make target that measured it. Detail is in
[doc/verification.rst](doc/verification.rst) and [doc/signoff.rst](doc/signoff.rst).

| what | result | target |
|---|---|---|
| unit and top-level tests, both variants | 130 passed, 0 failed, 3 known failures (tx_editor from X and from a random start, top_payload_xgmii_errors) | `make test` |
| bus throughput, 8 GMII ports at once, 64 / 512 / 1518 / 2000-byte frames back to back | 0.9999 / 1.0000 / 0.9999 / 1.0000 of line rate | `make test-top_line_rate_64` (and `_512`, `_1518`, `_2000`) |
| bus latency, SFD in to SFD out, mean / max, same runs | 1,077 / 1,083 ns, 4,720 / 4,729 ns, 12,768 / 12,779 ns, 16,621 / 16,630 ns | the same |
| payload throughput, 4 XGMII ports at once, 64 / 512 / 1518 / 2000-byte frames | 0.9999 / 0.9999 / 1.0000 / 0.9999 of the XGMII line rate with lane 0 starts | `make test-top_payload_line_rate_64` (and `_512`, `_1518`, `_2000`) |
| payload latency, SFD in to SFD out, mean / max, same runs | 331 / 335 ns, 695 / 700 ns, 1,499 / 1,502 ns, 1,886 / 1,891 ns | the same |
| random frame sizes, all ports, bus / payload | 0.9896 / 0.9857 of line rate, 1.0001 / 1.0000 of an ideal store-and-forward schedule | `make test-top_line_rate`, `make test-top_payload_line_rate` |
| 64-byte broadcast from all 4 payload ports | every egress port at 0.9999 to 1.0000 of line rate, every class 7 drop as the model predicts | `make test-top_payload_broadcast` |
| PTP at 10 Gb/s | every correctionField equal to its timestamp FIFO entries, lane 4 starts corrected | `make test-top_payload_ptp`, `make test-top_payload_lanes` |
| line and branch coverage of rtl/, and cover points | 95.7% of lines, 97.4% of branches; 102 of 167 cover point bins hit, the other 65 waived with their reasons | `make coverage` |
| formal proofs: Hsiao, TMR, queue order, cell ownership, CDC order across resets, FRER bypass, lookup latency, admission settlement, egress fit rule | all 9 pass, the bounded ones with their depth in doc/verification.rst | `make formal` |
| planted faults | 30 rows: 23 killed, 6 proved equivalent, 1 waived with its reason | `make mutants` |
| 802.1CB recovery models | both pass: 7.7 M states in 288 s and 0.43 M states in 29 s | `make model` |
| full-size synthesis, slow corner, 1,876 ps | worst setup slack -0.2 ps at one endpoint, 894,702 cells, every TMR copy kept apart | `make synth TOP=mts_switch_bus` |
| | worst setup slack +118.5 ps (met), 577,577 cells, every TMR copy kept apart | `make synth TOP=mts_switch_payload` |
| synthesized full tops from unknown state | both netlists pass their smoke test, control outputs known after every reset | `make gatesim` |
| layout at 533 MHz, WC and BC corners | 20 unit layouts (13 bus, 7 payload) with every net routed, no router DRC violation and no negative slack; 19 routed netlists proved equal to the RTL, and the receive half of the port side; the cell manager's layout does not close | `make pnr` |

## Known issues

Each line is a test that fails, a target that is missed, a check that does not run in CI, a
weakness found in review, or a feature not yet built.

- The full-size bus top misses the 533 MHz clock at the slow corner by 0.16 ps at
  one endpoint, a queue slot reservation from the admission pipeline into the queue levels
  (`make synth TOP=mts_switch_bus`), after two rounds of RTL fixes on the register read path, the
  gate engines and the gate list store. Results move by tens of ps with small RTL changes elsewhere.
- `make pnr` lays the design out unit by unit, so paths between units are timed only by
  `make synth`. The cell manager's layout does not close since its count RAM became eight
  register files (1,428 router DRC violations at 45% utilization, 632 for the payload variant at
  30%). The transmit half of the port side has no equivalence proof (no answer after 3,165 s). The
  payload variant's cell manager, port side, PTP clock, register block and gate list store are not
  laid out, and several bus rows predate the present RTL (see doc/signoff.rst).
- No upset test has run on a routed netlist. The TMR copies are counted in the routed netlists of
  the gate control and the PTP clock, and pass.
- The gate-level run of the routed cell manager is from its design before the release pipeline.
- Known test failures (dv/known_failures.txt): tx_editor, because on XGMII a stripped L2 PTP copy
  after a copy with a bad buffer word commits one cycle after its wire time (a design fault not yet
  fixed); top_payload_xgmii_errors, because RX_BYTES of a frame with an idle character in place of
  a data byte counts only the bytes before it, where the specification counts the frame to its /T/;
  cell_mgr and top_frer_burst, which fail under Verilator in `make coverage` only, the first for a
  cause not yet found and the second at the test's own stimulus alignment check.
- Coverage: the figures come from the runs of `make coverage` on this RTL, made in two parts while
  the testbench was being fixed, and a run of the whole target in one go has not been seen to
  its end here. Of the test plan's cover points, only drops by port and reason,
  admitted classes, RAM errors, TMR corrections and flushes have covergroups. R-TAG sizes, FRER
  outcomes, PTP messages, resets, time steps, config changes and fit refusals have none yet, and
  65 unhit bins (mostly the cross of drop reason and port) are waived with their reasons in
  dv/coverage_waivers.txt.
- Formal: the gate engine progress proof is not written (its properties run as assertions in the
  gate_ctrl unit test). The egress fit rule proof runs at two classes through two commits with a
  fixed configuration and short times, the lookup and admission proofs are bounded (21 and 13
  cycles), the admission proof has no flush, and the cell manager proof uses one port and 16
  cells. On a loaded machine a proof can take 550 s of its 900 s limit (cdc_fifo).
- The frer_messages Murphi model takes 288 s of its 5-minute limit on a loaded machine.
- top_upsets checks FRAME_INFO and DESCRIPTOR corrections against the reads seen at the RAM pins,
  because the specification does not say how often a copy reads them. top_scrub_writes checks the
  stream table's corrections as a range. top_frer_burst checks FRER drops per port pair, so the
  ascending-port order within one admission cycle is not checked at the top level. These three
  review tests and top_frer_quota run on the bus variant only.
- The C model predicts queue drops exactly only while a queue cannot drain.
- XGMII frames that follow an oversize frame after fewer than 8 idle bytes can be lost. The
  specification states no minimum receive gap, and the tests leave 12.
- Bounds derived from the design and never reached in a test: the chain return bound
  `CELL_RETURN_MAX` (longest seen 9 of 29 splice cycles) and the admin list access bound
  `GCL_GRANT_MAX`. How long COPY_BUSY lasts is not bounded in the specification.
- Weakness found by reasoning: the GCL store's read tag pipeline is one unhardened register, so an
  upset there can lose a fetch return, and the engine then waits for it with no time-out.
- An error injected into the LINK RAM shows only at the next read of that word, which for a free
  list word can be long after.
- The statistics counters' 32-bit adds are the register block's worst paths (155.9 ps to spare
  alone, `make synth TOP=mts_csr`).
- The cell manager's release pipeline and the register read path had an independent review of
  their documents (rows 19 to 27 of doc/design_review.rst), not of their RTL.
- mts_switch_core keeps 724 lines of logic, all declarations and named connections of its units.
- Not hardened, as the specification's protection boundary states: statistics counters, the
  close-time adders after the gate engine voters, and the time base's shared step value and
  delayed increment.
- Not built: 802.1CB latent error detection, frame preemption, cyclic queuing, asynchronous
  shaping and the 25 Gb/s trunk variant.
