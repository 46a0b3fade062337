mts switch architecture
=======================

The mts switch stores every frame once in a shared buffer and forwards it when the gate of its
traffic class allows. A frame comes in through its port's MAC, crosses into the core clock domain,
and is parsed and looked up while it is being written into buffer cells. When it ends, a single
admission pipeline decides whether it is kept and where it goes, and puts one descriptor into the
queue of each egress port and traffic class it goes to. Each egress port then picks the highest
class whose gate is open and whose head frame fits before that gate closes, reads the frame out of
the buffer, and hands it to its transmit path, which edits the R-TAG and the PTP correctionField
and sends a fresh FCS.

Both tops, ``mts_switch_bus`` (eight GMII ports) and ``mts_switch_payload`` (four XGMII ports), use
the same core, ``mts_switch_core``, with different parameters. doc/interface.rst gives everything
seen at the ports and registers. This page explains how the inside works.

::

   rx_clk[p]            clk (533 MHz)                                         tx_clk[p]
   MAC rx --CDC--> ingress --> buffer (slot wheel) --> egress --CDC--> tx editor --> MAC tx
                     |   \                               ^  \
                   lookup  admission --> queue manager --+   gate engine (TMR) <-- GCL store (TMR)
                     |        |                                   ^
                    FDB    FRER, cell manager              PTP clock (TMR)

Units
-----

=================================  ==============  ============================================================
Unit                               Domain          Job
=================================  ==============  ============================================================
``mts_gmii_rx``, ``mts_xgmii_rx``  receive         preamble and SFD, FCS and length checks, packing into 64-bit
                                                   words, start-of-frame event
``mts_gmii_tx``, ``mts_xgmii_tx``  transmit        preamble, FCS, gap, abort code
``mts_tx_editor``                  transmit        R-TAG insert and strip, padding, the fixed-latency path with
                                                   the commit event, FCS re-check, correctionField add
``mts_cdc_fifo``                   both            asynchronous FIFO with the reset handshake
``mts_ingress``                    core, per port  timestamp pairing, parser, lookup request, gearbox to the
                                                   buffer word, write staging
``mts_lookup``                     core            hashed four-way FDB, its commands and its scrubber
``mts_admission``                  core            drop reasons, destination set and reservations, the FRER
                                                   call, frame info and reference count, enqueue fan-out
``mts_frer``                       core            stream table, sequence generation and recovery
``mts_cell_mgr``                   core            free list, link RAM, reference counts, frame info, quotas,
                                                   flush
``mts_buffer``                     core            packet buffer, slot wheel, Hsiao encode and decode
``mts_queue_mgr``                  core            descriptor rings, reservations, head cache, depth limits
``mts_egress``                     core, per port  transmission selection, frame reader, release
``mts_gate_ctrl``                  core, per port  TMR gate engine, config change, close times
``mts_gcl_store``                  core            three list copies, their arbiter, voted reads, scrubbing
``mts_gcl_precompute``             core            open-run pass and admin copy-back, through the store's
                                                   arbiter
``mts_ptp_clock``                  core            TMR PTP clock and residence clock, timestamp capture and
                                                   FIFOs
``mts_csr``                        core            APB registers, indirect table access, counters, interrupts,
                                                   error injection
=================================  ==============  ============================================================

Clock crossings
---------------

Each port has its own receive and transmit clocks, and the core runs on ``clk``. Only three things
cross between a port and the core: the data FIFOs (``mts_cdc_fifo``, gray-coded pointers), the
start-of-frame events as toggles through ``mts_sync``, and the transmit timestamp, which goes back
as a held register and a toggle. Apart from the reset states, which the FIFO handshake carries,
nothing else crosses.

A reset on either side of a FIFO holds both pointer sets empty until each side has seen the other
leave reset, through a four-phase handshake, so a reset pulse of any length is seen on both sides.
The event toggles of a port live under the same handshake. When it completes, each receiver loads
its edge reference from the synchronized toggle, and the timestamp pairing queues on both sides are
cleared. For example, if port 3 is reset with its receive toggle at 1, the toggle falling to 0 is
never taken as an event, so no frame picks up a stale timestamp.

The shared buffer and its slot wheel
------------------------------------

The buffer is a single-port RAM, since the ASAP7 RAM macros have one port. A fixed slot wheel shares
it: slot 2p writes for port p and slot 2p + 1 reads for port p, and a slot nobody needs stays
idle. The wheel has 16 slots in the bus variant, so each port gets one 64-bit word each way every
16 cycles (2.13 Gb/s), and 8 slots in the payload variant with a 256-bit word (17.1 Gb/s). Both are
at least 1.7 times line rate, so a few words of staging are enough, and a port's latency never
depends on the load of the others.

Frames are stored in cells of 64 bytes (bus) or 128 bytes (payload), 1,024 in both variants,
chained through a link RAM. For example, a 1,518-byte frame in the bus variant is 190 words in 24
cells, written in 3,040 cycles (5.7 us) while it takes 12.1 us on the line. The free list is a
linked stack in the same link RAM. Allocation pops from a small prefetched pool, and a release
splices a whole chain back with one link write. Each frame has a reference count and a frame info
word at its head cell. The count is written once at admission, equal to the copies it will send,
and each egress decrements it when its copy has been read, so the last one frees the chain.

Each 64-bit lane is a Hsiao (72,64) code word, so a single-bit upset is corrected on read and a
double-bit one marks the copy bad, which then leaves with an abort code.

Pipelines
---------

Ingress and lookup
~~~~~~~~~~~~~~~~~~

``mts_ingress`` parses the header as it streams past. As soon as the destination address and VID
are known, it sends a lookup request. ``mts_lookup`` takes one request per cycle, hashes {DA, VID}
to one of 128 sets, reads the four ways in one RAM word and compares them at once, so there is no
search loop. The result (port mask and stream handle) waits in the ingress until the frame ends.

Admission
~~~~~~~~~

Every ended frame goes through ``mts_admission``, one frame per cycle in ascending port order when
several end together. It works through the drop reasons in a fixed order: the MAC status, then
truncation by quota or a full buffer, then the destination set, then sequence recovery. The
destination set is the mask ANDed with the queues that have room, where room counts places reserved
by earlier frames that are not enqueued yet, and the places are reserved in the same step. Recovery
comes last, so it only ever records a frame that will be admitted. For example, if copy A of a
stream is truncated by its port's quota, recovery never sees it, and copy B on another port still
passes.

An admitted frame then has its frame info and reference count written, and one descriptor per
reserved place is enqueued, one per cycle. A frame that ends with no destination is freed at once.

FRER
~~~~

``mts_frer`` reads a stream's state, decides, and writes it back in a two-cycle loop, so it takes a
frame every two cycles. That is far more than needed, since even the payload variant ends at most
0.11 frames per cycle. A frame of the same stream that follows in the next slot gets the state
through a bypass. The scrubber's corrections go through the same pipeline, which is the only writer
of the table, and are dropped if the entry was written after the scrubber read it.

Egress
~~~~~~

``mts_egress`` commits to a frame only when the previous copy's last word has left the reader, so
it never decides a whole frame ahead. It chooses from the head cache in ``mts_queue_mgr``, which
keeps the length and R-TAG action of every queue head in flops, so no RAM read sits in the decision.
The fit check adds its backlog, kept as a duration that counts down with the clock, to the current
time and the frame's wire time, and compares the sum with the close time of the class. Holding the
backlog as a duration rather than an absolute time means a clock step cannot freeze the port.

Transmit
~~~~~~~~

``mts_tx_editor`` works on 64-bit words in both variants. Ahead of its commit point it inserts or
strips the R-TAG and pads short frames. It lets a frame into its fixed-latency path only when the
FIFO holds enough of it that the path cannot run dry, and raises the commit event as the first word
goes in. The transmit timestamp comes back from the core before the correctionField reaches the
adder, because the path is longer than the round trip. Along the path the editor checks the stored
FCS over the bytes as received, adds the residence time, and clears a UDP checksum, and the MAC
appends the new FCS.

Time base
---------

``mts_ptp_clock`` keeps the PTP time as 64 bits of ns and 32 bits of fraction, and adds the
increment every cycle. No add in the design is wider than 32 bits per cycle, so the count is carried
in 32-bit parts through pipeline registers. A second count, the residence clock, takes the same
increment but is never set or stepped. Every timestamp captures both. The PTP stamp goes to software
and the residence stamp into the frame's metadata, and the correctionField gets the difference of
the two residence stamps. If software steps the clock by 1 ms while a Sync is queued, its correction
does not change.

Gates
-----

Each port's gate control list is kept in three RAM copies in ``mts_gcl_store``, read in lockstep and
voted. A read that finds a disagreement writes the voted word back to all three. One arbiter serves
the gate engines' fetches, APB and the scrubber. The open-run pass and the admin copy-back live in
``mts_gcl_precompute`` under the store, and reach the copies through the same arbiter.

``mts_gate_ctrl`` holds the gate engine in three copies. It exports the voted gate states and, for
each class, the absolute time at which the gate closes. Because a gate can stay open across many
short entries, a backward pass at config change stores in each entry how long every gate stays open
after it. For example, with seven entries of 5 us that open class 0 and then a closed entry, entry 0
stores 30 us for class 0, so in entry 0 the class closes 35 us after the cycle start and a 12.3 us
frame fits.

A fetched entry goes to every engine copy of every port, which is 24 copies on the bus variant. The
store sends it straight from its voter, a cycle ahead of its other readers, and each engine copy
takes it into a register of its own before any logic. So a fetch still lands in the engine four
cycles after its grant, the long broadcast wires end at flops, and an upset in one copy's fetch
register is outvoted like any other upset in that copy. The fetch requests take only a few gates
after the engine state (the resync search keeps its next candidate in a register), because the
store's round robin turns every port's request into another port's grant within the same cycle.

A config change follows 802.1Qbv. A base time in the past moves to a later cycle start, found by a
shared sequential divider (the design has no divide operator), and the margin covers the divider's
worst case. After the swap, the new oper list is copied back into the admin bank so the admin bank
always reads back what software wrote. On a clock step each engine closes its gates, asks the
divider for its place in the cycle at the new time, and restarts there.

Triple modular redundancy
-------------------------

Each TMR copy (each gate engine copy and each time base copy) is a module instance of its own,
holding its register, its own voter over the three copies' outputs, and its own next-state logic
fed from that voter. An upset in one copy is outvoted at once and overwritten in the next cycle.
Synthesis keeps the hierarchy of these copy modules, so it never merges the three registers into
one, and make synth counts the register copies in the netlist and fails if any bit has fewer than
three.

Errors and the flush
--------------------

Every control RAM stores SECDED words. A double-bit error in the FDB or stream table makes that
entry miss. A double-bit error in the link, frame info, reference count or descriptor RAM means
the buffer's bookkeeping can no longer be trusted, so the cell manager runs a flush. It stops
admission and allocation, lets every egress abort its copy without releasing it, waits for every
pipeline to go idle, and only then rebuilds the free list and clears the queues. Waiting for idle
is what keeps a late release from freeing a cell that already belongs to a new frame. Tables and
schedules survive a flush.

Statistics, configuration registers and the other control flops are not hardened, and
doc/interface.rst says what an upset there can do.
