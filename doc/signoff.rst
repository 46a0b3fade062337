Physical sign-off
=================

The bus top synthesizes to about 870,000 cells, far more than one run of the router takes in
reasonable time, so we lay the design out unit by unit. Each unit is synthesized alone at its
default parameters, which are those of the bus variant, with the core constraints
(``syn/mts_core.sdc``). The stock OpenROAD flow then places and routes it on ASAP7 from one config,
``pnr/config.mk``, which takes the unit's name and netlist. Every unit is timed at 533 MHz (1,876 ps)
with extracted wires at the slow corner (WC, SS cells) and the fast corner (BC, FF cells). The SDC
gives every input and output its own minimum and maximum delay, so hold is checked at the ports as
well as between registers. Finally the routed netlist is proved equal to the unit's RTL.

The units are the ones the core instantiates, plus the port side and three parts of the gate
scheduler (one port's gate control, the gate list store and the shared divider), because the whole
scheduler holds eight gate controls of about 49,000 cells each. Together they hold every RAM macro
of the bus variant: the buffer's eight 2048x39 macros, the queue ring, the cell manager's link, frame
information and reference count RAMs, the FDB, the gate lists and the FRER stream table.

Paths between units are timed only against the port delays of the SDC, which give each side 30% of
the period. The full-size top is synthesized and timed by ``make synth TOP=mts_switch_bus``, which
is where paths that cross units are found and fixed.

Running it
----------

``make pnr`` runs the units listed in ``PNR_UNITS`` and prints the table below to
``build/pnr/summary.txt``. A single unit runs with ``make pnr PNR_UNITS=mts_lookup``, for example.
``make gatesim`` runs the gate-level check described further down. Both run outside CI. A large unit
takes 10 to 25 minutes on a loaded 8-core machine, and the equivalence proof takes up to another 20.

A unit passes when all of these hold:

- every signal net with two or more pins is routed,
- the router's final DRC report is empty,
- setup and hold slack are zero or more at both corners, on the extracted wires,
- the equivalence checker proves the routed netlist equal to the RTL, starting both from reset.

Nothing is relaxed to get there. The config adds a 10 ps hold margin during repair, and the core is
square at 45% utilization unless a tall macro or the pin count needs a larger one
(``pnr/utilization.awk``). The queue manager's 2048x39 RAM is 167 um tall, for example, so its core
is 187 um wide at 16% utilization.

Results
-------

All slacks are in ps, as WNS/TNS. The cell count is taken after layout, so it includes clock tree,
repair and hold buffers but no fill or tap cells. The area counts standard cells and macros. The run
time is wall time in seconds for synthesis and layout, then for the equivalence proof, and was
measured while other jobs kept the machine fully loaded.

====================  ======  ==========  ========  =======  ========  =======  ===  ======  ===========  ==========  ============
Unit                  Cells   Area (um2)  Setup WC  Hold WC  Setup BC  Hold BC  DRC  Routed  Equivalence  Time (s)    Target
====================  ======  ==========  ========  =======  ========  =======  ===  ======  ===========  ==========  ============
``mts_buffer``        3,658   27,492      496 / 0   63 / 0   651 / 0   17 / 0   0    all     proved       192 + 12    ``make pnr``
``mts_cell_mgr``      9,447   9,888       98 / 0    67 / 0   434 / 0   21 / 0   0    all     proved       211 + 19    ``make pnr``
``mts_queue_mgr``     18,840  5,953       403 / 0   57 / 0   941 / 0   18 / 0   0    all     proved       757 + 29    ``make pnr``
``mts_egress``        13,030  1,846       473 / 0   28 / 0   911 / 0   22 / 0   0    all     proved       440 + 13    ``make pnr``
``mts_ptp_clock``     95,572  12,675      140 / 0   49 / 0   442 / 0   18 / 0   0    all     proved       981 + 255   ``make pnr``
``mts_frer``          52,858  8,270       602 / 0   52 / 0   693 / 0   17 / 0   0    all     proved       1583 + 66   ``make pnr``
``mts_lookup``        48,961  9,719       304 / 0   58 / 0   536 / 0   21 / 0   0    all     proved       830 + 184   ``make pnr``
``mts_gate_ctrl``     49,321  7,111       164 / 0   43 / 0   508 / 0   18 / 0   0    all     proved       897 + 73    ``make pnr``
``mts_ingress``       7,361   1,065       643 / 0   21 / 0   698 / 0   27 / 0   0    all     proved       393 + 12    ``make pnr``
``mts_csr``           61,362  9,236       240 / 0   51 / 0   508 / 0   32 / 0   0    all     proved       1596 + 101  ``make pnr``
``mts_admission``     11,248  1,532       396 / 0   32 / 0   577 / 0   21 / 0   0    all     proved       641 + 26    ``make pnr``
``mts_port``          20,506  3,004       589 / 0   50 / 0   947 / 0   28 / 0   0    all     open         870 + open  ``make pnr``
``mts_gcl_store``     38,388  38,738      176 / 0   61 / 0   496 / 0   15 / 0   0    all     proved       1526 + 24   ``make pnr``
``mts_gate_divider``  3,961   483         127 / 0   32 / 0   460 / 0   40 / 0   0    all     proved       619 + 20    ``make pnr``
====================  ======  ==========  ========  =======  ========  =======  ===  ======  ===========  ==========  ============

The rows come from several runs of ``make pnr``, each on the RTL of its time, so a unit that has
changed since needs its row measured again. The first runs proved the buffer, cell manager, PTP
clock, lookup, gate control, ingress, queue manager, admission and divider from any power-up state.
The check has named the reset since, because the FRER unit's proof found no relation between the
registers without it.

Full-size synthesis
-------------------

``make synth TOP=mts_switch_bus`` and ``make synth TOP=mts_switch_payload`` synthesize the whole
top at the slow corner with the same constraints and time it on the estimated wires of synthesis.
The run then counts the registers of every TMR copy module in the netlist and fails unless each
group is three copies of equal size. Slacks are in ps, as WNS/TNS, and the cell count is that of
the synthesized netlist.

=======================  =======  ==========  ==================  ========================  ======================================
Top                      Cells    Area (um2)  Setup (WNS / TNS)   TMR copy check            Target
=======================  =======  ==========  ==================  ========================  ======================================
``mts_switch_bus``       898,035  215,561     -285.3 / -950,817   passed, 24 engine copies  ``make synth TOP=mts_switch_bus``
``mts_switch_payload``   574,935  174,867     -43.2 / -250.4      passed, 12 engine copies  ``make synth TOP=mts_switch_payload``
=======================  =======  ==========  ==================  ========================  ======================================

Neither top meets the 1,876 ps period yet, and the rows come from different states of the RTL.

The bus row was measured while each gate engine copy still loaded its fetch register under an
enable. Synthesis buffered that enable so poorly that its fan-out to every bit of three copies set
the worst path, from the GCL store's read tag register to ``fetch_word`` of the engine copies. The
register now loads in every cycle, and the bus top has not been synthesized since. The bus run
before it, on RTL that still had the engine's old sequential time add, gave -43.2 / -3,254 on
905,983 cells, and its only failing paths were that add and the GCL store's correction check.
Both are reworked since.

The payload row is the RTL with the unconditional fetch register. Its worst path runs from one
port's gate engine state through its search request, the store's round-robin fetch arbiter and
another port's grant into that engine's next state (-43.2). The engine's search candidate has
been registered since, so the request now leaves straight from the state, but that change has
not been through full-size synthesis. The other failing path of the run is in the ingress
(receive FIFO pointer to ``word_buffer``, -3.9).

Gate-level run
--------------

``make gatesim`` takes the routed netlist of the cell manager and runs the unit's own testbench on
it, with the ASAP7 cell models and timing checks off. A thin wrapper (``dv/gate/mts_cell_mgr.sv``)
gives the netlist the RTL's port list, and every register starts unknown. The run passes when the
test passes and every control output (handshakes, counters, events and ``init_done``) is known at
every clock edge after each reset is released.

=================  ====================================  ======  =================  ========  =================
Netlist            Test                                  Result  Cycles checked     Time (s)  Target
=================  ====================================  ======  =================  ========  =================
``mts_cell_mgr``   ``tb_cell_mgr``, seed 1, two resets   passed  91,978             7         ``make gatesim``
=================  ====================================  ======  =================  ========  =================

The test admits 1,572 frames, denies 1,592 allocations for quota or a full buffer and runs three
flushes, and its second reset comes in the middle of traffic.

Misses and limits
-----------------

One unit misses a criterion:

- ``mts_port``: its layout meets every figure, but the equivalence proof of its routed netlist,
  which has two clock domains and the receive and transmit FIFOs between them, had found no answer
  after 2,340 s of its 3,600 s budget. The row stays open until a run of ``make pnr`` ends with a
  proof.

Every other unit meets all four criteria. What the table does not cover:

- The gate scheduler is laid out as its parts, with one gate control standing for all eight.
- Paths between units are in no row. They are timed by ``make synth`` on the full top.
- The payload variant's units (four 64-bit buffer lanes, XGMII ports) are not laid out.
- The DRC figure is the router's own check. The flow has no sign-off DRC deck for ASAP7.
- The gate-level run is zero delay and covers one unit, so it shows reset and function, not
  timing.
