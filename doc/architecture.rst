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
``mts_mm_rx``                      receive         MAC merge receive: reassembly rules, preemptible repacker,
                                                   start events by stream, verify and respond, counter events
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
``mts_cell_mgr``                   core            free list, link RAM, release pipeline with reference counts,
                                                   frame info, quotas, flush
``mts_buffer``                     core            packet buffer, slot wheel, Hsiao encode and decode
``mts_queue_mgr``                  core            descriptor rings, reservations, head cache, depth limits
``mts_egress``                     core, per port  transmission selection, frame reader, release
``mts_gate_ctrl``                  core, per port  TMR gate engine, config change, close times
``mts_gcl_store``                  core            three list copies, their arbiter, voted reads, scrubbing
``mts_gcl_precompute``             core            one of the store's three writer copies: open-run pass and
                                                   admin copy-back, through the store's arbiter
``mts_ptp_clock``                  core            TMR PTP clock and residence clock, timestamp capture and
                                                   FIFOs
``mts_csr``                        core            APB registers, indirect table access, counters, interrupts,
                                                   error injection
=================================  ==============  ============================================================

Module structure
----------------

Large units are split along their seams into modules in files of their own, and a piece that two
units would repeat is kept once. The core instantiates one ``mts_core_port`` per port, so it reads
as its shared units plus the ports. What is left in the core is the wiring between them.

==========================  ===================================  ================================================
Module                      Instantiated by                      Contents
==========================  ===================================  ================================================
``mts_core_port``           ``mts_switch_core``, once per port   the port's ``mts_ingress_port`` and
                                                                 ``mts_egress``
``mts_ingress_port``        ``mts_core_port``                    the express and preemptible ``mts_ingress``
                                                                 contexts and their shared port requests
``mts_egress_share``        ``mts_egress``                       sharing of the read paths between the two
                                                                 readers of a port
``mts_egress_projection``   ``mts_egress_select``                projected times X, S and E of the fit rule with
                                                                 preemption, and the express start
``mts_egress_countdown``    ``mts_egress_select``,               one projected time as a duration that counts
                            ``mts_egress_projection``            down to a floor, in 16-bit halves
``mts_tx_editor_reader``    ``mts_tx_editor``                    FIFO side: reader, FCS re-check, R-TAG edit and
                                                                 padding, edit buffer, frame info and re-check
                                                                 queues
``mts_frer_recovery``       ``mts_frer``                         the two recovery stages and the answers; the
                                                                 table, forwarding and scrubber stay in
                                                                 ``mts_frer``
``mts_rx_queue``            ``mts_gmii_rx``, ``mts_xgmii_rx``    two-word output queue with the tail and abort
                                                                 words
``mts_ecc_codec``           ``mts_ecc_ram_sp``,                  Hsiao encode and error injection on write, decode
                            ``mts_ecc_ram_1r1w``                 into the output register on read
==========================  ===================================  ================================================

Three packages go with them. ``mts_ram_pkg`` holds the macro tiling choice of ``mts_ram_sp`` and
``mts_ram_1r1w``, one function that takes the depth, the width and the wrapper's own macro table.
``mts_tx_editor_pkg`` and ``mts_frer_pkg`` hold the types that pass between the parts of the editor
and of the FRER unit.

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

Receive
~~~~~~~

The receive MACs run in their port's receive clock and hand 64-bit words with first, last and a
status into the receive FIFO, through a two-word queue of their own (``mts_rx_queue``). A frame's
last word can follow a full word by one cycle, which is why the queue has two words. The XGMII MAC
decodes each cycle together with the next one, so it knows one cycle ahead whether the frame ends
in lane 0 of the next cycle, and every word goes out already marked as the last or not. A lane-4
start is realigned by four bytes, and a frame that ends with more than eight bytes in hand leaves a
spilled last word, which goes in the cycle after.

The short gaps of IEEE 802.3 shape the XGMII MAC. With a 5-byte gap, a /T/ in lane 3 is followed by
/S/ in lane 0 of the next cycle, so the MAC must be ready for a new start in the very next cycle
after an end. We therefore look for a start in every cycle in which no frame is under way, and also
in the cycle that ends the frame before, where the start's own check needs only the lanes above the
end. A /S/ in lane 0 or 4 also ends the frame under way, because a /S/ can only come from the PHY
after it lost the /T/. Without this rule a frame whose /T/ was lost and that was followed by fewer
than eight idles took in the next frame's preamble and data as error bytes. The two cycles of decode
window are enough to find the idles that lead up to a /S/, since a run of eight idles ends the frame
anyway.

Every start raises the start-of-frame event, which crosses to the core as a toggle, and every event
is followed by exactly one first word in the FIFO, even when the frame is aborted. The toggle needs
about four core cycles to be seen, so two events must be at least that far apart. We refuse a start
in the cycle right after a start, which only a frame of at most four bytes with no gap can bring, so
events are at least two receive cycles (12.8 ns) apart. On GMII a start needs the SFD and at least
one cycle with ``gmii_rx_dv`` low before it, so events are at least two cycles (16 ns) apart.

A spilled word (or the cut byte of an oversize frame on GMII) waits in the MAC until the queue has
room. If the next frame's first word comes while it still waits, that word is taken as an overflow
and the new frame is aborted, so frames never interleave in the FIFO. This happens only under
backpressure, never at line rate.

The rates at the minimum gap are these. The bus variant's shortest line time of a 64-byte frame is
73 byte times (584 ns, 311 core cycles) and the payload variant's is 80 byte times (64 ns, 34.1
core cycles), 8 or 9 FIFO words. The CDC FIFO takes at most one word per receive cycle and the core
reads one per core cycle. The ingress takes a 64-byte frame every 128 core cycles on the bus
variant, bound by its write slot in the 16-slot wheel, and every 17.7 core cycles on the payload
variant, measured by the ingress unit test with its neighbours always ready. The only frames that
come faster than the ingress takes them are payload fragments of at most three bytes back to back
at the minimum gap, one every 6.8 core cycles against the 8 cycles of the write slot, so a long run
of them fills the FIFO, and frames are then aborted as the specification says.

The ingress pairs each first word with its event by order, and events can run ahead of the data by
as many frames as fit between the MAC and the ingress. That is one per word of the receive FIFO and
of the MAC's queue, one held word and the frame the MAC is receiving, 12 in all
(``RxStampDepth`` in ``mts_mac_pkg``). The pairing queue has that many entries, so a burst of short
frames never pushes an event into a full queue. A shorter queue would not do: 1-word frames at the
minimum gap behind a slow record could overrun it, and every later frame would then take the
timestamp of the frame after it.
The receive FIFO takes its depth (``RX_FIFO_DEPTH`` of ``mts_port``) from ``RxFifoWords`` of the
same package, and a build that sets it to another value stops at elaboration.

MAC merge receive
~~~~~~~~~~~~~~~~~

With frame preemption the receive MACs deliver mPackets rather than frames. The MAC finds the SFD or
SMD and the fragment count, packs every octet after them into words as before, mCRC or FCS
included, and tags each word with the delimiter, the frame and fragment counts and, on the last
word, whether the CRC register ended on the FCS residue (0xDEBB20E3) or on the mCRC residue
(0x609D321C). The CRC register of the preemptible frame is not saved as a second running copy.
At a good mCRC the MAC takes it back from the mCRC octets themselves (the octets, least significant
first, XORed with 0x0000FFFF are the register before them) and loads it at the next SMD-C, so an
express frame in between simply uses the one register. The start event keeps its release 1.0
timing and carries the delimiter beside it.

``mts_mm_rx`` sits between the MAC's queue and the two receive CDC FIFOs, one per port in the
receive domain. It judges every mPacket at its first word by the rules of the specification's
Receive table, with the P_ENABLE that was in force at the mPacket's start event. Those values wait
in a four-entry queue, because start events run ahead of the words. Express frames pass straight
through to the express FIFO, with the FIFO's ready as the MAC's ready, so the express path has no
added latency.
Verify and respond mPackets are checked word by word and dropped. Each valid one raises a pulse
that crosses to the transmit domain as a toggle. The crossing is a one-bit CDC FIFO that never
takes a word, which gives the toggles the same reset handshake as every other crossing.

Fragments go through a byte repacker of 24 octets. It writes a full word only while at least four
octets stay behind it, because the last four octets of a fragment may turn out to be its mCRC. At a
good mCRC it drops those four and keeps the rest for the next fragment, writing full words of it
while it waits, so words in the preemptible FIFO are full up to the frame's last word, as the
ingress needs. At any other end the repacker hands what it holds (at most 24 octets) to a closing
buffer of the same size and starts again empty. The same happens when a new SMD-S, a wrong SMD-C or
the clear of P_ENABLE ends the frame under assembly. The closing buffer writes its words, at most
three and the last with the frame's status, ahead of any word of the next frame. The next mPacket
therefore never waits for a close: its first word is taken in the cycle after the last word of the
one before, and a new SMD-S takes its first word in the cycle that ends the old frame.

For example, a 200-octet frame cut after 124 octets at addFragSize 1 arrives as an SMD-S mPacket of
128 octets (with its mCRC) and an SMD-C mPacket with the other 76 octets, FCS included. The repacker
writes 15 full words from the first, keeps its last 4 frame octets and drops the mCRC. It then
writes the 76 octets of the continuation behind those 4, so the frame's 200 octets leave in 25 full
words, the last marked as the last with its status, and MM_ASSEMBLY_OK counts one.

The repacker takes one word per cycle. A word of the MAC waits only in these cases:

- the preemptible FIFO is not ready,
- a frame ends while the closing buffer still holds an earlier frame, which only a preemptible
  mPacket of fewer than three words can bring, because the closing buffer empties within three
  cycles,
- a word would raise a counter event in the cycle right after an event of the same counter, which
  needs an mPacket of one word in between (every counter event crosses to the core as a toggle on
  the express FIFO's link and must not move again within two receive cycles),
- a new SMD-S ends a frame and is itself a frame of one word, which needs the closing buffer for
  both and so takes one cycle more.

With every mPacket of at least 64 octets and the FIFO ready, no word waits. On XGMII every mPacket
leaves the MAC at least one cycle without a word (its preamble and SMD and a gap of at least five
octets against one word per eight octets), and GMII writes a word every eight cycles, so the MAC's
two-word queue never fills at the minimum receive gap. Express frames never wait for the repacker.

Start events run ahead of the first words of their mPackets. The events that wait for their first
word belong to the mPackets whose first word is in the MAC's two-word queue, to the one whose first
word is its held abort word, and to the one on the line. The MAC refuses a start while an abort is
held, so these are at most four, whatever the repacker does, and the decision queue has four
entries. Each entry also marks a continuation whose SMD-C came with P_ENABLE set. The clear of
P_ENABLE ends the frame under assembly only while no such entry waits and no fragment is being
taken, so a fragment that was accepted at its SMD-C is never cut off by the clear.

A start event is raised for the express stream at every SMD-E and for the preemptible stream at
every SMD-S taken with P_ENABLE set, and every such start writes its first word. Assertions check
that every first word written had its event, that the decision queue never overflows and that the
preemptible FIFO's handshake holds. A receive reset clears the repacker with the FIFOs' links, so
the frame under assembly is lost, and a continuation after the reset is an SMD error.

Ingress and lookup
~~~~~~~~~~~~~~~~~~

``mts_ingress`` parses the header as it streams past. As soon as the destination address and VID
are known, it sends a lookup request. ``mts_lookup`` takes one request per cycle, hashes {DA, VID}
to one of 128 sets, reads the four ways in one RAM word and compares them at once, so there is no
search loop. The result (port mask and stream handle) waits in the ingress until the frame ends.

Two receive streams
~~~~~~~~~~~~~~~~~~~

Each port receives an express and a preemptible stream, each through its own receive FIFO with its
own start-of-frame event. ``mts_ingress_port`` holds one ``mts_ingress`` per stream, so each stream
has its own timestamp pairing queue, parser, gearbox and write staging, and a preemptible frame can
simply stop in the middle while an express frame passes. Its words wait in its FIFO, and its parser
and gearbox keep their state until the next fragment arrives. ``mts_ptp_clock`` captures each
stream's event separately, with the lane-4 correction on either.

Towards the rest of the core the port still looks like one requester, so the lookup, the cell
manager, the buffer and the admission keep their arbiters and their timing. ``mts_ingress_port``
shares the port's requests between the two contexts as follows.

=====================  ========================================================================
Request                Rule within the port
=====================  ========================================================================
lookup                 express first; a request once offered is held until it is taken. The
                       lookup answers a port in order, so a small queue of the asking streams
                       steers each answer back
cell allocation        express first, held until answered; the request carries its stream
buffer write slot      express first, held until written
end-of-frame record    in the order in which the frames ended on the line (below); a four-entry
                       queue of streams holds the order in which the contexts took the ends
=====================  ========================================================================

The cell manager keeps the tail of the chain under construction per port and stream, because the
cells of an express frame are allocated between two cells of a preemptible frame. The quota stays
per port, so both streams draw on the same PORT_QUOTA.

The port's load does not grow with the second stream, because both share one line. Every mPacket
that ends a frame (an express frame, or a final fragment of 60 octets and the FCS behind its
preamble and SMD) is at least as long as a minimum frame, so each port still ends at most one frame
per 73 byte times (bus) or 80 byte times (payload), and the lookup, the admission and the FRER
call see the rates that they were sized for. Within a port nothing starves. Each context asks for
one lookup per frame, so a preemptible request waits for at most one express grant of its port
and then the lookup's round robin. Both contexts together never write faster than the line, which
is below the write slot's 1.7 times line rate, so the express priority leaves slots for the
preemptible staging. The records leave in end order, so a frame waits only for the record that
ended before it. The unit test ``ingress_streams`` runs both streams at line rate with the shared
slot and measures the receive FIFO fill.

The order of the ends is known only on the port side, because the two streams cross in separate
FIFOs and either context can be held up by its own record. Suppose the admission holds the record
of express frame E1 while E2 and E3 end in the pause of preemptible frame P. The express context
then keeps E2's last word in its output stage and leaves E3 in its FIFO, while the preemptible
context is free to take P's end. Taking ends as they come would settle P ahead of E3.

So ``mts_mm_rx`` counts the frame ends of each stream, and every last word carries in
``other_ends`` the number of ends of the other stream before it, modulo 16. An express frame ends
when its last word is first offered to its FIFO, and a preemptible frame when it moves to the
closing buffer or, if it was cut as oversize, when the cut word is first offered. An express end
goes first in a cycle with both. ``mts_ingress_port`` counts the last words that each context
takes, and a last word may be taken only when the other context's count equals its
``other_ends``. In the example, P's last word carries 3 and waits until the express context has
taken E3's last word. At most nine ends of one stream are counted and not yet taken (eight in its
receive FIFO and one held by the MAC merge), so the count of 16 never wraps between the two sides.
Both counts restart with the link. The compare is made a cycle ahead from flops, to keep it off the
take path, so a last word waits at least one cycle at the head of its FIFO. The ingress never takes
the ends of both streams in one cycle, and an assertion checks it.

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
A flush drops a frame only before its issue point, the step in queue order at which a frame of a
stream is offered to FRER and any other frame simply moves on. No request is first offered during
a flush, and one offered before it stays up until FRER takes it, as the handshake requires. So the
stream table never records a frame that the flush drops, which keeps the rule that recovery sees
only frames that will be admitted. A frame past its issue point settles as usual, and admission
finishes its enqueues during the flush. Stopping it later would be wrong, because a copy can
leave its queue (a take, or a discard for a transmit reset) while later copies of its frame are
still to be enqueued, and the clear has no way to tell which copies of a half-queued frame are
still there. If its frame info write is still waiting when the flush starts, admission drops the
write and keeps the frame. That is harmless, because the rebuild resets the frame info and the
clear removes the copies before anything reads them.

The record carries the frame's receive stamps, and admission pushes the receive timestamp FIFO
entry of a PTP event message with the frame's event, after its last enqueue. We push there rather
than at the ingress because only then is the frame known to be admitted. A frame dropped at any
step, by a flush as well, leaves no entry. A frame whose enqueues end during a flush pushes its
entry, and the entries of a port follow the order in which its frames are settled.

Cell manager
~~~~~~~~~~~~

``mts_cell_mgr`` holds the free list, the link, frame info and count RAMs, the quotas and the
flush. Its top level keeps the four RAMs, so that an upset can be aimed at each of them, and shares
the frame info RAM port. Three units do the work: ``mts_cell_pool`` keeps the free list, the
allocation pool, the quota counts and the link RAM port, ``mts_cell_release`` is the release
pipeline with its splice queue, and ``mts_cell_flush`` runs the init walk and the flush sequence.

==========  ====================  ================================  ===============================
RAM         Wrapper               Word                              Users
==========  ====================  ================================  ===============================
link        single-port           next cell (10 bits)               init walk, allocation links,
                                                                    splices, refills, egress reads
frame info  single-port, two      ``frame_info_t``                  init walk, admits, egress frame
            halves                                                  info reads
count       one read, one write,  count, tail, cells of the chain,  release pipeline, init walk
            four banks            ingress port (23 bits)
==========  ====================  ================================  ===============================

The release pipeline takes one operation per cycle: an admit, the free of a dropped frame, or the
release of one copy. An admit goes first, then a free, then the releases of the egress ports in
round-robin order. Every operation passes through the same stages, so they leave in the order
taken.

=======  ==============  ===========================================================================
Stage    Cycle           Work
=======  ==============  ===========================================================================
intake   0               choose the operation, work out an admitted chain's cell count from its
                         length
0        1               a release reads the count word of its head cell
1        2               the count RAM read
2        3               the count RAM read, compare the head cell with the writes in flight
update   4               pick the newest count, write it back decremented, hand a chain that
                         reaches zero, or a free, to the splice queue
=======  ==============  ===========================================================================

The count word carries a copy of the chain's tail, its cell count and its ingress port next to the
reference count. A release then never reads the frame info RAM, whose port the egress reads and
admits share, and one read gives the splice all it needs. Because the pipeline reads and writes the
count RAM in the same cycle, the count RAM is built from the one-read, one-write wrapper. Its 1,024
words of 29 bits (23 data and 6 check bits) are far above the 4,096 bits that the wrapper keeps in
flops, so they take eight 128 x 64 register files, the same number that a bare count would take.
``mts_cell_count_ram`` splits them into four banks of 256 words, each behind a write register of
its own that holds zero unless its bank is written. Every encoder then drives the two macros of its
bank only, because one encoder driving all eight macros was too slow for the clock.

An admit writes its word in the update stage like a release, so the count RAM has one writer, and
the init walk uses the write port only while the pipeline is empty. A write lands in the RAM in the
cycle after the update, and a read returns the word as it was before the writes that land in its
own cycle and the three after. The pipeline therefore keeps the last four writes, finds in stage 2
which of them hold the same head cell, and the update stage takes the newest of those in place of
the RAM word. For example, a frame at cell 17 is admitted with a count of 7, and seven egress ports
release it in cycles 10 to 16. The first release reads cell 17 in cycle 11 and writes 6 in cycle
14, which lands in cycle 15. The second read cell 17 in cycle 12, so in cycle 15 it takes the 6
from the write in flight and writes 5, and the seventh finds 1 in cycle 20, writes nothing and
sends the chain to the splice queue. A count that reaches zero is not written back, because the
next admit of the cell writes a new word and no release of the frame can follow its last one.

Not every word written is read again, though. If the seventh release in that example came two
cycles after the sixth, it would take the 1 from the sixth one's write in flight and reach zero,
and the word that the sixth wrote would never be read. An armed error therefore goes only into the
word of an admit, and the count RAM is told which writes those are. The first release of the frame
reads that word from the RAM, because at the switch it comes far more than the four cycles of the
forwarding window after the admit: the copy still has to be enqueued, selected and have its frame
info read. The frame info RAM likewise takes an armed error only with an admit, since the zero
words of the init walk and the rebuild are overwritten before anything reads them.

A release whose read is replaced by forwarding ignores the ECC result of that read. The word it
read is stale, and the write in flight overwrites it within three cycles, so counting it would
start a flush over a word that nobody uses.

The splice queue holds sixteen chains and feeds the link RAM port, where the init walk, an
allocation link write and a splice come before a refill and the egress reads. A splice also waits
while a refill read is out, for five cycles, because it needs the list head that the refill brings
back. A release or a free is taken only while the queued chains plus the operations in the stages
that can splice stay below sixteen, so the queue never overflows and nothing in the stages ever
stalls. With no refill or allocation in the way, the queue empties at one chain per cycle. With eight
places, a refill and a few allocation link writes could hold the queue long enough that the intake
had to wait a cycle while frees and releases came in every cycle.

The init walk writes each cell's link to the next cell and starts the list at cell 0, after reset
and in the rebuild of a flush. Cells therefore leave the list in ascending order until the first
chain comes back, and since the pool holds at most four of them, the k-th cell granted (counting
from 0) is always below k + 4. The unit test checks this after a reset and after a flush.

The payload variant at its worst, 64-byte frames on four 10 Gb/s ports under multicast overload,
asks for 59.5 M releases and up to 59.5 M frees a second, 0.22 operations per cycle. The unit test
keeps a release or a free waiting in every cycle and sees one taken in every cycle, 56 releases in
56 cycles from all eight ports and 160 frees and releases in 160 cycles (``make test-cell_mgr``).

Once the intake has taken a release or a free, the chain reaches the free list within 29 cycles. It
spends four cycles in the stages and then waits behind at most fifteen chains. The queue can also be
held by a refill read that was out when the chain arrived (five cycles) and by the link writes of
the four cells in the pool, and no refill starts while the queue holds a chain. FREE_CELLS counts
the cells in the cycle after the splice, and CELLS_USED and the quota check drop them a cycle later.
At the intake a release waits for the admits and frees offered meanwhile and for at most NUM_PORTS -
1 releases of other ports. The queue fills up only in cycles in which it is held, and each of those
can cost the intake two cycles, so the intake stalls for at most 18. With no more than NUM_PORTS
admits and frees in between, a chain is back within 64 cycles of being offered
(``CELL_RETURN_MAX``). The unit test checks the 29 and the 18 on every splice and release, and the
longest seen under its traffic are 9 and 0 cycles.

The quotas are registered in the pool, so a new quota applies to the requests answered from the
cycle after it arrives, and the register block adds another cycle. A free with a cell count of
zero is dropped at the intake. Admission never sends one, because a frame that got no cell has no
chain, and splicing its stale head and tail would corrupt the list.

While a flush runs, the intake takes every admit, free and release offered in the cycle it comes,
and drops it. A dropped release reads nothing, and a dropped admit writes no frame info. If the
intake made them wait instead, a free held over the rebuild would splice cells that the rebuild
had already put on the list, and one that was never taken would keep its unit from reporting
idle. An operation already in the stages reaches the update stage but writes nothing and splices
nothing, and the splice queue is emptied. The pipeline reports idle to the flush sequence only
once its stages and queue are empty, and the rebuild then writes a zero word to every count. A
release whose count word has a double-bit error writes and splices nothing either, and starts the
flush.

Queues
~~~~~~

``mts_queue_mgr`` keeps one descriptor ring per queue in a single SECDED RAM with one port, and
the head of every queue in flops, so that transmission selection never waits for a RAM read. The
RAM port serves the init walk, then read-backs, then enqueue writes, then refills.

Every head waits as a ring code word, the 23-bit descriptor with its six Hsiao check bits. A head
that enters an empty queue is encoded from the enqueue, just as the ring encodes its write. A
refill keeps the raw word that the ring returns, error and all, which we rebuild from the raw data
and the syndrome. Each head word has its own decoder in ``mts_queue_heads``, and selection and the
take only ever see the corrected output. One upset in a waiting head therefore changes no choice,
no byte and no cell pointer. A head whose word is uncorrectable is hidden from selection in the same
cycle, then withdrawn and counted (one a cycle, lowest queue first), and it starts a flush. Its queue stays stalled
until the flush clears it. The uncorrectable flag gates the head's valid bit, the last input of the
choice, so it is not built from the single-bit matches. Every Hsiao column has odd weight, so the
syndrome has the parity of the whole word, which is found beside the syndrome, and the flag is a
nonzero syndrome of even parity or an odd one that names no bit. At 23 data bits the odd syndromes
that name no bit are the three unused columns of weight five (3b, 3d and 3e), and among odd
syndromes those are exactly the ones with the top three bits set and a low bit set, so the flag
needs no table. The valid and refill flags of the heads are held in three copies with a
vote, because one flag flipped on would show a stale ring word as a head, and its copy would then be
sent and its cells released twice.

The take is where the specification counts the descriptor as read, so that is where we decode the
head word once more and count its error. A head that came from the enqueue was never read from
the ring, so its take also asks for a read-back of its ring word, and the take counts once with the
worse of the two results. Every enqueued descriptor is then read from the ring exactly once, and a
ring upset counts the same whether or not its copy met an empty queue. For example, an injected
check bit error in the descriptor of a copy that enters an empty queue is found by its read-back.
Takes of several ports can meet in one cycle, so the events are summed into a register and sent
to the counters one a cycle.

Each port has one read-back slot. Read-backs go round robin ahead of every other access, so a slot
is issued within eight cycles, and a port takes at most once in eight cycles because selection
holds for seven cycles after each commit. A read-back also goes ahead of the enqueue, which waits
a cycle with ``enq_ready`` low, so the slot just freed by the take cannot be rewritten before it is
read. Every take costs the port one read, a refill or a read-back. At the worst frame rate the port
is busy in about 0.44 of the cycles on the payload variant (four minimum frames per 36 cycles, each
with three enqueue writes and at most one take per port) and 0.18 on the bus variant.

The flags that mark a head from the enqueue are held in three copies, since a flipped flag would
add or drop a read-back and its count. In ``mts_egress_select`` the length and R-TAG action of each
head are registered for the fit pipeline in three copies with a vote, because a plain register
there would again let one upset change a fit. The valid bit of each head, the ring pointers and
counts, and the later fit stages, which hold values derived from the head for one cycle, are plain
flops.

FRER
~~~~

``mts_frer`` reads a stream's state, decides, and writes it back in a two-cycle loop, so it takes a
frame every two cycles. That is far more than needed, since even the payload variant ends at most
0.11 frames per cycle. A frame of the same stream that follows in the next slot gets the state
through a bypass. The scrubber's corrections go through the same pipeline, which is the only writer
of the table, and are dropped if the entry was written after the scrubber read it.

The loop is tight because a frame in the next slot reads the result of the frame before it in the
same cycle in which that result is written. We therefore do all the arithmetic on the sequence
number in the data cycle, once against each source of the state (the RAM word and the two bypass
registers), and choose the finished values afterwards. For every source the data cycle finds the
sequence delta and its class, the history bit of an older frame, the history with that bit set,
the history shifted for a newer frame, and whether the reset timer has run out. The recovery stage
then only decides between these registered values and picks the next entry and counters.

Which source a frame takes is found a cycle before its data cycle, from the state that the two
bypass registers will hold and the stream of the operation that comes next. A frame in the slot
right after one of its own stream hits the result that the recovery stage writes in that cycle.
The select of the several hundred forwarded bits then comes straight from a register. The table is
read in every free slot whether or not an operation takes it, so the frame request from admission,
which arrives late in the cycle, reaches only the last select of the read address.

Statistics counters
~~~~~~~~~~~~~~~~~~~

Every 32-bit counter in ``mts_csr_counters`` adds in two 16-bit halves. The low half adds the
increment and registers its carry, and the high half adds that carry in the next cycle. A read
adds a pending carry back in after the address select, so it returns exactly the value that a
single 32-bit adder would hold, and software cannot tell the two apart. The 64-bit byte count is
two such counters with one more registered carry between them. For example, a count at 0x0000_FFFF
that takes one more event holds 0x0000 with a pending carry for one cycle, and a read in that cycle
returns 0x0001_0000.

Egress
~~~~~~

``mts_egress`` commits to a frame only when the previous copy's last word has left the reader, so
it never decides a whole frame ahead. It chooses from the head cache in ``mts_queue_mgr``, which
keeps every queue head in flops as a checked code word, so no RAM read sits in the decision.
The fit check adds its backlog, kept as a duration that counts down with the clock, to the current
time and the frame's wire time, and compares the sum with the close time of the class. Holding the
backlog as a duration rather than an absolute time means a clock step cannot freeze the port.

Each port has two readers, one per transmit stream, and one selection. The selection runs the fit
check for all eight classes as before and then picks twice from the classes that fit: the highest
express class for the express reader, and the highest preemptible class for the preemptible
reader. A class's stream is its MM_CLASS_PREEMPT bit. When both readers are free and both streams
have a class ready, the express one commits first and the preemptible one a selection later, so the
port takes at most one copy from the queue manager per cycle, exactly as before, and the queue
manager needs no second take port. While the MAC merge hold is set, no preemptible class is
picked. While the transmit domain is in reset, only the highest class with a head may go, in
whichever stream it is, so the discards run highest class first, one at a time, and a busy reader
makes the lower classes wait.

The head valid bits are the last inputs of the choice to settle, because each one waits for the
SECDED check of its head word in ``mts_queue_mgr``. The selection therefore folds every other
condition of a class (fit, gate, stream, MAC merge hold) into a mask from its own flops and makes
the choice a one-hot pick per class. The valid bits meet the masks in the pick, and the pick drives
the AND-OR selects of the committed descriptor and of the backlog's wire time directly, with no
class index in between. Whether a stream sends is found from the ready classes beside the pick.

Both streams share one projection in commit order. The backlog of release 1.0 becomes F, the time
at which the line is free of every committed frame, and ``mts_egress_projection`` keeps three more
times beside it: X, the end of the last express frame, and S and E, the start and end of the last
preemptible frame. All four are durations from now in 2^-16 ns, kept by ``mts_egress_countdown``,
which is the backlog loop of release 1.0 in a module of its own: a low and a high half with the
carry taken a cycle late, so no chain in the loop is longer than 16 bits. Every class while
preemption is not active starts at F, as in release 1.0, and a preemptible class at the later of F
and T_P. T_P is T plus ``PRE_RELEASE_EXTRA``, because the preemptible editor waits for 16 more
words than the express one before it starts a frame. An express class while
preemption is active starts at max(T, X, min(E, max(S, T) + B)). S counts down to the floor T
like F and X, so its countdown holds max(S, T) and we only add B, which follows the setting in force.
None of the four counts down in the cycle of a commit.

The express start comes out of three register stages (max(S, T) + B in 16-bit halves, the carry
with saturation, then the three compares of the maximum side by side), so it meets the backlog of
its own cycle in the fit check like F does. The later of F and T_P is taken from the F of a cycle
earlier and registered, so it too meets the fit check in step with F. A preemptible class is
checked against its close time
and the next hold time in the same slack pipeline, the next hold time being a ninth lane beside the
eight close times. When a preemptible class is chosen and F was below T_P plus two increments in
the cycle before, F is loaded with T_P plus one increment, so the frame is placed at T_P at most one
increment late and F never moves earlier. A preemptible commit loads S from F in its commit cycle,
and S stands still in the cycle that loads E, so E - S stays the wire time. Its other updates, and
those of an express commit, come three cycles later: the first step adds in 16-bit halves, the
second takes the carries in and saturates, and the third loads X, E and F. An express commit with
preemption active uses the express start and E of two cycles before its choice, so its updates are
up to seven cycles late, which only ever makes the projection later. With preemption active the
selection therefore waits two more cycles after a commit (nine in all) before it commits again,
and it waits nine cycles after a change of the setting in force or of a class's stream, after a
hold that stops E, and after that hold's charge, so no check in flight uses stale times. The
projection flags a change of the setting a cycle ahead, but a class's stream is seen only in the
cycle in which it changes, while the fit stages still hold checks made under the old stream. The
selection therefore makes no choice in that cycle either and counts the nine cycles from it.

When the hold sets while E is later than now, or while a preemptible commit is still on its way
to E, E and F stand still from that cycle on and take the cut's cost C once. E takes it as a grow
of its countdown and F as a load of F + C, and both wait until no commit update is under way,
because a load in the same cycle would overwrite the charge. The charge is made two to five cycles
after the hold sets, and the restart at the hold keeps new commits off meanwhile. An express frame
committed while the hold stops E goes out ahead of the held remainder. Its updates move E to the
later of E and its own end, plus C, and F to the later of F and that E. Both ends and F are compared
in the second update step, so the load only picks the result. Every class express with preemption not
active leaves E at zero and X, S unused, so F is the release 1.0 backlog, exactly.

The readers share the port's buffer read slot, the frame info and link reads and the release path
through ``mts_egress_share``. A request goes to the reader whose copy was committed first, and
otherwise to the express reader, and keeps its grant until it is answered, so a request that
waits for its slot never changes under the buffer. The answers come back in grant order, so a queue
of reader numbers per path (two deep for frame info and links, four for the buffer) sends each one
home.

Every metadata word carries the port's commit number modulo 16 (``commit_seq``), and the port side
starts frames in that order. We number the metadata words rather than the commits: a reader loads
its metadata word only when the other reader has no earlier copy still waiting for its own, so the
numbers follow the commit order and have no gaps, even when a flush drops a copy before its first
word. For example, with express copy E committed after preemptible copy P, E's first buffer word
may be staged first, but E's metadata word waits until P's is in its FIFO, and P gets number n and
E n + 1.

A change of a class's stream blocks the class at once. The egress counts the copies of each stream
that are in its FIFO or on the line (a commit adds one, a frame end returned by the port side or a
copy dropped before its metadata word takes one off), takes that count for the old stream at the
change and counts it down with the old stream's frame ends. The class moves when it reaches zero,
so its later frames cannot pass its earlier ones. A frame end and a dropped copy can come in one
cycle, and both count. A dropped copy is always the newest of its stream, because it never left
the reader, so it counts against a waiting class only if it was already in the reader at the
change. For example, class 2 waits for one preemptible frame on the line, and a class 1 copy
committed after the change and then flushed leaves class 2 waiting for that frame's end. The count is per stream, not per class, so the
change may also wait for frames of other classes committed before it. While the transmit domain is
in reset every count is cleared and a change applies at once, because the port side drops the
frames of both streams.

A flush and a transmit reset act on both readers as they did on the one reader of release 1.0:
each reader cuts or discards its own copy, and the drop events of the two readers reach the
counters one per cycle, a pulse that meets one of the other reader waiting a cycle.

A copy counts as sent only when it has left the line, so each stream keeps a list, in order, of
its copies from the cycle their end word enters the FIFO to their frame end. An entry holds two
bits, whether the copy counts in TX_FRAMES (a cut copy was counted by its flush already) and
whether it also counts in DROP_UNCORRECTABLE. A frame end takes the oldest entry and counts it. A
transmit reset clears the lists, and the entries that would have counted go to DROP_LINK_DOWN,
one event per cycle from a pending count. The lists are 32 deep, enough for the shortest cut
copies (three words) filling the preemptible FIFO behind the editor and the MAC. On the port side
a frame end waits until the MAC flags the cycle in which the last FCS octet is on the line, so a
reset that cuts the FCS off the line drops the end as well. On GMII that is n + 4 cycles after the
MAC takes a last word of n bytes, or n + 12 when the word also opens its mPacket, as a continuation
of one word does, and on XGMII it is 2 or 3 cycles after. For example, a transmit reset with a 64-byte copy whole in the express FIFO and a 1,000-byte
copy half read counts both in DROP_LINK_DOWN, the first from the list and the second from its
reader.

Transmit
~~~~~~~~

``mts_tx_editor`` works on 64-bit words in both variants. Ahead of its commit point it inserts or
strips the R-TAG and pads short frames. It lets a frame into its fixed-latency path only when the
edit buffer and the FIFO hold enough of it that the path cannot run dry, and raises the commit event
as the first word goes in. The transmit timestamp comes back from the core before the
correctionField reaches the adder, because the path is longer than the round trip. Along the path
the editor checks the stored FCS over the bytes as received, adds the residence time, and clears a
UDP checksum, and the MAC appends the new FCS.

When a flush cuts a copy that the egress is reading, the egress lets out the buffer words it has
staged and closes the copy with one FIFO word marked cut. The cut word holds no stored byte, and the
editor ends the copy with up to eight zero bytes in its place. The metadata word waits for the first
buffer word, so even a copy cut at once carries its Ethernet header and no runt of bare zero bytes
reaches the line. The editor drops the stored FCS bytes among the words read, as for every copy, and
adds the zero bytes without padding, but only up to where the whole copy, edited and padded, would
have ended ahead of its FCS. The cut copy is therefore never longer than the whole copy, and it is
marked aborted. For example, a cut that leaves unread only the last stored word of a 74-byte copy,
which holds two of its FCS bytes, gives the 70 data bytes and no zero byte. The word that holds a
frame's last byte waits for the frame's last stored word or its cut word, even when the words before
already hold all of its data bytes and that word holds only stored FCS bytes. A frame cut short at
its source, where the next metadata word shows up in place of a data word, ends at that metadata
word and is filled with zero bytes up to the end of the whole copy, edited and padded, because
``comp_left`` still holds the rest of it. The feed runs until the last word of the frame in the edit
buffer. The gap timer still runs for the whole copy, so the time from commit to the next frame is
unchanged. A cut copy brings fewer words than its length announces and may never reach the release
level, so the editor also releases a frame once its end word is in the FIFO. Each transmit FIFO
flags a last word or a metadata word in hand for this. The flag is registered, shows a new word one
cycle late and drops in the cycle after the word is read.

On XGMII the reader takes one FIFO word a cycle, the same rate at which the path takes edited words.
Each copy is led by a single metadata word, and the FIFO word is wide enough to carry the 48-bit
residence stamp beside the frame's metadata, so a copy never needs more FIFO words than it has
cycles on the line. For example, a stripped copy of 1,129 bytes takes 143 words in the FIFO (one
metadata word and 142 stored words) and 143 cycles on the line. A frame boundary costs the reader no
further cycle. The accumulator is zero above its count, so the emits of a frame's last words add its
padding themselves, and the next frame's first stored word enters the accumulator in the cycle in
which the frame before emits its last word. The edit buffer therefore keeps the lead it had at the
commit, and a frame on an idle line is released by the same rule as any other. That rule asks for
five edited words (or all of them) and for 13 words in the edit buffer and the FIFO together,
because an edited word that the reader has already made serves the path as well as a stored word
still in the FIFO.

MAC merge transmit
~~~~~~~~~~~~~~~~~~

Each port has two transmit FIFOs and two ``mts_tx_editor`` instances, one per stream, and
``mts_mm_tx`` between them and the MAC. An editor no longer commits on its own. It raises a start
request with the head frame's commit sequence number when its release rule is met, and commits
only in the cycle of a grant. The merge sublayer keeps a model of the line, a count of the cycles
until the MAC can take a new first word, and grants when that count is at most the editor's path
length (16 cycles). The first word then reaches the MAC exactly when it goes idle, so the commit
event still comes ``TX_EVENT_TO_SFD`` ahead of the SFD or SMD-S, as in release 1.0.

Grants follow the sequence numbers. A request is granted when it carries the next number, or when
the other stream holds no frame at all, which keeps a source that numbers nothing (every number 0)
running as before. The express editor keeps its fixed path, and the merge sublayer only forwards
its words. The preemptible editor's path is a queue that the merge sublayer pulls. Before the first
cut the pulls come at the MAC's own pace, so the frame leaves as if the path were fixed, and after a
cut the queue, then the edit buffer and the FIFO simply fill up.

Waiting preemptible frames leave back to back, so the next one is granted while the frame before
is still on the line, timed by the line model like any grant. This is safe once nothing but the
hold can cut the frame on the line. An express frame that comes earlier in commit order than the
next preemptible frame has been granted already, and a later one cannot start ahead of it. So we
grant early only while the frame on the line has no cut chosen and no verify or respond mPacket
or change of the active state or addFragSize waits. Those still get their gap between frames. Up
to two grants are held (``NextDepth``), since a 64-octet frame on XGMII takes 11 cycles against the
16-cycle path. A held grant keeps its own count to the first word and takes over the frame state
in the cycle in which the frame before hands its last word to the MAC, so its SMD-S still comes
``TX_EVENT_TO_SFD`` after its commit event. While a grant is held we cut nothing. The hold then
lets the frame on the line end whole, which happens within 16 cycles and before the granted frame
starts, and cuts the granted frame at its first allowed octet. Cutting the frame on the line would
let the granted frame start while a frame is paused, and holdAdvance does not change, because the
last frame granted before the hold is still the last one on the line.

For example, three preemptible frames of 64 octets that wait on XGMII are granted 11 cycles apart.
The third grant comes while the first frame is still on the line and the second is held, and each
/S/ follows the one before by 11 cycles.

When an express frame is next in order while a preemptible fragment is on the line, the merge
sublayer picks the cut at once. The fragment's mCRC, the 12 idle octets and the express frame's
path fix the latest octet that still lets the express frame be granted in the next cycle. On GMII
that is the fragment time so far less 23 octets. On XGMII it is the end of the word pulled two
cycles before, because a fragment that ends anywhere in a word frees the line in the same cycle.
The cut is that octet, raised to the minimum fragment or to the first octet the MAC has not yet
pulled, and lowered so that 60 frame octets are left. If no octet lies between those bounds the
frame goes on whole. Under a hold the cut is the first allowed octet. A cut inside a word leaves
the rest of the word in a 16-byte realigner, so every word of the continuation but the last is
full, which the XGMII MAC needs. The continuation starts when the line is idle, no express frame is
next and the port is not held.

The chosen cut is dropped at every preemptible grant, frame end and link down, so it never outlives
its frame. A link down of either transmit FIFO, which is how a core reset reaches the port side,
clears the preemptible frame exactly as a transmit reset does (realigner, cut, pause, frame and
fragment counts), and the MAC ends the mPacket on the line aborted when its next word is missing. A flush-cut copy can end ahead of its cut, and one that ends inside the cut's word ends
there, aborted, at its end or the cut, whichever is first. A runt continuation would break the size
rules, and the whole word could still be on the line when the express frame's first word arrives.

For example, on GMII at addFragSize 0 an express frame that becomes next 30 octets into a long
preemptible frame cuts it after its 60th octet, the minimum fragment, and one that becomes next
just after a 123-octet remainder has started waits for the whole remainder.

Verify and respond mPackets are built in the merge sublayer (seven full words of zeros and one of
four bytes, ending with the mCRC). They are sent only while no preemptible frame is under way and
the line is idle, and are counted in the line model like any mPacket. The verify timer counts
milliseconds with a prescaler of 125,000 transmit cycles on GMII and 156,250 on XGMII, so no
multiplier is needed.

A reset of the receive domain alone must restart verification too. The transmit side learns of it
from the read link of the crossing that carries the verify and respond toggles. That link is a
register in the transmit domain, drops for a receive reset of any length (the handshake catches
even a one-cycle reset) and drops for nothing but a reset of either side. While it is down the
verify state machine stays in INITIAL, so once the receive side is back the next verify mPacket
goes out as soon as the line is free, rather than one verify time later. Frames and an mPacket
already on the line are not touched.

The MACs send the SMD from the first word's kind and counts, keep a second CRC register for the
preemptible frame that a continuation loads at its start, and end a word marked mcrc with the CRC
XORed with 0xFFFF0000 in zlib's terms.

The configuration crosses into the transmit domain as a held register and a toggle
(``mts_cdc_event``). It is sent on every change and again every 64 core cycles, so a value sent
while the transmit side was in reset arrives soon after its link is up. The status goes back the
same way, and the frame ends and continuation counts cross as events. Every one of these
crossings, like the two commit events and the two stamp returns, is gated by its FIFO's link state.
The hold crosses through a two-stage ``mts_sync``.

The preemptible FIFO is twice as deep as the express one (32 words), and the preemptible editor's
release level is the express level plus 16 words (20 words on GMII, 24 on XGMII). The express reader
can hold the read slot for at most its own FIFO's depth in a row before that FIFO is full, and the
extra words cover that run while the preemptible frame is on the line.

Time base
---------

``mts_ptp_clock`` keeps the PTP time as 64 bits of ns and 32 bits of fraction, and adds the
increment every cycle. No add in the design is wider than 32 bits per cycle, so the count is carried
in 32-bit parts through pipeline registers. A second count, the residence clock, takes the same
increment but is never set or stepped. Every timestamp captures both. The PTP stamp goes to software
and the residence stamp into the frame's metadata, and the correctionField gets the difference of
the two residence stamps. If software steps the clock by 1 ms while a Sync is queued, its correction
does not change.

Each port has a transmit capture and a pairing queue for each stream, so every stamp goes back to
its own editor and pairs with its own reader's PTP information. The two streams share the port's
transmit timestamp FIFO. A preemptible entry captured in the same cycle as an express one waits one
cycle in a register and enters right after it.

Gates
-----

Each port's gate control list is kept in three RAM copies in ``mts_gcl_store``, read in lockstep and
voted. A read that finds a disagreement writes the voted word back to all three. One arbiter serves
the gate engines' fetches, APB and the scrubber. The open-run pass and the admin copy-back are the
jobs of the store's writer, which reaches the copies through the same arbiter.

A read takes four cycles from its grant, and a tag travels with it down the pipeline to say whose
read it is (which port's fetch, the sequencer, a register read or the scrubber). If that tag were
lost to an upset, an engine would wait for its entry forever, so we keep the request register,
the four tag stages, the word held for the slower readers and the pending write-back as one TMR
register. Each RAM copy is driven by its own vote of the request, and each stage takes the vote of
the stage before, so a flipped bit is gone at the next stage.
For example, a flip of the valid bit of copy 1 while port 3's fetch sits in the array stage still
gives port 3 its entry in the cycle it expects, and TMR_GCL counts one.

The writer needs the same treatment. With one sequencer, a flipped bit in its index or in the
list it holds during a precompute went into the write request of all three RAM copies, so the
vote could not repair it. We now keep three ``mts_gcl_precompute`` instances. Each holds the whole
job state (about 6,700 bits, most of them the 64-entry list under precompute), votes the three
states itself, and computes its next state and its RAM copy's write address and data from that
vote. A flipped bit in copy 2's list during the backward pass is therefore outvoted in copies 0
and 1 as well as in copy 2 itself, every RAM copy gets the right word, and TMR_GCL counts one. The
arbiter and the engine handshakes take copy 0's outputs, as the rest of the shared logic does.
This triples the store's writer flops, which is most of why the store grew from about 41,000 to
about 138,000 cells.

For frame preemption each stored word also carries the entry's operation, the hold in force during
the entry and the run to the next Set-And-Hold-MAC entry, which makes it 219 bits wide. That still
fits one 256-bit macro column, so each copy keeps its four 256 x 256 macros on the bus variant and
two on the payload variant. The writer works out the hold and its run in the passes it already
makes, so a precompute takes no more cycles. The operations and holds of the list under precompute
add about 300 flops to each writer copy, and synthesis of the store alone at the slow corner went
from about 139,000 to about 160,000 cells. The forward scan records the hold that each entry
leaves, and the last one of the cycle for the entries ahead of the first Set-And-Hold-MAC or
Set-And-Release-MAC entry. The backward passes treat the hold run as a ninth class whose gate only a
Set-And-Hold-MAC entry closes. We store the resolved hold rather than let the engine track it from
the operations, because after a time step the engine jumps into the middle of the list and would
otherwise need the history of the entries before its place.

The writer picks its next job in a fixed order. A copy-back whose port also asks for its
precompute goes first, since both use that port's admin bank. A precompute comes next, so a
ConfigChange never waits behind the copy-backs of other ports. Other copy-backs follow in round
robin. Taking them lowest port first, as we did before, let a stream of changes on low ports hold
a high port's copy-back, and COPY_BUSY, without a bound.

The writer's grant comes late in the cycle, behind the gate engines' fetch requests and their vote,
and its job pick comes late behind their copy-back and precompute requests. The writer therefore
works out every value that a grant moves from its own flops, and the grant only selects it. A
copy-back moves its index on in the cycle after its read is granted, while the read is under way,
and writes the entry below the index. The second backward pass steps its index and open runs in the
cycle after each write. An idle writer loads the start values of a precompute in every cycle,
because a copy-back reads none of them, so the job pick only sets the port, bank and step. None of
this changes the length of a job.

The init sequence and the register response are triplicated too. At reset the init walk writes
zeros to every word of all three copies, and a single flag that said it was running would start it
again after one upset and clear every list at once. Its flag and address are therefore one small
TMR register. A register read needs no busy flag of its own, because it is in progress exactly
while its tag is in one of the four tag stages, so we take busy from the voted tags. The answer
(its valid flag, the refusal and the read word) is a TMR register as well, so one upset can neither
give a second answer nor hold off the next access.

Several TMR events can meet in one cycle: a read that found the RAM copies disagreeing, and a
mismatch of the read pipeline, writer, init or response copies. The store owes the extra ones and
sends one per cycle.
The owed count is sized for 1,024 events on the bus variant, the most that one upset per cycle
can pile up, and an assertion checks that bound.

``mts_gate_ctrl`` holds the gate engine in three copies. It exports the voted gate states and, for
each class, the absolute time at which the gate closes. Because a gate can stay open across many
short entries, a backward pass at config change stores in each entry how long every gate stays open
after it. For example, with seven entries of 5 us that open class 0 and then a closed entry, entry 0
stores 30 us for class 0, so in entry 0 the class closes 35 us after the cycle start and a 12.3 us
frame fits.

The close times are formed from the voted engine state in two register stages, as many as the gate
states pass through, so both change in the same cycle. The first stage adds each class's open run
to the end of the running entry. Beside the add it compares bits 63:16 of the result with those of
the limits that a pending change sets (the change time, or the cycle end of an extended cycle, and
the change time less the extension for a saturated run). It compares the entry end as it is and
with each carry of the run into it, and the run's carries pick the answer. The second stage then
compares the low 16 bits and picks the close time or the time it is cut to. A 64-bit compare in
the second stage, with the select of every lane's 64 bits behind it, is too long for the clock at
full size.

The engine loads the entry's hold and hold run with its gate states. The voted hold then passes one
more register in the gate control, because it crosses into the transmit domain and a crossing must
start at a flop, so it reaches the port's MAC merge sublayer one cycle after the gates. While the
engine looks for its place after a time step it shows the hold set, as it shows the gates closed.
The next hold time is built in the same two stages as the close times, as a ninth lane whose gate is
open in every running entry and, for the cut at a pending change, in the new list's entry 0 unless
that entry holds. The egress uses the next hold time as the limit of its preemptible classes.
GATE_ENABLE reaches the gate states, the close times and the next hold time in the same cycle, so no
cycle shows the list's gates with the times of a disabled port or the other way round, and the hold
follows a cycle later.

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

An extended last old cycle runs the list as 802.1Q does, past the point where the cycle time cuts
it. The precompute therefore stores each entry's end from the cycle start uncut, and all ones for
the last entry of the list. The engine cuts an entry that reaches the cycle time at the cycle end
itself, from a flag it registers while the entry waits to be loaded, and keeps the entry's uncut end
beside it. When a cycle reaches its end with the change pending and within the extension, the engine
switches to the uncut end and goes on through the rest of the list, whose next entry the cut entry
fetched while it ran. The stored open runs wrap into the next cycle, which an extended cycle never
reaches, so the gate control stops every close time at the cycle end until then and uses the end of
the running entry after it. The engine knows that a cycle is extended from its first cycle on,
because it also compares the change time with the end and the extension limit of the cycle after the
running one.

Triple modular redundancy
-------------------------

Each TMR copy (each gate engine copy, each time base copy and each copy of the list store's read
pipeline, writer, init sequence and register response) is a module instance of its own,
holding its register, its own voter over the three copies' outputs, and its own next-state logic
fed from that voter. An upset in one copy is outvoted at once and overwritten in the next cycle.
A gate engine copy builds its next state twice, once from its voter and once from a second voter
of its own whose hierarchy synthesis keeps. The first build drives the cycle and entry times of
the register and the second the rest, so no voted bit or boundary decision loads every
next-state select, which at full size had missed the clock.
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
is what keeps a late release from freeing a cell that already belongs to a new frame. The counters
take the copies lost at the clear from the descriptors each queue holds, not from its level,
because the places reserved by a frame that admission drops for the flush are not copies. Such a
frame has no copy in any queue and counts at its ingress. Tables and schedules survive a flush. The state of the flush sequence, the init done flag and the walk flag
are held in three copies with a vote, and FLUSH_BUSY and the clear of the queues are decoded from
the vote, because one upset there could hold every table access off for good or start a walk over
live cells.

A frame under reception at the flush is cut at once and its cells are left to the rebuild, but
the ingress goes on taking its words in discard mode and sends its record only at its last word,
with no cells and its whole length, so RX_BYTES matches the line. Its lookup answer is dropped
when it arrives. The ingress is idle for the flush as soon as the frame is in discard mode, so a
long frame does not stretch the flush.

Statistics, configuration registers and the other control flops are not hardened, and
doc/interface.rst says what an upset there can do.
