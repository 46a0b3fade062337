Physical sign-off
=================

The bus top synthesizes to about 870,000 cells, far more than one run of the router takes in
reasonable time, so we lay the design out unit by unit. Each unit is synthesized alone at its
default parameters, which are those of the bus variant, with the core constraints
(``syn/mts_core.sdc``). The stock OpenROAD flow then places and routes it on ASAP7 from one config,
``pnr/config.mk``, which takes the unit's name and netlist. Every unit is timed at 533 MHz (1,876 ps)
with extracted wires at the slow corner (WC, SS cells) and the fast corner (BC, FF cells), and the
port side also at its port clocks, 8,000 ps for GMII (125 MHz) and 6,400 ps for XGMII
(156.25 MHz). The SDC gives every input and output its own minimum and maximum delay, so hold is
checked at the ports as well as between registers. Finally the routed netlist is proved equal to
the unit's RTL.

The units are the ones the core instantiates, with two of them taken apart: a port's core side
(``mts_core_port``) is laid out as its egress and its ingress (``mts_ingress_port``, with both
ingress contexts), and the gate scheduler as one port's gate control, the gate list store and the
shared divider, because the whole scheduler holds eight gate controls of about 70,000 cells each.
The port side (``mts_port``) is a unit of its own. Every gate control is the same module with the
same parameters, so one layout stands for all of them, and the units whose parameters differ
between the variants are laid out in both. Together the units hold every register and RAM macro of
the design except the core's flush-end flop and the top's core reset synchronizer, which are timed
by ``make synth`` only, as are the core's ready AND and the scheduler's OR of each port's copy-back
flags. The RAM macros include the buffer's 2048x39 macros, the queue ring, the
cell manager's link, frame information and reference count RAMs, the FDB, the gate lists and the
FRER stream table.

Paths between units are timed only against the port delays of the SDC, which give each side 30% of
the period. Both full-size tops are synthesized and timed by ``make synth``, which is where paths
that cross units are found and fixed. It fails on negative setup slack.

Constraints
-----------

One SDC serves the two tops and every unit laid out alone, so it finds the clocks, the variant and
the line pins from the ports and cells of whatever design it is read with.

The port side (``mts_port``) has the same line pins in both variants (``phy_rxd`` and ``phy_txd`` of
64 bits, ``phy_rxc`` and ``phy_txc`` of 8), and an SDC cannot read its ``XGMII`` parameter. We take
the payload variant from the XGMII MACs that the parameter generates (the cells under
``gen_xgmii_rx`` and ``gen_xgmii_tx``), and in the tops from their ``xgmii_*`` pins. Synthesis and
layout stop with an error if the ``phy_*`` pins lead to neither MAC, because a renamed block would
otherwise give the payload port side the GMII period. The line pins are timed against their own port
clock, the receive pins against ``rx_clk`` and the transmit pins against ``tx_clk``:

=======  =======================  =======================  ======================
Variant  Port clock               Receive input (max/min)  Transmit output (max/min)
=======  =======================  =======================  ======================
bus      8,000 ps (GMII)          6,000 / 0 ps             2,000 / 0 ps
payload  6,400 ps (XGMII)         2,560 / 320 ps           2,560 / 0 ps
=======  =======================  =======================  ======================

A reset input that feeds a reset synchronizer is asserted asynchronously and released on the
synchronizer's clock, so only its path into the synchronizer is a false path. These inputs are
``rst_n`` of the tops and ``rx_rst_n`` and ``tx_rst_n`` of the tops and the port side. In a unit
laid out alone, ``rst_n`` is the core reset that the top has already released on ``clk``, so it is
timed like data, and recovery and removal are checked at every register's reset pin. In the routed
payload queue manager, for example, ``rst_n`` reaches 1,213 reset pins with at least 1,039 ps of
recovery slack at WC and 96 ps of removal slack at BC, after the repair had put hold buffers into
the reset tree.

The clocks are asynchronous, but every crossing has a bound. A path between two clocks starts at a
FIFO storage word, a gray pointer, a link flag, an event toggle or a held payload, and it must reach
its first flop in the other domain within the shorter of the two periods, without clock latency
(``set_max_delay -ignore_clock_latency``). The bits of a gray pointer then differ by less than a
cycle of either side, so the other side reads the old or the new pointer, and a pointer that a
reset clears arrives at least a destination cycle after its link flag, as the CDC FIFO needs. A
FIFO word is read only after the pointer that announces it has passed its synchronizer, so from
the storage into a port clock the bound is the destination period. Hold and removal between clocks
are not timed, because a synchronizer takes an arrival at any time.

==================  ==================  ====================================  ======================
From                To                  Paths                                 Bound
==================  ==================  ====================================  ======================
``clk``             port clock          pointers, flags, toggles, payloads,   1,876 ps
                                        enable and hold synchronizers
FIFO storage        port clock          transmit FIFO words                   port period
port clock          ``clk``             all                                   1,876 ps
``rx_clk``          ``tx_clk``          MAC merge verify and respond events   port period
==================  ==================  ====================================  ======================

Running it
----------

``make pnr`` runs the units listed in ``PNR_UNITS``, after ``make synth``, and prints the table
below to ``build/pnr/summary.txt``. ``make pnr PNR_UNITS=mts_lookup`` runs one unit, for example,
together with the gate-level checks, and a unit alone runs by its own targets,
``make build/pnr/mts_lookup/equiv.txt`` (and ``build/pnr/UNIT/tmr.txt`` for a unit with TMR
copies). ``make pnr`` also runs the gate-level checks
of the routed cell manager and of both synthesized full tops (see Gate-level runs below), and reads
the full tops' netlists from ``make synth``, which it starts for a top whose netlist is missing.
``make gatesim`` runs the gate-level checks alone, with the upset runs. Both run outside CI.

A unit passes when all of these hold:

- every signal net with two or more pins is routed,
- the router's final DRC report is empty,
- every register has a clock and every endpoint a constraint, so that no path goes untimed,
- setup and hold slack are zero or more at both corners, on the extracted wires,
- the equivalence checker proves the routed netlist equal to the RTL, starting both from reset,
- for a unit with TMR copies, the routed netlist keeps every copy apart (``tmr.txt``).

``make pnr`` fails when any unit or gate-level check misses, and every unit still runs.

Nothing is relaxed to get there. The config adds a 10 ps hold margin during repair, and the core is
square at 45% utilization unless a tall macro or the pin count needs a larger one
(``pnr/utilization.awk``). The queue manager's 2048x39 RAM is 167 um tall, for example, so its core
is 187 um wide at 21% utilization.

Results
-------

All slacks are in ps, as WNS/TNS. The cell count is taken after layout, so it includes clock tree,
repair and hold buffers but no fill or tap cells. The area counts standard cells and macros. The run
time is wall time in seconds for synthesis and layout, then for the equivalence proof, with two
units laid out at once on four cores each.

Bus variant
~~~~~~~~~~~

====================  =======  ==========  ========  =======  ========  =======  ===  ======  ===========  ======  =========
Unit                  Cells    Area (um2)  Setup WC  Hold WC  Setup BC  Hold BC  DRC  Routed  Equivalence  TMR     Time (s)
====================  =======  ==========  ========  =======  ========  =======  ===  ======  ===========  ======  =========
``mts_buffer``        3,346    27,464      538 / 0   59 / 0   657 / 0   20 / 0   0    all     proved       -       129 + 3
``mts_cell_mgr``      16,717   11,624      149 / 0   38 / 0   466 / 0   20 / 0   0    all     proved       passed  235 + 4
``mts_queue_mgr``     37,690   8,044       260 / 0   58 / 0   513 / 0   9 / 0    0    all     proved       passed  409 + 14
``mts_egress``        24,862   3,488       459 / 0   42 / 0   911 / 0   20 / 0   0    all     proved       passed  301 + 6
``mts_ptp_clock``     127,021  17,323      70 / 0    40 / 0   408 / 0   12 / 0   0    all     proved       passed  701 + 27
``mts_frer``          53,815   8,408       631 / 0   52 / 0   696 / 0   21 / 0   0    all     proved       -       447 + 14
``mts_lookup``        47,625   9,664       340 / 0   51 / 0   547 / 0   20 / 0   0    all     proved       -       327 + 14
``mts_gate_ctrl``     69,955   9,644       105 / 0   40 / 0   555 / 0   14 / 0   0    all     proved       passed  366 + 23
``mts_ingress_port``  25,150   3,752       463 / 0   43 / 0   632 / 0   20 / 0   0    all     proved       -       179 + 8
``mts_csr``           83,818   11,629      156 / 0   68 / 0   452 / 0   32 / 0   0    all     proved       -       384 + 24
``mts_admission``     18,444   2,528       402 / 0   47 / 0   584 / 0   28 / 0   0    all     proved       -       156 + 8
``mts_port``          62,768   8,891       418 / 0   45 / 0   856 / 0   29 / 0   0    all     proved       -       396 + 29
``mts_gcl_store``     195,869  59,365      33 / 0    89 / 0   428 / 0   38 / 0   0    all     proved       passed  806 + 309
``mts_gate_divider``  4,718    582         739 / 0   52 / 0   1034 / 0  38 / 0   0    all     proved       -       70 + 4
====================  =======  ==========  ========  =======  ========  =======  ===  ======  ===========  ======  =========

Every row of both tables comes from one run of ``make synth`` and then ``make -j2 PNR_CORES=4 pnr``
on a clean clone of commit fcc32e9, which also counted the routed TMR copies of every unit that
holds them (TMR column). Recovery and removal are timed at every reset pin. In the bus gate list
store the worst check at WC is the recovery of ``rst_n`` at a writer flop, at the end of a long
buffer chain.

The ingress reads its stamp queue (``stamp_queue``), which has 12 entries (``RxStampDepth``)
behind a 4-bit index, through a view padded with zeros to 16 entries (``stamp_view``), as the port
side does (see Port side equivalence below). A read past the last entry would give x in the
reference, and under the strict rule for unknown values the proof would then have to show that the
index never passes 11.

Since its release path became a pipeline, the cell manager's count RAM is eight 128x64 register
files. Each register file has a signal pin on every third M4 track along one edge, and its own M4
power straps end 48 nm inside that edge, level with about a third of the pins. The macro placer
puts a macro at any x, and where an M5 track fell a few nm inside a pin edge the router dropped the
pin vias on that track. Their M4 enclosures then came too close to the strap ends. This left 1,428
violations in the bus variant and 918 in the payload variant, nearly all within 0.6 um of a
register file's pin edge. The register files that happened to have a track on or just outside the
edge had few violations or none.

The cell manager therefore has layout settings of its own in ``pnr/mts_cell_mgr.mk``, which the
config includes for this unit in both variants. They run ``pnr/macro_grid.tcl`` after macro
placement, which moves every macro by less than one track pitch (48 nm) so that its pin edge lies
on an M5 track and its pins on M4 tracks, and ``pnr/route_again.tcl`` calls the router again
after the detailed route while the violation count falls. The bus variant routes with no violation,
so the second step does nothing there. The payload variant needs a third step, described below.

Payload variant
~~~~~~~~~~~~~~~

The units whose parameters differ run at the payload sizes of ``pnr/units.mk``: four ports, four
64-bit buffer lanes of 4,096 words, cells of four words, 64 descriptors per queue and the XGMII byte
time.

====================  =======  ==========  ========  =======  ========  =======  ===  ======  ===========  ======  =========
Unit                  Cells    Area (um2)  Setup WC  Hold WC  Setup BC  Hold BC  DRC  Routed  Equivalence  TMR     Time (s)
====================  =======  ==========  ========  =======  ========  =======  ===  ======  ===========  ======  =========
``mts_buffer``        11,874   55,506      257 / 0   62 / 0   557 / 0   8 / 0    0    all     proved       -       111 + 3
``mts_cell_mgr``      13,962   11,339      142 / 0   48 / 0   457 / 0   14 / 0   0    all     proved       passed  120 + 5
``mts_queue_mgr``     19,093   5,821       253 / 0   62 / 0   528 / 0   18 / 0   0    all     proved       passed  171 + 13
``mts_egress``        30,308   4,197       431 / 0   39 / 0   899 / 0   18 / 0   0    all     proved       passed  175 + 11
``mts_ingress_port``  33,692   5,049       501 / 0   36 / 0   632 / 0   19 / 0   0    all     proved       -       210 + 9
``mts_port``          75,449   10,692      402 / 0   58 / 0   849 / 0   26 / 0   0    all     proved       -       488 + 24
``mts_ptp_clock``     64,712   8,917       162 / 0   46 / 0   454 / 0   17 / 0   0    all     proved       passed  360 + 17
``mts_lookup``        47,396   9,643       441 / 0   56 / 0   597 / 0   22 / 0   0    all     proved       -       387 + 15
``mts_admission``     16,471   2,288       522 / 0   45 / 0   640 / 0   23 / 0   0    all     proved       -       162 + 7
``mts_csr``           47,104   6,460       356 / 0   54 / 0   559 / 0   28 / 0   0    all     proved       -       289 + 19
``mts_gcl_store``     192,178  42,295      -7 / -7   91 / 0   395 / 0   31 / 0   0    all     proved       passed  799 + 246
``mts_gate_divider``  3,686    486         694 / 0   37 / 0   1003 / 0  38 / 0   0    all     proved       -       63 + 2
====================  =======  ==========  ========  =======  ========  =======  ===  ======  ===========  ======  =========

The payload rows come from the same run, and the port side is timed at 6,400 ps on its port clocks.
The port side runs with ``XGMII=1``, so it holds the XGMII MACs. The gate list store holds six RAM
macros at four ports, against twelve at eight. It misses setup at WC by 6.7 ps at one endpoint, the
output ``evt_tmr_correct``, against the 30% of the period that the SDC leaves a unit's outputs. The
path leaves a writer copy's state flop 316 ps after the clock edge, at the end of the clock tree,
and runs through the copy's voter and its compare of state and vote, about ten levels of gates over
6,721 bits. In the full top that output reaches flops of the register block through at most one OR,
and ``make synth`` shows no failing path from the store.

With its macro pin edges on the M5 grid alone, the payload variant's cell manager ended with 38
violations instead of 918, all at the pin edges of six of its register files. They were M5
end-of-line and V4 cut spacing between the pin vias of neighbouring nets on the track at the pin
edge. A wider channel in front of the pins (``MACRO_PLACE_HALO = 5 2``) left 46, a tie cell for
every write mask pin and further router calls left 29, and at commit 0d0020c two remained, both M5
end-of-line keep-out between the pin vias of two neighbouring nets.

The register files' signal pins are 144 nm apart, so a via dropped on each pin puts every pin via
on the one M5 track at the pin edge, and where two neighbouring pins climb towards each other their
M5 line ends fall inside the keep-out (42 nm apart against 48 nm in the last case). In the payload
variant ``pnr/mts_cell_mgr.mk`` therefore also runs ``pnr/pin_vias.tcl`` after the power grid,
which obstructs V4 (but not the supply) over every macro with pins that close. Each pin then
leaves the macro on M4 and takes its via in the channel, where the router spreads the vias over the
M5 tracks, and the payload cell manager routes with no violation. In the bus variant the macro
placer lines up three register files, each with its pin edge 2.2 um from the back of the next, and
there the same obstruction left 190 violations, among them shorts that the extraction refused,
because the narrow channels could not take the vias. The bus variant routes clean without it, so
the config passes the variant to the flow (``PNR_VARIANT``) and only the payload variant takes it.
Placing the register files by hand in back-to-back pairs with 12 um channels routed the bus variant
clean with the obstruction but left 263 violations in the payload variant, so it was not kept.

Port side equivalence
~~~~~~~~~~~~~~~~~~~~~

The port side is proved under the strict rule for unknown values, in which the netlist must agree
with the RTL for every value that an x of the RTL could take. That rule passes only where the RTL
gives no x that can reach an output, so we removed every such x from the RTL:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Construct
     - Now
   * - The shift queues of the editor's reader read one entry past their end (``edit_word[4]``,
       ``result_word[3]``).
     - Each entry loads from a view of the entry above it (``edit_above``, ``result_above``), with
       the new word above the last.
   * - The edit buffer's tail (``edit_word[edit_count-1]``) is read past the end at a count of 0.
     - The last flag is picked by count and reads 0 at a count of 0.
   * - The XGMII transmit MAC reads FCS bytes by a part-select that can pass the 32-bit FCS, in the
       last and the tail cycle.
     - The FCS is shifted into a word of eight lanes (``fcs_lanes``, ``tail_lanes``).
   * - The egress reader's lane select passes the end at one buffer lane (bus variant).
     - The stage word is read through a power of two of lanes (``stage_lanes``).
   * - The RAM wrappers' row select passes the end at one row of macros.
     - The rows are padded to a power of two with zeros.

None of these reads was reached in a state that the design gets into, so no output changed. The
synthesis reference of every module in ``rtl/`` then holds x only as the default of a ``case``
that an enclosing choice never takes, except for the egress select's ``high_at_limit`` read,
which is outside the port side. With ``PNR_EQUIV_UNKNOWNS`` gone from ``pnr/units.mk``, the
routed port side of the bus variant is proved in 18 s and that of the payload variant in 19 s,
from reset and with no input held (tables above).

Earlier, with those x in the RTL, the strict proof never ended. The transmit half alone stopped
without an answer after 3,165 s, and again at the end of a 1,500 s budget with the data inputs of
the last edit buffer entry still open, so the port side was proved with an x of the RTL open to
any netlist value. ``PNR_EQUIV_UNKNOWNS`` and ``PNR_EQUIV_PARTS`` still take such settings for a
unit that needs them.

TMR copies after layout
~~~~~~~~~~~~~~~~~~~~~~~

``make pnr`` counts the register copies of every TMR copy module again in the routed netlists of
``mts_gate_ctrl``, ``mts_ptp_clock`` and ``mts_gcl_store``, by the instance path of each copy, because the flow could
merge what synthesis kept apart. The same check then follows every net of the routed netlist,
through buffers and inverters, to the copies it reaches. It fails when a tie cell, or a logic cell
of one copy that is not one of its registers, reaches two copies of one group, and when a constant
or undriven net does. What the RTL itself hands to every copy passes, and is counted: input ports
and the clock, logic outside the copies (the PTP clock's step value, for example), and each
copy's registers, which the other copies read to vote. A transient on one of these reaches each
copy as the one signal that the RTL gives them all.

=================  ====================================  ==============  ===================================
Unit               Copies                                Registers each  Drivers reaching several copies
=================  ====================================  ==============  ===================================
``mts_gate_ctrl``  3 gate engine copies                  2,962           680 input ports, 4,101 copy registers
``mts_ptp_clock``  6 time copies (PTP and residence)     101             2 input ports, 162 cells outside the
                                                                         copies, 606 copy registers
``mts_gcl_store``  3 writer copies                       6,721           338 input ports, 1 cell outside the
                                                                         copies, 20,163 copy registers
``mts_gcl_store``  3 read pipeline, init and response    740, 11 and 44  2 input ports, 8 cells outside the
                   copies                                                copies, 2,274 copy registers
=================  ====================================  ==============  ===================================

No tie cell or logic cell is shared between copies in any of them. The gate control row is from its
unit targets at commit 8e826f1, the PTP clock row from those at commit 0d0020c, and the list store
rows from its unit targets at commit b6e5319. Every TMR copy module that synthesis keeps falls under
the same check. The payload variant's PTP clock, laid out by its unit targets at commit af3a3e8, has
the same six copies of 101 registers and the same result: no shared tie or logic cell, with 2 input
ports, 162 cells outside the copies and 606 copy registers reaching several copies. The router
cloned none of the gate engine's state flops. ``make gatesim`` flips state bits of one engine copy
at a time in the routed gate control and finds every upset outvoted (see the gate-level runs below).

Synthesis hands every constant of a kept module to it through a port, so the constant that holds
the unused set input (``SETN``) of every engine flop high came from one tie cell for all three
copies. The flow's tie repair gives each load a tie cell of its own, but with the default
separation of zero a later repair merged nearby tie cells again. In the routed gate control 469 of
the 601 tie cells that fed engine flops fed flops of more than one copy, and a transient on one
could have set flops of two copies at once, which no voter outvotes. The config now sets
``TIE_SEPARATION = 0.5`` for every unit, which keeps the tie cells apart. The routed gate control
has 5,340 tie cells, and each reaches at most one copy.

To check the check, we joined the tie net of one engine flop of copy 1 to the tie cell of a flop of
copy 0 in a copy of the routed gate control, and the check failed on that one tie cell. That run
was made by hand and is not part of ``make pnr``.

Full-size synthesis
-------------------

``make synth TOP=mts_switch_bus`` and ``make synth TOP=mts_switch_payload`` synthesize the whole
top at the slow corner with the same constraints and time it on the estimated wires of synthesis.
The run then counts the registers of every TMR copy module in the netlist and fails unless each
group is three copies of equal size. Slacks are in ps, as WNS/TNS, and the cell count is that of
the synthesized netlist.

========================  =========  ==========  =================  =====================================  ======================================
Top                       Cells      Area (um2)  Setup (WNS / TNS)  TMR copy check                         Target
========================  =========  ==========  =================  =====================================  ======================================
``mts_switch_bus``        1,080,424  245,418     9.7 / 0            passed, every group three copies       ``make synth TOP=mts_switch_bus``
``mts_switch_payload``    729,105    199,794     -2.1 / -4.2        passed, every group three copies       ``make synth TOP=mts_switch_payload``
``mts_switch_bus``        1,653,840  not read    -134.1 / -11,191   passed, every group three copies       ``make synth TOP=mts_switch_bus``
``mts_switch_bus``        1,654,243  330,832     -77.2 / -1,911.8   passed, every group three copies       ``make synth TOP=mts_switch_bus``
``mts_switch_payload``    1,058,624  249,138     -28.3 / -96.8      passed, every group three copies       ``make synth TOP=mts_switch_payload``
``mts_switch_bus``        1,680,141  333,936     23.8 / 0           passed, every group three copies       ``make synth``
``mts_switch_payload``    1,075,316  250,624     2.4 / 0            passed, every group three copies       ``make synth``
========================  =========  ==========  =================  =====================================  ======================================

The last two rows are from the present RTL (commit fcc32e9), and both tops meet the period. The bus
top's worst path runs from an egress selection's TMR head fields into its wire byte count
(``s2_wire_bytes``), and the payload top's from a queue head word of the queue manager into an
egress selection's backlog addend (``backlog_addend``). The two rows before them are from commit 2e159f5, where the bus top missed
in one gate engine copy, from a state bit of another copy through its voter into the next state on
nets of up to 215 loads, and the payload top missed from a queue head word through its SECDED
correction into the egress selections' committed descriptors (``commit_desc``).

Two changes made the difference. Each gate engine copy now builds its next state twice from two
voters (see Triple modular redundancy in the architecture document), so that the voted state and
the boundary decisions each load part of the next-state selects. In ``make synth TOP=mts_gate_ctrl``
the worst slack into the engines' state rose from 270.1 ps to 352.5 ps and the largest load of a
voted engine net fell from 100 to 18. The unit's worst slack is 253.8 ps, at the gate control's own
close-time compare. The queue heads find an uncorrectable word from the parity of the word beside
its syndrome, and for an odd syndrome from its top three bits, with no table of the named columns
(see Queues in the architecture document), which takes the head word off the critical path into the
egress pick and its backlog.

These slacks are small and move by tens of ps with changes elsewhere. A run of the present RTL with
one more change to the egress selection's quiet count missed the period by 46.3 ps in the bus top,
in a gate engine copy's boundary decision, which fans out to 118 loads and then to 168 behind a
buffer, so that change was not kept.

The third row is from commit 0d0020c, the first RTL with the extended last old cycle run on through
its list. There the worst paths ran from the gate control's registered cut time to its close time
lanes, which now compare their upper bits a stage earlier (see Gates in the architecture document).
The first two rows are from the release RTL (commit 4c537b4). The check counts three copies of every
gate engine (2,962 registers each at present), both clocks (101), the list store's writer (6,721),
read pipeline, init sequence and register response, the queue head flags (128 bus, 64 payload) and
enqueue flags (64 bus, 32 payload), and the head fields of every selection stage (13).

The payload top used to miss by 5.8 ps (TNS -52.6 ps) at nine bits of the stream table's newest
entry (``newest`` in ``mts_frer``), on the path from the recovery stage's sequence delta
(``x2_delta``) through the history index, the pass decision and the counter select. Registering
the history index and two compares of the delta a stage earlier had moved the bus top's worst
path to the low half of an RX_BYTES counter (-35.0 ps). These changes fixed both paths:

* The data cycle now finds, against each of the three sources of a stream's state (the RAM word
  and the two forwarding registers), the class of the sequence delta, the history bit of an older
  frame, the history with that bit set, the shifted and masked history of a newer frame, and the
  reset timeout. They are chosen by the same AND-OR as the rest of the order, and the recovery
  stage decides from the registered flags, so no arithmetic on the delta is left in the loop. The
  frame of the same stream in the next slot takes them from the newest result in the cycle in
  which that result is written, as before.
* With that change alone the payload top missed by 41.2 ps at the stream table's read register,
  on the path from the admission issue pointer (``pend_issue``) through the frame handshake into
  the read address, and by 7.5 ps at the table's write data, from ``init_busy`` through the write
  select and the ECC encoder. The table is now read in every free slot, so the frame request
  reaches only the last select of the read address and never the read enable, and the write port
  takes an AND-OR of its three writers with selects straight from registers.
* A bus run with the two changes above and the counter change below missed by 180.6 ps at the
  shifted history (``x2_shifted``), from the stream of the newest result (``newest``), where a run
  before the port change had met the period with 62.6 ps. Synthesis had merged the
  three shifters into one behind the source select, and the select itself came from the stream
  compare of the data cycle through nets of up to 267 loads. The forwarding hits are now found a
  cycle ahead, from the next state of the forwarding registers and the stream of the operation
  that enters the data cycle next, so the select comes from a register. A frame in the slot after
  one of its own stream hits the result that the recovery stage writes in that cycle, as the
  forwarding requires.
* The bus top then missed by 25.1 ps at the table's write data, from ``result_write`` through
  the select of the write port and the ECC encoder. The entry to write is now registered a cycle
  ahead (the result of the recovery stage, else the scrubbed word), and only the init constant is
  selected behind that register.
* Every statistics counter now adds in 16-bit halves with a registered carry, and the 64-bit byte
  count registers one more carry between its words. A read registers the addressed counter with
  its pending carry and adds the carry behind that register, which gives the same value as one
  32-bit adder in every cycle. A first version added the carry ahead of the register and missed by
  42.4 ps at ``queue_drop_data``, behind the address select.

No output or register read changes in any cycle. The extra table reads are dropped by the pipeline
valid bits, and the FRER decisions, the counters and their reads are those of the RTL before.

An earlier round of changes brought the bus top from a miss to a pass. Before it the bus top
missed by 45.9 ps (TNS -81.9 ps, 909,876 cells) at five endpoints:

* The FRER recovery missed by 45.9 ps at the high half of its counter increment
  (``x2_counted_high``). The path started at the stream table's newest entry (``newest`` in
  ``mts_frer``), whose forwarding select drives nets of 86 and 121 loads, and went on through the
  16-bit increment. Each source of the counters (the RAM word and the newest and older results) is
  now incremented in 16-bit halves ahead of the select (``base_counted``), so the select drives
  the recovery registers directly.
* The egress select of port 3 missed by 10.2 ps at its wire byte count (``s1_wire_bytes``), on
  the path from the queue manager's cache. The select now registers the head length and R-TAG
  action in its first stage and finds the aligned wire bytes from them in the second, so the
  cache path ends at a register.

Neither change alters any output or decision in any cycle. The counters, the pass and discard
decisions and the commit times are the same, because the increment and the wire byte count give
the same values one select or one register earlier. We reran the same synthesis by hand with a
timing report to these registers added. It gave the same netlist as ``make synth
TOP=mts_switch_bus``, with these slacks (ps) at the worst endpoint of each group:

========================================  =====================================  =======
Registers                                 Start of the worst path                Slack
========================================  =====================================  =======
``x2_counted_high`` (FRER recovery)       ``newest`` (FRER stream table)         546.5
``x2_counted_low`` (FRER recovery)        ``newest`` (FRER stream table)         542.6
``x2_low_full`` (FRER recovery)           ``newest`` (FRER stream table)         533.8
``s1_length``, ``s1_action`` (egress)     ``cache`` (queue manager)              1,716.1
``s2_wire_bytes`` (egress, port 3)        ``s1_action`` (egress select)          142.9
========================================  =====================================  =======

The old and new RTL were also proved equal by hand with Yosys (``equiv_make``, then
``equiv_simple`` and ``equiv_induct``). For ``mts_frer`` the proof covers every output and register
of the unit with its RAM models, and for ``mts_egress_select`` it covers both wire alignments (1 for
GMII and 8 for XGMII). Induction ran three cycles deep for the egress select, whose registers moved.
These proofs are not part of any make target.

An earlier payload run missed the period in one gate engine copy
(``gen_port[1].u_gate.gen_copy[2]``, -95.1 ps) and in the ingress of port 2 (-39.2 ps). Both
paths were shortened in the RTL, and neither is among the ten worst paths of the payload run. The
gate engine state now holds its mode a second time, as one bit per mode (``mode_onehot``), voted
with the rest of the state. The next-state selects of ``cycle_end`` and the other wide fields read
these bits straight from the voter, where they used to sit behind a compare of the four-bit mode
and nets of up to 162 loads. Each of the three sequential time sums (the cycle start after a
divide, and the margin and offset of the change time) has its own adder, so the mode and change
selects follow the carry chain. The adder adds its upper byte for both carries and picks one with
the carry of the lower byte. Alone, with the usual 30% input delay on its ``copies`` input,
``make synth TOP=mts_gate_engine`` went from -28.1 ps to 6.1 ps. The engine state then took one
more bit, the flag of a time step that came before the change time compare had settled, and the
same run gives 44.9 ps. ``make synth TOP=mts_gate_ctrl`` gives 150.3 ps with it and 194.7 ps
without, with the worst path in the close times, and counts 2,485 registers in each engine copy.
With the wait in the step state after a step during a change's acceptance, ``make synth
TOP=mts_gate_engine`` gives 8.4 ps, on a path from the voter through an adder's carry chain into
bit 60 of the engine state.

The clock crossing FIFO reads its storage through a one-hot copy of the read address
(``rd_select``). The binary read select fanned the read pointer out to every storage bit on the
way into the ingress gather and word buffer. Neither change alters what is seen at any port or in
any state bit, in any cycle. Each gate engine copy keeps its own registers, 12 more than before.

The reservation of a queue slot, which was the bus top's worst path (-0.2 ps), is now short. The
queue manager finds the room of every queue from its own registers, comparing the level with the
limit and with the depth side by side, so the class of a reservation only selects one room bit per
port. The grant then picks one of two levels that are already computed. A first bus run with that
change and the backlog change below gave -9.0 ps at one endpoint, the queue manager's refill
choice, because its round robin over 64 queues had been mapped as a chain. It now finds the lowest
waiting queue with a tree. Two more paths were given room. The egress backlog chooses its addend a
cycle ahead, so its loop starts at flops, and the FRER stream table takes its result write select
from a flop of its own instead of the age compare. None of these changes what is seen at any port,
in any cycle.

Results move by tens of ps with small RTL changes elsewhere in the design, and in the payload top by
about 200 ps, because synthesis spends the spare time of every path on area up to its own estimate
of the layout. Before the queue, backlog and stream table changes the same runs gave -0.2 ps for the
bus top (894,702 cells) and 118.5 ps for the payload top (577,577 cells). With those changes and
before the gate engine and FIFO changes they gave 13.4 ps for the bus top (897,167 cells) and
-95.1 ps for the payload top (578,087 cells). The worst slack of the bus top then fell by 59.3 ps
on paths that neither the gate engine nor the FIFO change reaches. With the gate engine and FIFO
changes and before the FRER and egress select changes they gave -45.9 ps for the bus top and
74.2 ps for the payload top (582,515 cells). With those changes and before the gate list store's
read pipeline TMR and the time step flag of the gate engine, they gave 14.7 ps (909,884 cells) and
75.5 ps (583,005 cells).

The gate list store alone, synthesized the same way, keeps positive slack with its read pipeline and
its writer triplicated. In the first two runs the worst paths go from the copy-back request input
(``cb_valid``) through the precompute to ``pc_ready``, and with the writer in TMR from ``cb_valid``
through the job pick to ``cb_ready``, all timed against the port delays of the SDC. The first writer
copies missed by 204.1 ps on the pick of the precompute's length and by 65.8 ps on the end offset
write of the forward scan. The pick now selects each kind of job's port and parameters by its own
one-hot, and the scan takes its last-entry and running flags a step early. Triplicating the init
sequence and the register response added 621 cells. In that run the worst path goes from a fetch
request input (``fetch_req``) through the arbiter's writer grant into the state of each writer
copy, with 21.2 ps to spare. The operations and holds of frame preemption then took the writer state
to 6,721 bits and each read pipeline copy to 740, and the store missed by 173.6 ps from ``cb_valid``
through the job pick into the start values of the precompute, with 208.5 ps left from ``fetch_req``
into the writer's index. The writer now takes every value that its grant or its job pick moves from
its own flops (see Gates in the architecture page). Timed on the netlist of the last row, no fetch
request reaches the index, every path from ``fetch_req`` into the writer state keeps 345.3 ps and
every path from ``cb_valid`` or ``pc_valid`` keeps 392.3 ps, and the worst path is the feed-through
from ``pc_valid`` to ``cb_ready`` with 105.5 ps. The last row is the present RTL.

=============================  =======  ==========  =================  =====================  ===============================
RTL                            Cells    Area (um2)  Setup (WNS / TNS)  TMR copy check         Target
=============================  =======  ==========  =================  =====================  ===============================
before the read pipeline TMR   31,417   37,712      20.0 / 0           no copies              ``make synth TOP=mts_gcl_store``
read pipeline in TMR           40,750   39,191      23.5 / 0           passed, 3 x 683        ``make synth TOP=mts_gcl_store``
writer in TMR as well          138,155  54,989      119.8 / 0          passed, 3 x 683 and    ``make synth TOP=mts_gcl_store``
                                                                       3 x 6,406
init and response in TMR       138,776  55,072      21.2 / 0           passed, 3 x 6,406,     ``make synth TOP=mts_gcl_store``
                                                                       3 x 683, 3 x 42 and
                                                                       3 x 11
hold of frame preemption       157,962  56,573      -173.6 / -5,406.2  passed, 3 x 6,721,     ``make synth TOP=mts_gcl_store``
                                                                       3 x 740, 3 x 44 and
                                                                       3 x 11
grant and job pick from flops  155,087  56,289      105.5 / 0          passed, 3 x 6,721,     ``make synth TOP=mts_gcl_store``
                                                                       3 x 740, 3 x 44 and
                                                                       3 x 11
=============================  =======  ==========  =================  =====================  ===============================

The whole gate scheduler, synthesized alone by ``make synth TOP=mts_gate_sched`` (about 390,000
cells), misses the period in both runs, by 92.2 ps before and by 21.9 ps after (TNS -20,038 and
-1,404 ps). Every failing path runs inside a gate control, from its change time register to its
close times, and none ends in the store. The TMR copy check passes in both, with the store's
group of three copies of 683 registers in the second. With the hold of frame preemption (commit
2ef3a1e) the scheduler synthesizes to 614,414 cells and misses by 114.5 ps (TNS -75,686 ps), and
with the writer's grant and job pick taken from flops to 614,659 cells and -132.1 ps (TNS -64,946
ps). In both, every failing path still ends in a gate control's close times. The path from the
last-entry flag of a gate engine copy through its fetch request into the writer's index, which
missed at full size, had 130.7 ps to spare in the first and is gone in the second, where the
writer's worst path (from the follower's duration into entry 0) keeps 135.8 ps.

Gate-level runs
---------------

``make pnr`` runs the routed cell manager in its own testbench and the synthesized netlist of each
full top, from ``make synth``, in the top-level testbench (``dv/gate/top.f``) with the C model and
the tshark check, with the ASAP7 cell models and timing checks off. ``make gatesim`` runs these and
also the routed gate control and PTP clock in their own testbenches. A thin wrapper
(``dv/gate/mts_cell_mgr.sv``, ``dv/gate/mts_gate_ctrl.sv``, ``dv/gate/mts_ptp_clock.sv``) gives each
routed netlist the RTL's port list. Every register starts
unknown. A run passes when its test passes and every control output is known at every clock edge
after each reset is released: handshakes, counters, events and ``init_done`` of the cell manager,
handshakes, status, gate states and events of the gate control, and ``pready``, ``pslverr``,
``irq``, ``gate_state`` and the MAC transmit enables or control lanes of the tops.

========================  ====================================  ======  ==============================  ========  =================
Netlist                   Test                                  Result  Edges checked                   Time (s)  Target
========================  ====================================  ======  ==============================  ========  =================
``mts_cell_mgr`` routed   ``tb_cell_mgr``, seed 1, two resets   passed  109,195 cycles                  3         ``make pnr``
``mts_gate_ctrl`` routed  ``tb_gate_ctrl`` upsets, seed 1       passed  9,693 cycles in 8 instances     107       ``make gatesim``
``mts_switch_bus``        top_smoke, seed 1                     passed  9,384 core and 17,605 port      106       ``make pnr``
``mts_switch_payload``    top_payload_smoke, seed 1             passed  10,450 core and 12,252 port     88        ``make pnr``
========================  ====================================  ======  ==============================  ========  =================

The cell manager and top rows come from the run of ``make pnr`` on commit fcc32e9, the tops on
the netlists of its ``make synth`` (1,680,141 and 1,075,316 cells), each with its eight frames
matched by the C model and its pcap files passed by tshark. The gate control row is a routed
netlist of an earlier RTL.

On a netlist the testbench leaves out the checks that look inside
the RTL (``MTS_NETLIST``): the delay from a release to its splice, the bit flips into the count
RAM's model and the offers during the rebuild of a flush. The injected errors that go through the
ports, and every other check, still run. The gate-level runs are zero delay, so they show reset and
function, not timing.

Upsets in the routed gate control
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The gate control row runs the upset cases of the unit test (``tb_gate_ctrl`` with
``+upsets_only``) on the routed netlist of commit 8e826f1, from its unit targets
(``build/pnr/gatesim_upset.result``). Every port's gate control is a copy of
the netlist behind ``dv/gate/mts_gate_ctrl.sv``, while the gate list store and the divider stay
RTL. Every port first arms a four-entry list from a past base. Then 48 upsets flip one state bit of
one engine copy, going round the ports and copies, and 24 more come through the injection inputs.
The run passes when the test's own checks pass: the gate states and close times match the schedule
model in every cycle (177 boundaries), the mismatch event is seen in exactly one cycle per upset
(72), and the bound assertions hold.

The netlist is flat, so the state bits are found by name, for example
``gen_copy[0].u_engine/state[6]$_DFF_PN0_``. ``scripts/upset_flops.py`` writes the upset tasks
from the netlist and takes in any clone that the router made of a state flop. An upset forces the
output net of every flop of the bit to its inverse on a falling edge and releases it on the next
one, so exactly one rising edge sees the flipped value, as in the RTL run.

Every forced net slows the simulator down a lot, so this run lists only 32 of the 1,367 state bits
of each copy, spread evenly over the state. With 32 the run took 37 s to 107 s, with 128 it had not
finished after 4 minutes, and with all of them not after 15 minutes. A drawn bit that is not listed
moves on to the next listed one. To check the check, we ran it once with upsets that flipped
nothing, which failed with 24 mismatch cycles for 72 upsets, and once with the same bit flipped in
two copies, which failed on a wrong close time.

Every bit is covered by the upset sweep, which flips each of the 1,194 state bits of engine copy 0
once. The bits are dealt in turn to 12 runs (``UPSET_SLICES.mts_gate_ctrl``), about 100 each, so
that no run lists more forced nets than the simulator handles quickly. Each run is the same test
with ``+upset_sweep``, in which the engine upsets are exactly the listed bits, going round the eight
ports, followed by the 24 upsets through the injection inputs. The checks are those of the RTL run,
with one mismatch cycle expected per upset (124 in a run of 100 bits). The sweep passes when every
run passes and the bits that the runs report flipped are all the bits of the copy in the netlist.
``make gatesim-slice UPSET_SLICE=3`` runs one of the runs alone.

Upsets in the routed PTP clock
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The PTP clock's unit test flips single count flops of every copy of both clocks
(``state_flip``), besides the flips that come through the injection input. The flip is deposited
on a falling edge, so exactly one rising edge samples it before the copy's next state, taken from
the voted count, overwrites it. The test expects the PTP time, the residence time and every
timestamp to stay exact, and ``evt_tmr_correct`` to be asserted for that clock in exactly the
following cycle. In RTL the test flips 148 bits spread over the six copies. With the expected
correction left out, the RTL run fails at the first of them.

The gate-level sweep runs the same test with ``+upsets_only`` on the routed bus netlist. After a
time set and a receive and transmit stamp on every port, it flips every count flop that its run
lists and then checks that the count of corrections equals the count of upsets. The six copies of
101 bits (606 flops, no clones) are dealt to 6 runs (``UPSET_SLICES.mts_ptp_clock``).

=====================  ====  ===============================  ======  ===========  ===================
Netlist                Runs  Bits flipped                     Result  Time (s)     Target
=====================  ====  ===============================  ======  ===========  ===================
``mts_gate_ctrl``      12    1,194 of 1,194 (engine copy 0)   passed  3,370        ``make gatesim``
``mts_ptp_clock``      6     606 of 606 (all six copies)      passed  52           ``make gatesim``
=====================  ====  ===============================  ======  ===========  ===================

Both are the routed bus netlists of the RTL at commit 9d7d5b4, from layouts of that commit,
and each row is the sweep target of ``make gatesim`` (``build/pnr/upsets_gate_ctrl/sweep.result``
and ``build/pnr/upsets_ptp_clock/sweep.result``). The time is the sum of the runs. The gate control's
ran three at a time with ``make -j3`` on a loaded machine, where one run took 173 s to 365 s and
the whole sweep 1,429 s. The PTP clock's runs are short (about 300 cycles and 101 upsets each) and
took 8 s to 9 s. With the expected correction left out of the testbench, the PTP clock's first run
fails at its first upset, as the RTL run does.

Misses and limits
-----------------

- Both full tops meet the period in synthesis with 23.8 ps (bus) and 2.4 ps (payload), which
  small changes elsewhere have been seen to undo.
- The two variants of the cell manager take different layout settings (above).
- The gate scheduler is laid out as its parts, with one gate control standing for all eight.
- The gate control's upset sweep ran on the netlist of commit 9d7d5b4, whose engine state held
  1,194 bits. The routed gate control of the present RTL has had no gate-level run.
- Paths between units are in no row. They are timed by ``make synth`` on the full top.
- The payload gate list store misses setup at WC by 6.7 ps at its output ``evt_tmr_correct``
  (above), so ``make pnr`` fails. A direct compare of the three writer copies in the store, exactly
  equivalent to the OR of each copy's compare with its vote, closed both variants of the store
  (payload 72.0 ps at WC, bus 17.9 ps, proved, TMR check passed) but left both full tops short of
  the period in synthesis (payload -18.0 ps, bus -47.1 ps, on paths in other units), so it was not
  kept.
- The core's flush-end flop, its ready AND, the scheduler's OR of each port's copy-back flags and
  the top's core reset synchronizer lie in no unit and are timed by ``make synth`` only.
- The DRC figure is the router's own check. The flow has no sign-off DRC deck for ASAP7.
