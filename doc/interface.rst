mts switch interface
====================

The mts switch is a store-and-forward, time-triggered Ethernet switch with 802.1Qbv gates held in
triple modular redundancy, 802.1CB replication and elimination, exact residence-time correction for
PTP event messages, and a shared packet buffer protected by Hsiao SECDED. Software sees it through
an APB3 register port and a level interrupt. Both tops share one core, ``mts_switch_core``, and
differ only in their port MACs and sizes.

This page is what a testbench or a driver may rely on. Where it names a latency as a constant (for
example ``GATE_LATENCY``), the value is in the table of fixed latencies at the end, and the
designers keep that table in step with the RTL.

Variants
--------

=======================================  =====================  ======================================
Parameter                                ``mts_switch_bus``     ``mts_switch_payload``
=======================================  =====================  ======================================
Ports (``NUM_PORTS``)                    8                      4
Port interface                           GMII, 1 Gb/s, 125 MHz  XGMII, 10 Gb/s, 156.25 MHz, 64-bit SDR
Buffer word lanes (``BUF_LANES``)        1                      4
Buffer words (``BUF_DEPTH``)             8,192                  4,096
Words per cell (``CELL_WORDS``)          8                      4
Cell size                                64 bytes               128 bytes
Descriptors per queue (``QUEUE_DEPTH``)  32                     64
=======================================  =====================  ======================================

Both variants have 1,024 cells, eight traffic classes per port (class 7 has the highest priority),
a forwarding database (FDB) of 128 sets with four ways each, 64 streams with a recovery history of
up to 32 frames, and gate control lists of 64 entries per port. The core clock runs at 533 MHz.

Ports
-----

Per-port signals are packed arrays indexed by port, ``[NUM_PORTS-1:0]`` for single bits and
``[NUM_PORTS-1:0][W-1:0]`` for wider ones. The reset column gives the value an output holds while
the domain that drives it is in reset.

=================  ===  ==========  ============  ======================================================
Port               Dir  Width       Clock domain  Reset value and notes
=================  ===  ==========  ============  ======================================================
``clk``            in   1           core          533 MHz core clock
``rst_n``          in   1           core          asserts asynchronously, active low
``rx_clk[p]``      in   1 per port  receive p     recovered clock, asynchronous to every other clock
``rx_rst_n[p]``    in   1 per port  receive p     asserts asynchronously, active low
``tx_clk[p]``      in   1 per port  transmit p    GMII ``gtx_clk`` or XGMII transmit clock
``tx_rst_n[p]``    in   1 per port  transmit p    asserts asynchronously, active low
``psel``           in   1           core          APB3 select
``penable``        in   1           core          APB3 enable
``pwrite``         in   1           core          APB3 write
``paddr``          in   16          core          byte address
``pwdata``         in   32          core          write data
``prdata``         out  32          core          0
``pready``         out  1           core          0, so no transfer completes during a core reset
``pslverr``        out  1           core          0
``irq``            out  1           core          0, level, high while any unmasked interrupt status bit
                                                  is set
``gate_state[p]``  out  8 per port  core          0xFF, voted gate states of port p, bit n for traffic
                                                  class n
=================  ===  ==========  ============  ======================================================

The bus variant adds the GMII signals. Byte 0 of a frame is the first byte on the line.

=================  ===  ==========  ============  ========================================
Port               Dir  Width       Clock domain  Reset value and notes
=================  ===  ==========  ============  ========================================
``gmii_rxd[p]``    in   8 per port  receive p
``gmii_rx_dv[p]``  in   1 per port  receive p
``gmii_rx_er[p]``  in   1 per port  receive p     counts only while ``gmii_rx_dv`` is high
``gmii_txd[p]``    out  8 per port  transmit p    0x00
``gmii_tx_en[p]``  out  1 per port  transmit p    0
``gmii_tx_er[p]``  out  1 per port  transmit p    0
=================  ===  ==========  ============  ========================================

The payload variant adds the XGMII signals. Lane n is ``xgmii_*d[p][8n+7:8n]`` with its control
bit ``xgmii_*c[p][n]``, and lane 0 carries the earliest byte.

================  ===  ===========  ============  =======================================
Port              Dir  Width        Clock domain  Reset value and notes
================  ===  ===========  ============  =======================================
``xgmii_rxd[p]``  in   64 per port  receive p
``xgmii_rxc[p]``  in   8 per port   receive p
``xgmii_txd[p]``  out  64 per port  transmit p    0x0707070707070707 (idle in every lane)
``xgmii_txc[p]``  out  8 per port   transmit p    0xFF
================  ===  ===========  ============  =======================================

Every reset asserts asynchronously and is released through a two-stage synchronizer in its own
domain. A domain therefore leaves reset at the second rising edge of its clock at which its reset
input is high, and the first cycle after the release is the cycle that this edge starts. The reset
of one domain alone is described under Resets.

Registers
---------

The register port is an APB3 slave on the core clock with a 16-bit byte address and 32-bit data.
Registers are word aligned and ``paddr[1:0]`` is ignored. A write completes in its first access
cycle and a read after ``APB_READ_WAIT`` wait states, except where a section below says that an
access waits (PTP commands, and the FDB, stream table and gate control list groups). A read
returns the values that the registers hold in the cycle in which it starts, and completes
``APB_READ_WAIT`` cycles after that cycle. It starts in its first access cycle, or, if the access
waits (a table read during the init sequence, for example), in the first cycle in which the reason
for the wait is gone. A read of TS_RES_NS pops its FIFO in the cycle in which the read starts, and
the high word capture of a RX_BYTES_LO read happens in the cycle in which ``pready`` is high.

During the init sequence after a core reset, every access to 0x0200 to 0x03FF (the FDB and stream
table blocks, unlisted offsets included) and to the gate control list registers of the ports below
``NUM_PORTS`` waits with ``pready`` low until INIT_DONE is set, reads and writes alike. Every other
register answers as usual from the first cycle after the release of ``rst_n``, PTP_CMD with its own
wait included. A CMD.FLUSH write before INIT_DONE completes and does nothing.

A command write sets its busy bit from the cycle after the write completes until the command has
finished, so a read that follows the write never sees the command as done before it has started.
This holds for FLUSH_BUSY after a CMD.FLUSH write with FLUSH set, for FDB_STATUS.BUSY after an
FDB_CMD write with OP 1 to 5 and for STREAM_STATUS.BUSY after a STREAM_CMD write with OP 1 to 3. A
CMD.FLUSH written while a flush runs starts no second flush, and FLUSH_BUSY then clears with the
running one.

Addresses that are not listed, fields that are not listed and the registers of ports at or above
``NUM_PORTS`` read as zero and ignore writes, without an error. ``pslverr`` is raised only for the
refused gate control list writes described under Scheduled traffic, for a refused MM_VERIFY_TIME
write and for transfers cut by a core reset (Resets).

======  =================  ====================================================
Access  Read returns       Write
======  =================  ====================================================
RW      the stored value   stores the value
RO      the current value  is ignored
W1C     the current value  clears every bit written as 1
WO      zero               starts the action of every bit written as 1
RC      the current value  is ignored, and the read pops the FIFO it belongs to
======  =================  ====================================================

Counters are 32 bits wide, wrap from 0xFFFF_FFFF to 0, are not cleared by a read and return to
zero only on a core reset (stream counters also on a stream reset command). The receive byte count
has 64 bits. A counter that is read in the cycle in which it counts returns the value before the
count, and the count is kept.

======  =====  ================================================================
Base    Size   Block
======  =====  ================================================================
0x0000  0x100  global control, status, interrupts, error counters and injection
0x0100  0x100  PTP clock and residence clock
0x0200  0x100  FDB access
0x0300  0x100  stream table access
0x0500  0x200  timestamp FIFOs, 0x40 per port
0x1000  0x800  port configuration, 0x100 per port
0x2000  0x800  gate control lists, 0x100 per port
0x3000  0x800  port counters, 0x100 per port
0x4000  0x100  queue drop counters, 0x20 per port
======  =====  ================================================================

Global registers
~~~~~~~~~~~~~~~~

========  ==================  =====  ============  ======  ===========  ==================================
Offset    Register            Bits   Field         Access  Reset        Meaning
========  ==================  =====  ============  ======  ===========  ==================================
0x000     ID                  31:0                 RO      0x4D54_5300  "MTS" in ASCII, then 0
0x004     VERSION             31:16  MAJOR         RO      1
0x004     VERSION             15:0   MINOR         RO      0
0x008     VARIANT             3:0    NUM_PORTS     RO      8 or 4
0x008     VARIANT             7:4    BUF_LANES     RO      1 or 4
0x008     VARIANT             11:8   CELL_WORDS    RO      8 or 4
0x008     VARIANT             23:16  QUEUE_DEPTH   RO      32 or 64
0x008     VARIANT             31:28  KIND          RO      0 or 1       0 for the bus variant
                                                                        (0x0020_0818), 1 for the payload
                                                                        variant (0x1040_0444)
0x010     CTRL                0      SCRUB_ENABLE  RW      1            background scrubbing of the FDB,
                                                                        stream table and gate control
                                                                        lists
0x014     STATUS              0      INIT_DONE     RO      0            the init sequence after a core
                                                                        reset has finished
0x014     STATUS              1      FLUSH_BUSY    RO      0            a buffer flush is running
0x018     CMD                 0      FLUSH         WO                   starts a buffer flush, as an
                                                                        uncorrectable error in
                                                                        buffer-management state would
0x01C     FREE_CELLS          10:0                 RO      0            cells on the free list and in the
                                                                        allocation pool, 1,024 when the
                                                                        buffer is empty
0x020     INT_STATUS          10:0                 W1C     0            interrupt sources, table below
0x024     INT_MASK            10:0                 RW      0            1 enables the source onto ``irq``
0x028     TS_OVERFLOW         7:0    RX            W1C     0            bit p: port p's receive timestamp
                                                                        FIFO refused an entry
0x028     TS_OVERFLOW         15:8   TX            W1C     0            bit 8+p: port p's transmit
                                                                        timestamp FIFO refused an entry
0x030     FLUSH_COUNT         31:0                 RO      0            flushes run
0x034     FLUSH_LOST          31:0                 RO      0            frames and copies lost by flushes,
                                                                        adding each DROP_FLUSH count of
                                                                        any port as it is made
0x038     TMR_TIME            31:0                 RO      0            cycles in which the PTP clock
                                                                        copies disagreed
0x03C     TMR_RESIDENCE       31:0                 RO      0            cycles in which the residence
                                                                        clock copies disagreed
0x040     TMR_GCL             31:0                 RO      0            gate control list reads that found
                                                                        the three copies disagreeing, and
                                                                        cycles in which the list store's
                                                                        read pipeline copies disagreed
0x048     INJ_ECC             2:0    RAM           RW      0            protected RAM, table below
0x048     INJ_ECC             4      DOUBLE        RW      0            flip check bits 0 and 1 instead
                                                                        of bit 0 alone
0x048     INJ_ECC             10:8   BIT           RW      0            stored and read back, no effect
0x048     INJ_ECC             13:12  LANE          RW      0            stored and read back, no effect
0x048     INJ_ECC             31     ARM           RW      0            write 1 to arm, reads 1 until the
                                                                        next write of that RAM has taken
                                                                        the error
0x04C     INJ_TMR             1:0    TARGET        RW      0            0 PTP clock, 1 residence clock, 2
                                                                        gate engine, 3 gate control list
0x04C     INJ_TMR             5:4    COPY          RW      0            copy 0, 1 or 2 (3 injects nothing)
0x04C     INJ_TMR             10:8   PORT          RW      0            port of the gate engine (a port
                                                                        at or above ``NUM_PORTS`` injects
                                                                        nothing)
0x04C     INJ_TMR             22:16  BIT           RW      0            bit of the copy to flip
0x04C     INJ_TMR             31     ARM           RW      0            write 1 to arm, reads 1 until the
                                                                        flip is done
0x080+8r  ECC_CORRECTED[r]    31:0                 RO      0            reads of RAM r that corrected a
                                                                        single-bit error
0x084+8r  ECC_UNCORRECTED[r]  31:0                 RO      0            reads of RAM r that found an
                                                                        uncorrectable error
========  ==================  =====  ============  ======  ===========  ==================================

The protected RAMs are numbered as follows. A buffer word holds one code word of 64 data bits and
8 check bits per lane. Each FDB way is two code words, one of 64 bits for the valid bit, address,
mask and stream fields, and one for the 12-bit VID. A stream entry is three code words.

=  ==========  =================================================
r  RAM         Uncorrectable error leads to
=  ==========  =================================================
0  BUFFER      the copy being read goes out aborted
1  LINK        a flush
2  FRAME_INFO  a flush
3  REFCOUNT    a flush
4  DESCRIPTOR  a flush
5  FDB         the entry misses until it is written again
6  STREAM      the stream entry misses until it is written again
=  ==========  =================================================

===  ================  =================================================================================
Bit  Interrupt source  Set when
===  ================  =================================================================================
0    ECC_CORRECTED     any RAM read corrected a single-bit error
1    ECC_UNCORRECTED   any RAM read found an uncorrectable error
2    FLUSH_DONE        a flush finished
3    TMR_CORRECTED     any TMR voter saw a disagreement (PTP clock, residence clock, gate engine or gate
                       control list)
4    GCL_REFUSED       a ConfigChange of any port was refused
5    GCL_SWAPPED       the oper list of any port was replaced
6    TS_PUSHED         an entry was pushed into any timestamp FIFO
7    TS_OVERFLOW       any timestamp FIFO refused an entry
8    FDB_DONE          an FDB command finished
9    STREAM_DONE       a stream table command finished
10   PORT_CHANGE       a RX_READY or TX_READY bit of any port changed
===  ================  =================================================================================

``irq`` is the OR of INT_STATUS AND INT_MASK, registered, so it follows a status or mask change one
cycle later. A source that fires in the cycle in which software clears its bit leaves the bit set.

PTP clock registers
~~~~~~~~~~~~~~~~~~~

======  ==========  ====  ========  ======  ===========  ===============================================
Offset  Register    Bits  Field     Access  Reset        Meaning
======  ==========  ====  ========  ======  ===========  ===============================================
0x100   INC_NS      31:0            RW      0x0000_0001  increment added every core cycle, whole ns,
                                                         at most 0xFFFF
0x104   INC_FRAC    31:0            RW      0xE041_8937  increment, fraction in units of 2^-32 ns (1.876
                                                         ns in all at reset)
0x108   PTP_CMD     0     SNAPSHOT  WO                   copy the PTP time and the residence clock of
                                                         one cycle into the snapshot registers
0x108   PTP_CMD     1     SET       WO                   load the PTP time from SET_NS and SET_FRAC
0x108   PTP_CMD     2     ADD       WO                   add the signed offset in ADD_NS and ADD_FRAC to
                                                         the PTP time
0x110   SET_NS_HI   31:0            RW      0            ns bits 63:32
0x114   SET_NS_LO   31:0            RW      0            ns bits 31:0
0x118   SET_FRAC    31:0            RW      0            fraction
0x120   ADD_NS_HI   31:0            RW      0            ns bits 63:32 of a 96-bit two's complement
                                                         offset
0x124   ADD_NS_LO   31:0            RW      0            ns bits 31:0
0x128   ADD_FRAC    31:0            RW      0            fraction
0x130   SNAP_NS_HI  31:0            RO      0            PTP time at the snapshot, ns bits 63:32
0x134   SNAP_NS_LO  31:0            RO      0            ns bits 31:0
0x138   SNAP_FRAC   31:0            RO      0            fraction
0x140   RES_NS_HI   31:0            RO      0            residence clock at the snapshot, ns bits 63:32
0x144   RES_NS_LO   31:0            RO      0            ns bits 31:0
0x148   RES_FRAC    31:0            RO      0            fraction
======  ==========  ====  ========  ======  ===========  ===============================================

A write to PTP_CMD whose access phase starts in cycle n completes (``pready`` high) in cycle
n + ``PTP_CMD_LATENCY``, and the snapshot registers are valid once it has completed. A set or add
shows from cycle n + ``PTP_CMD_LATENCY`` + 1. A SET makes the PTP time of that cycle the SET value,
and an ADD adds the offset to the time that cycle would have had. A write that sets both SET and
ADD does the set alone. A snapshot records the times of cycle n + ``PTP_CMD_LATENCY``, also in
the same write as a set or add, so it holds the time just before the step.
A new INC_NS or INC_FRAC value written in cycle n is first added in the step from cycle n + 5 to
cycle n + 6, in step with a PTP_CMD write of the same cycle.

FDB access registers
~~~~~~~~~~~~~~~~~~~~

======  ==========  =====  ============  ======  =====  ================================================
Offset  Register    Bits   Field         Access  Reset  Meaning
======  ==========  =====  ============  ======  =====  ================================================
0x200   FDB_KEY_LO  31:0   DA_LO         RW      0      destination address bits 31:0
0x204   FDB_KEY_HI  15:0   DA_HI         RW      0      destination address bits 47:32
0x204   FDB_KEY_HI  27:16  VID           RW      0      VLAN ID
0x208   FDB_DATA    7:0    MASK          RW      0      egress port mask
0x208   FDB_DATA    13:8   STREAM        RW      0      stream handle
0x208   FDB_DATA    15     STREAM_VALID  RW      0      the entry names a stream
0x20C   FDB_INDEX   1:0    WAY           RW      0      way of the entry found, written or to read
0x20C   FDB_INDEX   8:2    SET           RW      0      set of that entry
0x210   FDB_CMD     2:0    OP            WO             1 INSERT, 2 DELETE, 3 READ, 4 READ_INDEX, 5
                                                        CLEAR, others do nothing
0x214   FDB_STATUS  0      BUSY          RO      0      a command is running
0x214   FDB_STATUS  1      FULL          RO      0      the last INSERT found its set full and did
                                                        nothing
0x214   FDB_STATUS  2      NOT_FOUND     RO      0      the last DELETE or READ found no entry with the
                                                        key
0x214   FDB_STATUS  3      DOUBLE        RO      0      the last READ_INDEX found an uncorrectable error
                                                        in the entry
0x214   FDB_STATUS  4      VALID         RO      0      the last READ_INDEX found a valid entry
======  ==========  =====  ============  ======  =====  ================================================

The address is held as a 48-bit number whose bits 47:40 are the first byte on the line. A command
starts when FDB_CMD is written. FULL, NOT_FOUND, DOUBLE and VALID clear when a command starts
and give the result of the last command once BUSY is clear. While BUSY is set, a write to any
register of this group waits until the command finishes, and reads answer at once.

Stream table access registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======  ===================  =====  ==============  ======  =====  =====================================
Offset  Register             Bits   Field           Access  Reset  Meaning
======  ===================  =====  ==============  ======  =====  =====================================
0x300   STREAM_INDEX         5:0                    RW      0      stream handle to write, read or reset
0x304   STREAM_CFG           0      GEN_ENABLE      RW      0      sequence generation
0x304   STREAM_CFG           1      REC_ENABLE      RW      0      sequence recovery
0x304   STREAM_CFG           2      MATCH           RW      0      recovery algorithm, 0 vector, 1 match
0x304   STREAM_CFG           13:8   HISTORY_LENGTH  RW      0      vector recovery history in frames, 0
                                                                   acts as 1 and values over 32 act as
                                                                   32
0x304   STREAM_CFG           23:16  RTAG_MASK       RW      0      bit p: copies leaving port p carry an
                                                                   R-TAG
0x308   STREAM_TIMEOUT       15:0                   RW      0      recovery reset timeout in units of
                                                                   2^20 ns, 0 turns the timeout off
0x30C   STREAM_SEQ           15:0   GEN_SEQ         RO      0      next generated sequence number
0x30C   STREAM_SEQ           31:16  RECOV_SEQ       RO      0      RecovSeqNum
0x310   STREAM_STATE         0      TAKE_ANY        RO      0      TakeAny
0x314   STREAM_HISTORY       31:0                   RO      0      SequenceHistory, bit 0 for
                                                                   RecovSeqNum, bit n for RecovSeqNum -
                                                                   n
0x318   STREAM_PASSED        31:0                   RO      0      frames passed by recovery
0x31C   STREAM_DISCARDED     31:0                   RO      0      frames discarded, rogue ones included
0x320   STREAM_OUT_OF_ORDER  31:0                   RO      0      frames passed out of order
0x324   STREAM_ROGUE         31:0                   RO      0      frames discarded as rogue, also
                                                                   counted in DISCARDED
0x328   STREAM_RESETS        31:0                   RO      0      recovery resets by the timeout
0x32C   STREAM_CMD           1:0    OP              WO             1 WRITE, 2 READ, 3 RESET, 0 does
                                                                   nothing
0x330   STREAM_STATUS        0      BUSY            RO      0      a command is running
0x330   STREAM_STATUS        1      DOUBLE          RO      0      the last command found an
                                                                   uncorrectable error in the entry,
                                                                   cleared when the next one starts
======  ===================  =====  ==============  ======  =====  =====================================

WRITE stores STREAM_CFG and STREAM_TIMEOUT into entry STREAM_INDEX and leaves its state and counters
alone. READ loads every register of this group from the entry. RESET sets the generated sequence
number, SequenceHistory and the five counters to zero, RecovSeqNum to 0xFFFF and TakeAny to 1, and
leaves the configuration alone. After the init sequence every entry reads as after a RESET, with a
configuration of zero.

Every command on an entry with an uncorrectable error sets DOUBLE. A WRITE to such an entry stores
the new configuration with the state and counters that a RESET gives, which repairs the entry. A
RESET of such an entry writes nothing, so the entry stays uncorrectable. While BUSY is set, a write to any register of this
group waits until the command finishes, and reads answer at once.

Timestamp FIFO registers
~~~~~~~~~~~~~~~~~~~~~~~~

Each port has a receive FIFO at 0x0500 + 0x40p and a transmit FIFO at 0x0520 + 0x40p. Every
register shows the oldest entry, and all read zero when the FIFO is empty.

======  =========  =====  ============  ======  =====  =================================================
Offset  Register   Bits   Field         Access  Reset  Meaning
======  =========  =====  ============  ======  =====  =================================================
+0x00   TS_INFO    15:0   SEQUENCE_ID   RO      0      sequenceId of the message
+0x00   TS_INFO    19:16  MESSAGE_TYPE  RO      0      messageType, 0 to 3
+0x00   TS_INFO    31     VALID         RO      0      the FIFO holds an entry
+0x04   TS_NS_HI   31:0                 RO      0      PTP timestamp, ns bits 63:32
+0x08   TS_NS_LO   31:0                 RO      0      PTP timestamp, ns bits 31:0
+0x0C   TS_FRAC    31:16  PTP_FRAC      RO      0      PTP timestamp, fraction in units of 2^-16 ns
+0x0C   TS_FRAC    15:0   RES_FRAC      RO      0      residence stamp, fraction
+0x10   TS_RES_NS  31:0                 RC      0      residence stamp, ns bits 31:0, and the read pops
                                                       the entry
======  =========  =====  ============  ======  =====  =================================================

A read of TS_RES_NS pops the FIFO in the cycle in which the read starts if VALID is set in that
cycle, so it removes exactly the entry that it returns. A read of an empty FIFO pops nothing. The
place freed by the pop takes a push in that cycle or any later one.

Port configuration registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The registers of port p are at 0x1000 + 0x100p.

========  ===================  =====  ==============  ======  ===========  ==================================
Offset    Register             Bits   Field           Access  Reset        Meaning
========  ===================  =====  ==============  ======  ===========  ==================================
+0x00     PORT_CTRL            0      ENABLE          RW      0            the port takes part in forwarding
+0x00     PORT_CTRL            6:4    DEFAULT_CLASS   RW      0            traffic class of untagged frames
+0x00     PORT_CTRL            27:16  DEFAULT_VID     RW      0            VID of untagged frames for the
                                                                           lookup
+0x04     PORT_PCP_MAP         23:0                   RW      0x00FA_C688  traffic class of PCP n in bits
                                                                           3n+2:3n, identity at reset
+0x08     PORT_DEFAULT_MASK    7:0                    RW      all ports    egress port mask of a frame that
                                                                           misses in the FDB (0xFF bus, 0x0F
                                                                           payload)
+0x0C     PORT_QUOTA           10:0                   RW      1,024        cells that frames received on this
                                                                           port may hold at once
+0x10     PORT_RX_LATENCY      31:0                   RW      0            added to every receive timestamp,
                                                                           signed, ns in 31:16 and 2^-16 ns
                                                                           in 15:0
+0x14     PORT_TX_LATENCY      31:0                   RW      0            added to every transmit timestamp,
                                                                           same format
+0x18     PORT_GUARD           11:0                   RW      0            guard margin in ns for the fit
                                                                           check
+0x1C     PORT_STATUS          0      RX_READY        RO      0            the receive domain is out of reset
                                                                           and its FIFO handshake is done
+0x1C     PORT_STATUS          1      TX_READY        RO      0            the same for the transmit domain
+0x1C     PORT_STATUS          26:16  CELLS_USED      RO      0            cells held by frames received on
                                                                           this port
+0x20+4q  PORT_QUEUE_LIMIT[q]  6:0                    RW      QUEUE_DEPTH  depth limit of the queue of class
                                                                           q, 0 blocks it
+0x40+4q  PORT_QUEUE_LEVEL[q]  6:0                    RO      0            descriptors held or reserved in
                                                                           the queue of class q
+0x60     MM_CTRL              0      P_ENABLE        RW      0            MAC merge enable (pEnable)
+0x60     MM_CTRL              1      VERIFY_DISABLE  RW      0            no verify mPackets, preemption
                                                                           active while P_ENABLE is set
+0x60     MM_CTRL              5:4    ADD_FRAG_SIZE   RW      0            addFragSize a, minimum non-final
                                                                           fragment 64 (1 + a) octets
+0x64     MM_VERIFY_TIME       7:0                    RW      10           verify time in ms, 1 to 128; a
                                                                           write of another value is refused
                                                                           with ``pslverr``
+0x68     MM_CLASS_PREEMPT     7:0                    RW      0            bit c set: class c is preemptible
+0x6C     MM_STATUS            2:0    VERIFY_STATE    RO      1            0 DISABLED, 1 INITIAL,
                                                                           2 VERIFYING, 3 SUCCEEDED, 4 FAILED
+0x6C     MM_STATUS            4      ACTIVE          RO      0            preemption active
+0x6C     MM_STATUS            9:8    FRAG_SIZE       RO      0            addFragSize in force
+0x70     MM_HOLD_ADVANCE      31:0                   RO      derived      holdAdvance in ns for the
                                                                           state in MM_STATUS (Hold and
                                                                           release)
+0x74     MM_RELEASE_ADVANCE   31:0                   RO      derived      releaseAdvance in ns (Hold and
                                                                           release)
========  ===================  =====  ==============  ======  ===========  ==================================

MM_VERIFY_TIME takes a write only if the whole written word is 1 to 128. Any other word completes
with ``pslverr`` and leaves the register as it was, so a write of 0x0000_010A is refused and not
taken as 10.

Gate control list registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The registers of port p are at 0x2000 + 0x100p. All times are in ns of the PTP time.

======  ===============  =====  =============  ======  =====  ==========================================
Offset  Register         Bits   Field          Access  Reset  Meaning
======  ===============  =====  =============  ======  =====  ==========================================
+0x00   GCL_CTRL         0      GATE_ENABLE    RW      0      the oper list drives the gates, otherwise
                                                              every gate is open
+0x04   GCL_CMD          0      CONFIG_CHANGE  WO             check the admin list and parameters and
                                                              arm the change
+0x04   GCL_CMD          1      CONFIG_CANCEL  WO             cancel a pending change
+0x08   GCL_STATUS       0      PENDING        RO      0      a change is armed and its change time not
                                                              yet reached
+0x08   GCL_STATUS       1      COPY_BUSY      RO      0      the new oper list is being copied back
                                                              into the admin bank
+0x08   GCL_STATUS       2      OPER_VALID     RO      0      an oper list is installed
+0x08   GCL_STATUS       3      RESYNC         RO      0      the engine is finding its place after a
                                                              time step, gates closed
+0x08   GCL_STATUS       8      ERR_LENGTH     W1C     0      a ConfigChange was refused for a list
                                                              length of 0 or over 64
+0x08   GCL_STATUS       9      ERR_CYCLE      W1C     0      a ConfigChange was refused for a cycle
                                                              time under MIN_INTERVAL
+0x08   GCL_STATUS       10     ERR_INTERVAL   W1C     0      a ConfigChange was refused for an entry
                                                              interval under MIN_INTERVAL
+0x08   GCL_STATUS       11     ERR_WRITE      W1C     0      a write was refused because a change was
                                                              pending
+0x0C   GCL_OPER_STATE   7:0    GATES          RO      0xFF   gate states now driven, as on
                                                              ``gate_state[p]``
+0x0C   GCL_OPER_STATE   21:16  ENTRY          RO      0      oper list entry now running
+0x10   ADMIN_BASE_LO    31:0                  RW      0      AdminBaseTime bits 31:0
+0x14   ADMIN_BASE_HI    31:0                  RW      0      AdminBaseTime bits 63:32
+0x18   ADMIN_CYCLE      31:0                  RW      0      AdminCycleTime
+0x1C   ADMIN_EXTENSION  31:0                  RW      0      AdminCycleTimeExtension
+0x20   ADMIN_LENGTH     6:0                   RW      0      AdminControlListLength
+0x24   ADMIN_INDEX      5:0                   RW      0      admin list entry reached through
                                                              ADMIN_GATES and ADMIN_INTERVAL
+0x28   ADMIN_GATES      7:0                   RW      0      write: gate states for the next entry
                                                              write, read: gate states of entry
                                                              ADMIN_INDEX
+0x28   ADMIN_GATES      9:8    OP             RW      0      the same for the entry's operation
                                                              (Hold and release)
+0x2C   ADMIN_INTERVAL   31:0                  RW      0      write: stores the entry and steps
                                                              ADMIN_INDEX, read: interval of entry
                                                              ADMIN_INDEX and steps ADMIN_INDEX
+0x30   OPER_START_LO    31:0                  RO      0      change time at which the oper list
                                                              started, bits 31:0
+0x34   OPER_START_HI    31:0                  RO      0      bits 63:32
+0x38   OPER_CYCLE       31:0                  RO      0      OperCycleTime
+0x3C   OPER_EXTENSION   31:0                  RO      0      OperCycleTimeExtension
+0x40   OPER_LENGTH      6:0                   RO      0      OperControlListLength
+0x44   CHANGE_TIME_LO   31:0                  RO      0      change time of the pending change, bits
                                                              31:0
+0x48   CHANGE_TIME_HI   31:0                  RO      0      bits 63:32
+0x4C   HOLD_STATE       0      HOLD           RO      0      hold now shown to the MAC merge
                                                              sublayer (Hold and release)
======  ===============  =====  =============  ======  =====  ==========================================

ADMIN_INDEX steps to the next entry and wraps from 63 to 0. A write to ADMIN_INTERVAL stores the
gate states and operation last written to ADMIN_GATES with the written interval into all three copies of the
admin entry.

ADMIN_GATES reads and ADMIN_INTERVAL reads and writes go to the list store. Once such an access no
longer waits for INIT_DONE or COPY_BUSY, the register block asks the store for the entry in the
next cycle, and the access waits for the store's grant. The store's arbiter serves, in this order,
a TMR write-back, the gate engines' fetches (round robin), the copy-back of a swapped list, register
accesses and the scrubber. It also holds a register access while a copy-back of the same port runs
or waits, including one that began after the access. A read then returns the voted word of the
entry, starts 6 cycles after the grant and completes ``APB_READ_WAIT`` cycles later, so ``pready``
is high ``GCL_ACCESS_LATENCY`` cycles after the grant. An ADMIN_INTERVAL write completes 2 cycles
after its grant. With a free store, a read completes 9 cycles after its first access cycle and a
write 3 cycles after it.

The wait for the grant is at most ``GCL_GRANT_MAX`` cycles while every engine follows its schedule,
no copy-back of the addressed port runs or waits, and at most one upset is being corrected. We get
that figure from the arbiter's order. An engine asks for one fetch per entry that it enters, and an
entry that fetches lasts at least ``MIN_INTERVAL`` (20 cycles at an increment of 3.2 ns), because a
cut entry is the last of its cycle and fetches nothing. The one exception is the cut entry of an
extended cycle, which fetches the next entry and then runs its whole interval (Config change).
When the change is armed late in the cut entry, the entry after it starts late and fetches at once,
so that engine can fetch twice as little as 9 cycles apart, once per change. A swap does the same,
because the old entry that the change time cuts may have fetched just before. Either adds at most
one fetch of an engine to a wait, and ``GCL_GRANT_MAX`` covers both. A copy-back takes at most two
of every five cycles, and each upset read adds one write-back. Over a wait of L cycles the other
sources of N ports then take at most 1 + N x (2 + floor((L - 1) / 20)) + 2 x ceil(L / 5) cycles,
which is less than L for every L over 83 with 8 ports and over 23 with 4. The precompute of a
ConfigChange never meets an admin access, because the ConfigChange write completes only after it.
Within ``RESYNC_CYCLES`` of a time step the engines search for their place with a fetch every few
cycles, so a grant can then come as late as ``RESYNC_CYCLES`` + ``GCL_GRANT_MAX`` cycles after the
step.

The open-run precompute of a ConfigChange and the copy-back after a swap are jobs of the store's
writer, which runs one at a time. When it is free, it takes the copy-back of a port whose own
precompute also waits, then a precompute, and then the other copy-backs in round robin, starting
from the port after the last one taken that way. With a free store a copy-back takes
``COPY_BACK_CYCLES`` and a precompute of 64 entries ``PRECOMPUTE_CYCLES``, from the cycle in
which the job is taken to the cycle in which the next one can be, and a shorter list takes less.

COPY_BUSY lasts at most ``COPY_BUSY_MAX`` cycles while every engine follows its schedule, plus
two cycles for each word written back meanwhile. We get that figure as follows for N ports. While
a port waits, at most N - 1 other copy-backs are taken in round robin, and ahead of each of these
and of its own at most one precompute together with the copy-back of that precompute's port,
because ConfigChange writes come one at a time and each completes only after its precompute. The
job running when COPY_BUSY rises counts as one more precompute. So the jobs take at most
(N + 1) x ``PRECOMPUTE_CYCLES`` + 2N x ``COPY_BACK_CYCLES`` + 1 cycles (9,223 for the bus variant
and 4,839 for the payload variant), the last one being the cycle of the copy-back's end. The
writer is held only by write-backs and fetches. Over a time of L cycles the engines fetch at
most N x (1 + floor((L - 1) / 20)) times, as above, once more for each swap during it, of which
there are at most 2N + 1 (the first of every port and one for each precompute), and once more for
each change armed late in its cut entry during it or just before it, of which there are at most
N + 2 (one for each precompute and the change armed last before the time begins). COPY_BUSY has
ended by the first L that reaches that sum, which gives ``COPY_BUSY_MAX``. A time step adds its
resync time as for ``GCL_GRANT_MAX``.

Port counters
~~~~~~~~~~~~~

The counters of port p are at 0x3000 + 0x100p. Drop counter n (reason code n, from 1 to 11) is at
+0x0C + 4n.

======  ==================  ============================================================================
Offset  Register            Counts
======  ==================  ============================================================================
+0x00   RX_FRAMES           frames handed to the core by the receive MAC, whatever their fate
+0x04   RX_BYTES_LO         bytes of those frames, FCS included, bits 31:0, and the read captures bits
                            63:32 for RX_BYTES_HI
+0x08   RX_BYTES_HI         bits 63:32 as captured by the last read of RX_BYTES_LO
+0x0C   TX_FRAMES           copies that left on the line of this port, counted at their end there
+0x10   DROP_FCS            reason 1, FCS error
+0x14   DROP_RX_ERROR       reason 2, receive error or a frame cut by a receive reset
+0x18   DROP_RUNT           reason 3, under 64 bytes
+0x1C   DROP_OVERSIZE       reason 4, over 2,000 bytes
+0x20   DROP_BUFFER_FULL    reason 5, truncated because no free cell was left
+0x24   DROP_QUOTA          reason 6, truncated by the port quota
+0x28   DROP_NO_DEST        reason 7, no destination queue left
+0x2C   DROP_FRER           reason 8, discarded by sequence recovery
+0x30   DROP_FLUSH          reason 9, lost in a flush
+0x34   DROP_LINK_DOWN      reason 10, copies discarded at this egress port while its transmit domain
                            was in reset, and copies lost in its transmit path by that reset
+0x38   DROP_UNCORRECTABLE  reason 11, copies sent aborted from this egress port
+0x3C   TMR_GATE            cycles in which this port's gate engine copies disagreed
+0x40   MM_FRAG_TX          continuation fragments sent (Frame preemption)
+0x44   MM_FRAG_RX          continuation fragments received
+0x48   MM_ASSEMBLY_OK      preemptible frames reassembled from two or more fragments with a good FCS
+0x4C   MM_ASSEMBLY_ERROR   preemptible frames ended by an assembly error
+0x50   MM_SMD_ERROR        mPackets dropped for an SMD error
+0x54   MM_HOLD             transitions of the hold from clear to set
======  ==================  ============================================================================

Queue drop counters
~~~~~~~~~~~~~~~~~~~

QUEUE_DROPS[p][q] at 0x4000 + 0x20p + 4q counts the copies that were meant for traffic class q of
egress port p and were not enqueued because that queue was at its depth limit.

Frame handling
--------------

Receive
~~~~~~~

The GMII receive MAC takes the bytes during which ``gmii_rx_dv`` is high. Every byte up to and
including the first 0xD5 is preamble and SFD, and the frame starts with the next byte. A burst
without an SFD is ignored, except one that Frame preemption takes as an mPacket, an unknown SMD
included. The XGMII receive MAC takes a frame that starts with /S/ (0xFB with its control bit) in
lane 0 or lane 4, followed by six preamble bytes and the SFD, and ends at /T/ (0xFD) in any lane. A
start in another lane, or one without its six preamble bytes and SFD, is ignored together with the
rest of its frame, except one that Frame preemption takes as an mPacket, an unknown SMD included.

Inside an XGMII frame, any control character other than /T/ stands in place of one data byte. It
counts in L, makes the frame a receive error, and the frame runs on to its /T/. There are two
exceptions, and both mean that the /T/ was lost: a run of eight or more idles (0x07 with their
control bits), and a /S/ in lane 0 or lane 4. The frame then ends before the first idle of the run,
or before the /S/ and the idles right ahead of it, also as a receive error. A /S/ that ends a frame
this way starts the next frame as usual. For example, a 100-byte frame with an idle in place of
byte 30 is received as 100 bytes with a receive error, and so is a 100-byte frame whose /T/ was
replaced by an idle, whether eight idles or a shorter gap and the next /S/ follow it.

The frame length L counts the bytes from the destination address through the FCS. Frames of 64 to
2,000 bytes are accepted. The MAC hands every frame to the core with one status, chosen in this
order of precedence:

=============  ========================================================  =============
Status         Condition                                                 Counter
=============  ========================================================  =============
receive error  ``gmii_rx_er`` high while ``gmii_rx_dv`` is high, or /E/  DROP_RX_ERROR
               or another control character before /T/, or a lost /T/
runt           L under 64                                                DROP_RUNT
oversize       L over 2,000, and the frame is cut after 2,001 bytes      DROP_OVERSIZE
FCS error      the FCS does not match                                    DROP_FCS
OK             none of the above
=============  ========================================================  =============

Every frame handed to the core counts in RX_FRAMES and its length in RX_BYTES (2,001 for a cut
frame). Only the first 2,001 bytes of an oversize frame are checked, so an error or a lost /T/ after
them leaves its status at oversize. A frame cut by a receive reset counts in RX_FRAMES and
DROP_RX_ERROR but adds nothing to RX_BYTES, because the number of its bytes that reached the core
before the cut depends on the timing of the clock crossing. A frame under reception when a flush
starts is dropped (DROP_FLUSH), but the MAC still receives it from the line to its end, so it adds
its whole length to RX_BYTES. Its RX_FRAMES, RX_BYTES and DROP_FLUSH counts are made when its
last byte has been received, which can be after FLUSH_BUSY has cleared, and a receive reset before
that end makes them at once with nothing added to RX_BYTES. A frame that starts while
PORT_CTRL.ENABLE of its port is 0, before INIT_DONE, or during a flush is discarded whole and counts
nowhere.

Receive gap
~~~~~~~~~~~

The gap between two received frames is counted in bytes as IEEE 802.3 counts the interpacket gap,
from the byte after the last FCS byte to the byte before the first preamble byte. On GMII it is the
number of cycles with ``gmii_rx_dv`` low. On XGMII the /T/ (or the idle in place of a lost /T/) is
the first byte of the gap and /S/ is the first preamble byte, so the gap is the number of lanes from
the /T/ up to the lane before the /S/, idles and any other control characters included. IEEE 802.3
clause 4.4.2 lets a receiver see the gap shrink to 64 bit times at 1 Gb/s and 40 bit times at
10 Gb/s, and these are the minimum receive gaps of the switch:

========================  ============  ========================================================
Variant                   Minimum gap   Shortest line time of a 64-byte frame at that gap
========================  ============  ========================================================
``mts_switch_bus``        8 bytes       73 bytes with the SFD as the whole preamble, 80 with a
                                        full one
``mts_switch_payload``    5 bytes       80 bytes (ten XGMII cycles), for frames of 64 to 67
                                        bytes
========================  ============  ========================================================

Because /S/ can only be in lane 0 or lane 4, the shortest legal gap after a /T/ in lane t is
8 - t bytes up to a /S/ in lane 0 of the next cycle for t from 0 to 3, and 12 - t bytes up to a /S/
in lane 4 of the next cycle for t from 4 to 7. Both are 5 to 8 bytes. For example, after a /T/ in
lane 6, a /S/ in lane 4 of the next cycle makes a gap of 6 (the /T/ and the idles of lanes 7 and 0
to 3), while a /S/ in lane 0 of that cycle would make a gap of 2, below the minimum.

At the minimum gap or above it, every frame is received with its status, length, timestamp and
counters as given above, on every port at once and whatever the frame before it was: good, runt,
oversize, receive error, FCS error or lost /T/.

Below the minimum gap the MACs still separate the frames, but the rate is not guaranteed:

- The GMII MAC needs ``gmii_rx_dv`` low for at least one cycle between two frames. Without it the
  two bursts are one frame to the MAC, with the second preamble and SFD as data.
- The XGMII MAC takes a frame at any gap, also with /S/ in the cycle of the /T/, and with /S/ right
  after the last data byte of a frame whose /T/ was lost. The one exception is a /S/ in the cycle
  right after the cycle of the /S/ that started the frame under way, which only a frame of at most
  four bytes and no gap can bring. That /S/ ends the frame under way as a lost /T/ but starts no
  frame, so the frame behind it is ignored and counts nowhere.

Each port holds ten receive words of 8 bytes between the line and the core. Runs of frames shorter
than 64 bytes at the minimum gap, and traffic below it, can arrive faster than the core takes them.
A word finds no room when these ten words are taken, and also when it is the first word of a frame
and the last word of the frame before still waits for room. Its frame is then cut and handed to the
core as a receive error (RX_FRAMES and DROP_RX_ERROR) that adds nothing to RX_BYTES. A frame that
starts before the end of a cut frame has found room is ignored and counts nowhere. No frame is cut
as long as every gap is at least the minimum and no two frames in a row are shorter than 64 bytes.

Parsing
~~~~~~~

The parser reads the fields below from the frame as received, with byte 0 the first byte of the
destination address. At most one C-tag and one R-TAG are recognized, and the R-TAG only in the
place shown.

========================  ==============================  ==================================================
Field                     Where                           Rule
========================  ==============================  ==================================================
destination address (DA)  bytes 0 to 5
C-tag                     bytes 12 to 15                  present when bytes 12 and 13 are 0x8100, PCP is
                                                          byte 14 bits 7:5, VID is the low 12 bits of bytes
                                                          14 and 15
R-TAG                     6 bytes at T, T = 12 without    present when bytes T and T+1 are 0xF1C1, then 2
                          and 16 with a C-tag             reserved bytes and the 16-bit sequence number at
                                                          T+4 (IEEE 802.1CB-2017, 7.8)
EtherType                 2 bytes at E                    E = T, or T + 6 when an R-TAG is present
PTP over Ethernet         header at H = E + 2             EtherType 0x88F7
PTP over UDP/IPv4         IPv4 header at I = E + 2, PTP   EtherType 0x0800, byte I is 0x45 (version 4, IHL
                          header at H = I + 28            5), bytes I+6 and I+7 AND 0x3FFF are 0 (no
                                                          fragment), byte I+9 is 17 (UDP), UDP destination
                                                          port at I+22 is 319, UDP checksum at I+26
PTP event message         header at H                     messageType (byte H bits 3:0) is 0 to 3,
                                                          versionPTP (byte H+1 bits 3:0) is 2, and H + 34 is
                                                          no more than L - 4
correctionField           bytes H+8 to H+15               signed, in units of 2^-16 ns (IEEE 1588-2019,
                                                          13.3)
sequenceId                bytes H+30 and H+31
========================  ==============================  ==================================================

Multi-byte fields are in network byte order. A frame that does not meet a rule is handled as a
frame without that field, and is forwarded unchanged.

Lookup
~~~~~~

The lookup key is the 60-bit value {DA, VID}, the address in bits 59:12 and the VID in bits 11:0.
The VID is the C-tag's, or PORT_CTRL.DEFAULT_VID of the ingress port for an untagged frame. The set
is the XOR of the key's nine 7-bit slices, with the bits above 59 read as zero::

    set = key[6:0] ^ key[13:7] ^ key[20:14] ^ key[27:21] ^ key[34:28]
        ^ key[41:35] ^ key[48:42] ^ key[55:49] ^ {3'b000, key[59:56]}

For example, DA 01:80:C2:00:00:0E with VID 0 falls in set 72, and DA 00:1B:21:00:00:01 with VID 100
in set 106.

The four ways of the set are compared at once. A hit gives the entry's MASK and, when STREAM_VALID
is set, its stream handle. A miss gives PORT_DEFAULT_MASK of the ingress port and no stream. A way
with an uncorrectable error in either of its code words never hits. The ingress port and every port whose ENABLE is 0 are then
removed from the mask. Copies already queued for a port are still sent after its ENABLE is cleared.

FDB commands act on the key in FDB_KEY_LO and FDB_KEY_HI:

==========  ============================================================================================
Command     Action
==========  ============================================================================================
INSERT      If a valid way of the set holds the key, its MASK, STREAM and STREAM_VALID are replaced.
            Otherwise the entry goes into the lowest free way, where a free way is one that is not valid
            or has an uncorrectable error. FDB_INDEX shows the way written. With no free way, FULL is
            set and nothing changes.
DELETE      The way holding the key becomes invalid, or NOT_FOUND is set.
READ        FDB_DATA and FDB_INDEX are loaded from the way holding the key, or NOT_FOUND is set.
READ_INDEX  FDB_KEY, FDB_DATA, VALID and DOUBLE are loaded from the way at FDB_INDEX.
CLEAR       Every way becomes invalid.
==========  ============================================================================================

Since INSERT updates a key in place, a key is never held in two ways of its set.

Traffic class
~~~~~~~~~~~~~

A frame with a C-tag (including a priority tag with VID 0) takes the traffic class that
PORT_PCP_MAP of its ingress port gives for its PCP. An untagged frame takes PORT_CTRL.DEFAULT_CLASS.
The traffic class selects one of eight queues at every egress port, and class 7 is served first.

Admission
~~~~~~~~~

A frame is written into cells of the shared buffer as it arrives, and a frame of L bytes holds
ceil(L / cell size) cells. When the frame ends, the admission pipeline settles it. Frames that end
in the same cycle are taken in ascending ingress port order. The steps run in the order below, and
the first one that drops the frame gives the only counted reason.

====  ================================================  ============================================
Step  Rule                                              Result
====  ================================================  ============================================
1     MAC status other than OK                          dropped, counted by the status
2     the frame needed a cell while CELLS_USED of its   truncated and dropped, DROP_QUOTA
      port was at or above PORT_QUOTA
2     the frame needed a cell while none was free       truncated and dropped, DROP_BUFFER_FULL
3     every port left in the mask whose queue for the   each port left out counts in its
      frame's class is below PORT_QUEUE_LIMIT joins     QUEUE_DROPS, and an empty set drops the
      the destination set, and a place in each is       frame with DROP_NO_DEST
      reserved
4     the frame has a stream with REC_ENABLE set and    recovery passes it, or drops it with
      carries an R-TAG                                  DROP_FRER and returns its reservations
5     none of the above                                 admitted, one copy enqueued per destination
====  ================================================  ============================================

The queue level that step 3 compares counts descriptors held and places reserved by earlier
frames. A queue limit of 0 keeps its queue out of every destination set, and a limit above
``QUEUE_DEPTH`` acts as ``QUEUE_DEPTH``. Step 2 checks the quota
first. A truncated frame ignores the rest of its bytes, and a dropped frame has its cells freed at
once. An admitted frame holds its cells until the last of its copies has been read out. CELLS_USED
counts the cells that frames of a port hold, from their allocation until they are freed. A frame
that gets no cell at all (PORT_QUOTA is 0, or FREE_CELLS is 0 when it starts) is dropped with
nothing to free, and the cell manager ignores a free of no cells.

Frames from one ingress port to one egress port and traffic class leave in the order in which they
ended. Express frames of 64 bytes or more that are not truncated, of different ingress ports, are
settled in the order of their ends when their last octets are more than ``SETTLE_SKEW`` apart on
the line, and closer ones in either order. Any other frame, a preemptible one for example, is
settled in either order against the frames of other ingress ports, however far apart their ends.

The admission pipeline takes at most one frame of a port in a cycle. The frames of one port, in
both of its streams (Frame preemption), are settled in the order in which they ended on the line,
however long the admission holds off either stream. An express frame ends with its last octet, and
a preemptible frame with the last octet of its final fragment, or where its reassembly ends it with
an error (a new SMD-S, a wrong SMD-C or the clear of P_ENABLE). A frame under reception when a flush
starts also ends with its last octet. So the order rules above hold in each stream, and an express
frame that ends on the line before a preemptible one is settled before it. For example, when a
preemptible frame is cut, three express frames end in its pause while the admission holds the
record of the first of them, and then its final fragment ends, the three express frames are settled
first and the preemptible frame after them.

There are two exceptions. A preemptible frame cut as oversize after 2,001 octets ends when that cut
is passed on towards the core, which can be later than its 2,001st octet on the line while its
receive FIFO is full, so an express frame that ends in between may be settled first. The oversize
frame is dropped in any case. A frame cut by a receive reset ends when the core makes the cut, and
when one receive reset cuts a frame of each stream in the same cycle, the express frame is settled
first and the preemptible frame in a later cycle.

Transmission selection
~~~~~~~~~~~~~~~~~~~~~~

Each egress port commits to its next copy only when the last word of the current copy has been
read out of the buffer. Among the classes whose gate is open, whose queue is not empty and whose
head copy fits, the highest class is chosen. A head copy that does not fit blocks its own class and
no other.

The fit check for class c is::

    now + backlog + wire time + PORT_GUARD <= close(c)

where now is the PTP time of the cycle of the check and close(c) is given under Scheduled traffic.
The chosen copy leaves its queue ``SELECT_LATENCY`` cycles after the cycle of its check.

The backlog is held as a duration in units of 2^-16 ns, never as an absolute time. Every cycle
without a commit it is decremented by the increment truncated to 2^-16 ns, which errs on the safe
side by less than 2^-16 ns a cycle, and it never falls below ``EGRESS_LATENCY_MAX``. In the cycle
of a commit it grows by the wire time of the copy and is not decremented. It saturates at
0xFFFF.FFFF (just under 65,536 ns). A time set or offset add leaves it alone.

The wire time counts W bytes. W is max(L', 64) + 20, where L' is L + 6 for a copy that gets an
R-TAG inserted, L - 6 for one that has its R-TAG stripped, and L otherwise. In the payload variant
W is then rounded up to a multiple of 8, because every frame starts in lane 0. The wire time in
units of 2^-16 ns is W x 0x0008_0000 in the bus variant and W x 0x0000_CCCD in the payload variant.

While a port's transmit domain is in reset, the port ignores gates and the fit check, and takes the
head copies of its queues, highest class first, one at a time, and discards them (DROP_LINK_DOWN).

Transmit
~~~~~~~~

Each copy leaves with an R-TAG action decided at admission from the stream entry and the egress
port. A stream entry with an uncorrectable error counts as no stream.

======  =============  =================================  =======================
Stream  RTAG_MASK bit  R-TAG on receive                   Copy leaves
======  =============  =================================  =======================
none                   present or absent                  as received
yes     1              present                            as received
yes     1              absent, sequence number generated  with an R-TAG inserted
yes     1              absent, no generation              as received
yes     0              present                            with the R-TAG stripped
yes     0              absent                             as received
======  =============  =================================  =======================

An inserted R-TAG is 0xF1C1, two zero bytes and the sequence number, placed at byte 12, or at byte
16 after a C-tag. Stripping removes the 6 bytes of the R-TAG. A copy that would be shorter than 64
bytes after stripping is padded with zero bytes ahead of the FCS to 64 bytes. An inserted R-TAG can
make a copy of 2,006 bytes.

A copy that carries a PTP event message, found by the parsing rules on the copy as it leaves, has
its residence time added to the correctionField (see Timestamps), and over UDP its checksum set to
zero. The transmit path checks the stored FCS over the bytes as received and sends a new FCS over
the bytes as edited.

A copy goes out aborted when its buffer read had an uncorrectable error, when the stored FCS check
fails, or when a flush cuts it. An aborted copy carries the bitwise inverse of its correct FCS. On
GMII ``gmii_tx_er`` is high with its last byte, and on XGMII an /E/ (0xFE with its control bit)
stands in place of the /T/.

The GMII transmit MAC sends seven bytes 0x55 and the SFD 0xD5 ahead of every frame and leaves at
least 12 idle bytes between frames, exactly 12 when copies are waiting. The XGMII transmit MAC
starts every frame with /S/ in lane 0, six bytes 0x55 and the SFD in lane 7, ends it with /T/, and
starts the next in lane 0 of the first word that leaves at least 12 idle bytes, which covers the /T/.
It does not use a deficit idle count, so the time from commit to the SFD stays fixed.

Copies that wait for the line leave back to back, each one starting exactly its wire time (see
Transmission selection) after the start of the copy before it, in both variants, with every R-TAG
action and whether or not the copy before was padded. For example, a run of stripped copies of 1,129 bytes on XGMII starts one copy every
143 transmit cycles.

TX_FRAMES counts every copy whose last word entered the transmit path, aborted ones included,
except the copies cut short by a flush (DROP_FLUSH) or a transmit reset (DROP_LINK_DOWN).
DROP_UNCORRECTABLE counts the copies among them that were sent aborted for an uncorrectable buffer
read. Both count a copy when the port side reports its end on the line (``tx_frame_end``, see Frame
preemption). A transmit reset loses the copies still in the transmit FIFOs, in the editors or on
the line, and each of them counts in DROP_LINK_DOWN instead, unless a flush has already cut it and
counted it in DROP_FLUSH. A copy that ends on the line less than two transmit cycles before the
reset asserts can count in TX_FRAMES or in DROP_LINK_DOWN, because its end may still be crossing
to the core. It never counts in both.

Time base and timestamps
------------------------

The PTP time is 64 bits of ns and 32 bits of fraction. It starts at zero when the core reset ends,
and every core cycle it adds INC_NS and INC_FRAC. A SET replaces it, and an ADD adds a two's
complement offset to it, modulo 2^96 in units of 2^-32 ns. The residence clock has the same format
and increment, starts at zero with the PTP time, and is never set or stepped. Both are held in
three copies with voted feedback.

A timestamp event captures both clocks in one cycle. The PTP stamp keeps the 64 ns bits and the top
16 fraction bits. The residence stamp keeps the low 32 ns bits and the top 16 fraction bits, 48 bits
in all. The port's latency register, sign extended, is added to each stamp, the PTP stamp modulo
2^80 and the residence stamp modulo 2^48, both in units of 2^-16 ns.

========  ========================================  ==============================================
Event     Captured in the core cycle in which       Added
========  ========================================  ==============================================
receive   the synchronized start-of-frame event of  PORT_RX_LATENCY, and 0x0003_3333 (3.2 ns) for
          the port arrives                          an XGMII frame that starts in lane 4
transmit  the synchronized commit event of the      PORT_TX_LATENCY
          copy arrives from the transmit path
========  ========================================  ==============================================

Every frame gets a receive stamp, and every copy a transmit stamp. A stamp holds both clocks of the
capture cycle, and the latency register value of two cycles earlier. PORT_RX_LATENCY is normally
negative, since the capture comes after the SFD has passed the pins. The commit event is raised
``EDIT_PATH`` transmit cycles before the correctionField reaches its adder, and the transmit stamp
is back in the transmit domain within ``TS_RETURN_MAX`` transmit cycles.

The residence time added to the correctionField of a copy is its transmit residence stamp minus its
frame's receive residence stamp, modulo 2^48, added to the correctionField modulo 2^64. For
example, a receive stamp of 4,294,967,000.25 ns (low 32 bits) and a transmit stamp of 1,200.75 ns
give 1,496.5 ns, and 0x05D8_8000 is added. Because the residence clock is never stepped, a time set
or offset add while a frame is queued does not change its correction.

The timestamp FIFOs of each port hold four entries. A receive entry is pushed when an admitted frame
carries a PTP event message, in the order in which the frames of the port are settled, whatever
their stream, and a transmit entry when the transmit stamp of a copy that carries one
is captured. The transmit FIFO takes the entries of both streams in capture order. A preemptible
entry captured in the same cycle as an express one is pushed one cycle after it. The entry holds
messageType, sequenceId, the PTP stamp and the residence stamp, so the correction of every copy can
be checked from the two entries. A push into a full FIFO is dropped, which keeps the oldest entries,
and sets the FIFO's bit in TS_OVERFLOW.

Scheduled traffic
-----------------

Each port has an 802.1Qbv gate control list (IEEE 802.1Q-2018, 8.6.8.4 and 8.6.9). An entry holds
8 gate states, bit c open for traffic class c, and a 32-bit interval in ns. The oper list runs in
cycles of OperCycleTime that start at its change time plus a whole number of cycles. Within a cycle
the entries run in order from entry 0 for their intervals. Once the list is exhausted the gate
states of the last entry hold, and the end of the cycle cuts the entry that is running.

Whenever GCL_CTRL.GATE_ENABLE is 0, every gate is open and every close time is infinite. So it is
until the first change time after a core reset, except that a pending first change cuts the close
times as described under Close times. If the PTP time reaches a boundary in cycle n (the first
cycle whose time is equal to or later than the boundary), ``gate_state[p]`` and transmission
selection show the new states from cycle n + ``GATE_LATENCY``. A GATE_ENABLE write whose access
cycle is n, to set or to clear, changes ``gate_state[p]``, transmission selection and the close
times from cycle n + 3, and the hold (Hold and release) from cycle n + 4.

Config change
~~~~~~~~~~~~~

Software fills the admin list through ADMIN_INDEX, ADMIN_GATES and ADMIN_INTERVAL, sets
ADMIN_BASE, ADMIN_CYCLE, ADMIN_EXTENSION and ADMIN_LENGTH, and writes CONFIG_CHANGE. The write
completes within ``CHANGE_ACCEPT_MAX`` cycles with the change either refused or pending. It is
refused when ADMIN_LENGTH is 0 or over 64 (ERR_LENGTH), when ADMIN_CYCLE is under
``MIN_INTERVAL`` (ERR_CYCLE), or when any of the first ADMIN_LENGTH intervals is under
``MIN_INTERVAL`` (ERR_INTERVAL). A refusal sets every error bit that applies and GCL_REFUSED in
INT_STATUS, and changes nothing else.

``MIN_INTERVAL`` is set by the gate engine's fetch. The engine fetches the entry after the next one
as it enters an entry, and the fetch waits for the shared arbiter (one slot per port, APB and the
scrubber), then takes a voted read of four cycles after the grant and the end-time add, about 17
cycles in all. At the reset increment 64 ns is 34 cycles, and it still covers the fetch for
increments up to 3.2 ns. The entry that follows a cycle end is always entry 0, which the engine
keeps loaded, so a cycle may cut an entry short to any length. Note that when the cut leaves an
entry shorter than about two cycles, the boundary after it can show up to two cycles later than
``GATE_LATENCY`` gives.

An accepted change gets the change time CT = ADMIN_BASE + m x ADMIN_CYCLE, with m the smallest
whole number, zero included, for which CT is equal to or later than T0 + ``CHANGE_MARGIN``. T0 is
the whole ns of the PTP time of the first access cycle of the CONFIG_CHANGE write, or of the cycle
after INIT_DONE is set if the write waited for the init sequence. So a base time in the past, or
closer than ``CHANGE_MARGIN``, moves to a later cycle start. Because the fraction is dropped, CT
can fall short of ``CHANGE_MARGIN`` after the exact time of that cycle by less than 1 ns. For
example, with ADMIN_BASE 0 and ADMIN_CYCLE 1,000 ns, a write whose first access cycle has the PTP
time 4,808.5 ns has T0 = 4,808 ns and gets CT = 13,000 ns, although the exact time plus the margin
is 13,000.5 ns. CHANGE_TIME shows CT, and PENDING is set. The base is compared with
T0 + ``CHANGE_MARGIN`` as a signed 64-bit difference, so the rule holds for bases up to 2^63 ns
(about 292 years) after it. A base further ahead counts as in the past.

While the change is pending, the old oper list keeps running. At each start S of an old cycle,
the cycle ends at CT if CT is no later than S + OperCycleTime + OperCycleTimeExtension, so the last
old cycle is cut short or extended, and otherwise runs its full length. The engine takes the cycle
start in the cycle after the first cycle whose PTP time reaches S, or up to two cycles later when
the cycle time cuts the entry before S to less than two cycles, so a change whose PENDING is first
set no later than that counts for the cycle that ends at S. That cycle then runs on to CT when
CT is no later than S + OperCycleTimeExtension. At CT the admin list and parameters become the oper
ones, OPER_START shows CT, PENDING clears, OPER_VALID is set and
GCL_SWAPPED is raised. The new oper list is then copied back into the admin bank while COPY_BUSY is
set, and ADMIN_GATES and ADMIN_INTERVAL accesses wait until it is done. The admin bank therefore
reads back the list that software last wrote, and a new change needs only the parameters that
differ.

An extended cycle follows IEEE 802.1Q-2018, 8.6.9. Its entries run in order for their whole
intervals, past the point where OperCycleTime cuts the others, and once the list is exhausted the
gate states and the hold of the last entry hold until CT. Entries that the cycle time cuts off in
every other cycle run here too, with the hold that Hold and release gives them. For example, with
the oper list {gates 0x8A for 884 ns, gates 0x7C for 290 ns}, OperCycleTime 562 ns and
OperCycleTimeExtension 1,542 ns, every cycle shows 0x8A throughout. When CT falls 1,735 ns after the
start S of a cycle, that cycle is extended because 1,735 ns is within 562 + 1,542 ns, and it shows
0x8A until S + 884 ns and 0x7C from there until CT. An extended cycle cuts no entry, so every
boundary within it shows at ``GATE_LATENCY``, also one at or just after its cycle end. Its start
follows the cut cycle before it, to which the note above on short cut entries applies. The engine
fetches the entry after the cut while the cut entry runs, so when PENDING is set less than
``CUT_FETCH_LEAD`` cycles before the first cycle whose PTP time reaches the end of the cut entry, the
entry after it can show up to ``CUT_FETCH_DELAY`` cycles later than ``GATE_LATENCY`` gives. At an
increment above the reset one the entries after it can then show late too, each less late than the
one before. The engine keeps the end of each entry from the cycle start as a 32-bit number of ns,
so the entries after one that ends 2^32 - 1 ns or more after the cycle start do not run, and that
entry holds.

While a change is pending, writes to ADMIN_BASE_LO, ADMIN_BASE_HI, ADMIN_CYCLE, ADMIN_EXTENSION,
ADMIN_LENGTH, ADMIN_GATES, ADMIN_INTERVAL and a further CONFIG_CHANGE are refused with ``pslverr``,
have no effect and set ERR_WRITE. A refused CONFIG_CHANGE does not raise GCL_REFUSED. Reads and ADMIN_INDEX writes are served. CONFIG_CANCEL clears
PENDING and nothing else, and a later CONFIG_CHANGE repeats every check and computes its change time
again. The one exception is a cancel that comes after the cycle end of an extended cycle, when the
old list's cycles have moved on from where the engine runs. A cancel whose access cycle n is after
the first cycle at or past that cycle end makes the engine find its place in the old list's cycles
from OPER_START, as after a time step (Time steps). RESYNC is set, ``gate_state[p]`` shows 0x00
from cycle n + ``GATE_LATENCY`` and the hold is set a cycle later, until the engine has found its
place within ``RESYNC_CYCLES``. A cancel up to that first cycle lets the next old cycle start at
the cycle end. A write with both bits does the cancel alone. A cancel written once the swap has happened
finds nothing pending and has no effect.

Close times
~~~~~~~~~~~

At a config change the engine computes, for every entry and class, the open run: how long the gate
stays open after the entry ends, following the list through the cycle end into the next cycle, with
the cycle time's cut applied. The run is 0 when the next entry closes the gate and saturates at
``OPEN_RUN_CAP``. That cap is above the longest backlog plus the longest wire time plus the largest
guard margin (about 37 us at 1 Gb/s), so a saturated run never refuses a copy that fits.

The close time of an open class is the end of the current entry plus the entry's open run, and that
of a closed class is the end of the current entry. While a change is pending, a close time later
than CT is cut to CT plus the time the class stays open in the new list from its entry 0 (zero when
entry 0 closes it). This holds before the first change as well, when no oper list runs and the
close times would otherwise be infinite, so a copy sent just before CT never runs into a gate that
the new list closes. The cut takes effect 2 cycles after PENDING is set, and for its first 7 cycles
it goes to CT itself while the sums are formed.

The open runs follow the cut list, which an extended last old cycle leaves at its cycle end. So in
that cycle, until its cycle end S + OperCycleTime, a close time or next hold time later than the
cycle end is cut to the cycle end. From the cycle end on, every close time and the next hold time
are the end of the running entry, cut at CT as above, which gives CT plus the new list's time for
the last entry. The cut at the cycle end takes effect from the start of the cycle, or 3 cycles after
PENDING is set when the change is armed within the cycle. The engine's compares of a cycle settle
after its start, so such a cut never takes effect earlier than 9 cycles after the first cycle whose
PTP time reaches the cycle start. In the example under Config change, class 3 is open in both
entries. Its close time is S + 562 ns until the cycle end, S + 884 ns in the rest of entry 0, and CT
plus the time class 3 stays open in the new list in entry 1. From 7 cycles after PENDING is set the
close time is never later than the gate really closes, and is earlier only when a run saturates or
the last old cycle is extended.

A saturated run follows the cut list as well, so from an earlier cycle it can reach past the point
where an extended cycle leaves that list. That point is no earlier than CT - OperCycleTimeExtension.
So when OperCycleTimeExtension is not zero, in each old cycle before the last one (a cycle start S
with CT later than S + OperCycleTime + OperCycleTimeExtension), a close time or next hold time whose
run saturates and that is later than CT - OperCycleTimeExtension is cut to that time, whether or not
the last old cycle is extended. The cut takes effect from the start of the cycle, or when the change
is armed within the cycle, in the same cycle as the cut at the cycle end above. For example, take
the oper list {gates 0x01 for 11 us, gates 0x00 with Set-And-Hold-MAC for 5 us}, OperCycleTime
10 us, OperCycleTimeExtension 8 us, and CT = S + 13 us. Class 0 is open in the only entry that runs
in a cut cycle, and no entry that runs holds. Before S the close time of class 0 and the next hold time
read S + 5 us, and in the extended cycle the gate closes and the hold starts at S + 11 us.

For example, a list of seven entries of 5 us with class 0 open, then 65 us with every gate closed,
gives entry 0 an open run of 30 us for class 0. In entry 0 the close time of class 0 is the cycle
start plus 35 us, so a 1,518-byte copy (12.3 us at 1 Gb/s) fits even though each entry is shorter
than the copy.

Time steps
~~~~~~~~~~

A SET or ADD closes every gate of every port that has GATE_ENABLE set and an oper list, sets its
hold (Hold and release), and sets RESYNC. ``gate_state`` shows 0x00 from ``GATE_LATENCY`` - 1 cycles after the first cycle that shows
the new time. Each engine then finds its place at the
new time with the shared divider, as (now - OPER_START) modulo OperCycleTime (a floor modulo, so a
time before OPER_START works too), and follows its schedule again. Within ``RESYNC_CYCLES`` of the
step every port follows its schedule at the new time. A pending change keeps its change time, and
so does a change that is being accepted, whose CT is computed from T0 as usual. The cycle in which
the new time lands then ends at CT by the rule of Config change, as any old cycle does. So a step
into the time between the cycle end and CT of an extended cycle does not continue that cycle. The
engine runs the cycle that the modulo gives, which is extended again when CT is past its end.

A time step always makes the engine find its place again. When the step takes the time to CT or
past it, whether the change was already pending or was still being accepted, the swap happens
first and the engine then finds its place in the new list. RESYNC is set and the gates are closed
until it has, on a port that had no oper list before the swap as well. After a step during the
acceptance, the place in the new list can only be found once the change is pending, so
``RESYNC_CYCLES`` then counts from the swap. For example, with a change
pending for CT = 11,853 ns and the time stepped to 16,381 ns in the cycle after PENDING is set,
OPER_START shows 11,853 ns, and once RESYNC clears the gates are those of the entry that runs
4,528 ns into the new list's cycle (modulo OperCycleTime).

Until a change that is being accepted is pending or refused, the engine cannot tell which list runs
at the new time. After a step during the acceptance the gates therefore stay closed until then,
even when the step stays before CT, and ``RESYNC_CYCLES`` counts from the end of the acceptance.

802.1CB
-------

A frame whose lookup hit an entry with STREAM_VALID belongs to that stream, unless the stream entry
has an uncorrectable error. For a frame of a stream, one of the following applies:

================  ==============  ======================================================================
Frame             Stream setting  Action
================  ==============  ======================================================================
carries an R-TAG  REC_ENABLE      sequence recovery at admission step 4
carries no R-TAG  GEN_ENABLE      takes GEN_SEQ, which then counts up modulo 2^16, when the frame is
                                  admitted
otherwise                         forwarded without recovery or generation
================  ==============  ======================================================================

So a stream can generate and recover at once, for different frames. Frames dropped before step 4,
by a flush as well (Flush, step 1), do not consume a sequence number and never reach recovery.
Replication is the FDB mask.

Sequence recovery follows IEEE 802.1CB-2017, 7.4.3.4 (vector) and 7.4.3.5 (match), with delta the
frame's sequence number minus RecovSeqNum, modulo 2^16, as a signed 16-bit number, and h the
history length. SequenceHistory has h bits, and bit n stands for RecovSeqNum - n. The first row
that matches applies.

===================================  ==================================  ====================================
Case                                 Vector                              Match
===================================  ==================================  ====================================
TakeAny is 1                         pass, RecovSeqNum = seq,            pass, RecovSeqNum = seq, TakeAny = 0
                                     SequenceHistory = 1, TakeAny = 0
delta >= h or delta <= -h            discard, rogue                      as the rows below
delta < 0, history bit -delta clear  pass out of order, set the bit      pass out of order, RecovSeqNum = seq
delta < 0, history bit -delta set    discard                             pass out of order, RecovSeqNum = seq
delta = 0                            discard                             discard
delta = 1                            pass, shift SequenceHistory left    pass, RecovSeqNum = seq
                                     by 1, set bit 0, RecovSeqNum = seq
delta > 1                            pass out of order, shift            pass out of order, RecovSeqNum = seq
                                     SequenceHistory left by delta, set
                                     bit 0, RecovSeqNum = seq
===================================  ==================================  ====================================

Every pass counts in PASSED and every discard in DISCARDED, so PASSED + DISCARDED is the number of
frames that reached recovery. A rogue frame also counts in ROGUE, and a pass out of order in
OUT_OF_ORDER. A pass after TakeAny counts in neither. Every pass restarts the reset timer. The
match algorithm does not eliminate a duplicate once copies of different numbers interleave (A0,
A1, B0 passes number 0 twice, as the standard does), so it suits only paths that keep order.

A WRITE that changes MATCH or HISTORY_LENGTH keeps RecovSeqNum and SequenceHistory as they are,
and the rows above apply to them from the next frame. A copy of RecovSeqNum is therefore
discarded whatever the history. Match recovery leaves SequenceHistory alone, and a vector stream
keeps only h bits of it, so after a WRITE that turns MATCH off or makes the history longer, a
late copy of an older number that was passed before can find its bit clear and pass again. After
MATCH is turned off, a number that was never passed can also find a bit set by the vector passes
before MATCH was set, and is discarded. For example, after a RESET a vector stream with h = 8
passes 10, 11 and 12, a WRITE sets MATCH and 15 passes, and a WRITE clears MATCH again. The first
copy of 14 has delta = -1, finds bit 1 set (from 11) and is discarded. A RESET after the WRITE
avoids both.

The reset timeout is checked when a frame reaches recovery, before the table above. Let t be bits
63:20 of the residence clock's ns count in that cycle, and t_last the value of t when the stream
last passed a frame. If STREAM_TIMEOUT is not 0, TakeAny is 0 and t - t_last is at least
STREAM_TIMEOUT, the recovery is reset (TakeAny = 1, SequenceHistory = 0, RecovSeqNum = 0xFFFF) and
RESETS counts one. The frame is then taken as the first after the reset, so it passes. A stream that
already has TakeAny set is not reset again. Because t covers the whole residence clock, a long idle
period never looks short.

The vector algorithm needs the timeout to run out in time. Once h - 1 consecutive numbers are
lost on every path, each later frame is rogue until the timer runs out, and after 2^16 - h + 1
frames the numbers alias back into the window. STREAM_TIMEOUT must therefore be shorter than the
time the talker takes to send 2^16 - h + 1 frames (65,505 frames with h = 32, or 4.4 ms of minimum
frames at 10 Gb/s).

Stream commands enter the recovery pipeline in the same slots as frames, so every frame sees a
command's result wholly or not at all, in the order in which they were issued. Back-to-back frames
of one stream take the newest entry through a bypass, whatever their spacing. The model findings
behind these rules are in doc/frer_recovery.rst.

Latent error detection (IEEE 802.1CB-2017, 7.4.4) is not implemented.

Frame preemption
----------------

Every port can carry an express and a preemptible stream of frames, joined on the line by a MAC
merge sublayer (IEEE 802.3-2018 clause 99, and IEEE 802.1Q-2018 clause 6.7.2 and 8.6.8.4 for the
preemption status and the hold and release operations). A long preemptible frame then delays an
express frame by at most the blocking bound ``B`` below instead of its whole length. With
MM_CTRL.P_ENABLE clear and every class express, which is the reset state, a port behaves exactly as
without preemption: every frame is an express frame and starts with the SFD.

Line format
~~~~~~~~~~~

An mPacket starts with a preamble and a start mPacket delimiter (SMD). A frame that is not cut is
one mPacket. A cut frame is an initial fragment and one or more continuation fragments.

=====================  ==============================  ===============================  =============
mPacket                Preamble and SMD                Then                             Ends with
=====================  ==============================  ===============================  =============
express frame          7 x 0x55, SMD-E 0xD5            the frame                        FCS
preemptible, whole or  7 x 0x55, SMD-S0..S3 (0xE6,     the frame's first octets         FCS, or mCRC
initial fragment       0x4C, 0x7F, 0xB3)                                                if cut
continuation fragment  6 x 0x55, SMD-C0..C3 (0x61,     fragment count octet (0xE6,      FCS, or mCRC
                       0x52, 0x9E, 0x2A)               0x4C, 0x7F, 0xB3 for 0 to 3),    if cut again
                                                       then the next frame octets
verify                 7 x 0x55, SMD-V 0x07            60 octets 0x00                   mCRC
respond                7 x 0x55, SMD-R 0x19            60 octets 0x00                   mCRC
=====================  ==============================  ===============================  =============

The index of SMD-S and SMD-C is the frame count, which the transmitter advances by one, modulo 4,
for every preemptible frame it starts. It starts from 0 after a reset of the transmit domain or of
the core, because either reset drops the preemptible frame under way. Every fragment of one frame carries
the same frame count. The fragment count of the first continuation fragment of a frame is 0, and it
advances by one, modulo 4, with every further continuation fragment.

The FCS of a preemptible frame covers the whole frame, across all its fragments, exactly as if it
had not been cut. The mCRC of a non-final fragment is the FCS that the frame octets sent so far
would have as a whole frame, with its last two octets on the line inverted (the CRC value XORed with
0x0000FFFF in the bit order of IEEE 802.3 clause 3.2.9). In zlib's terms, an mCRC is
``crc32(octets so far) ^ 0xFFFF0000``, sent least significant octet first.

A non-final fragment carries at least 64 x (1 + a) - 4 frame octets, where a is the addFragSize in
force (MM_CTRL.ADD_FRAG_SIZE, 0 to 3), and a cut always leaves at least 60 frame octets and the FCS
behind it. A preemptible frame of 123 + 64 x a octets or less, FCS included, is therefore never cut.

Every mPacket keeps the release 1.0 rules of each variant: the 12 idle octets between mPackets,
and on XGMII the start in lane 0 with no deficit idle count.

Transmit
~~~~~~~~

A frame's stream is the preemption status of its traffic class (MM_CLASS_PREEMPT), taken when the
frame is committed for transmission. A port commits at most one frame per core cycle, and an express
frame first when both streams have one ready. The metadata word of every frame carries its place in
the port's commit order modulo 16 (``commit_seq``), counted from 0 after a core reset over the frames
whose metadata word enters either transmit FIFO, so a frame dropped by a flush before its metadata
word leaves no gap. The count starts from 0 again whenever the port's transmit domain has been
reset, since both transmit FIFOs are then empty, and the port side expects 0 first after its own
reset. No preemptible class is selected while the hold is set. A change of
MM_CLASS_PREEMPT blocks the class at once, and the class moves to its new stream when every frame
that was in its old stream at the change, of any class, has ended on the line or
was dropped before its metadata word. The core commits the frames of a port in one order, across both
streams, and frames start on the line in that order. Preemption only cuts a preemptible frame that
is already on the line: it never lets a later frame start ahead of an earlier one.

The port side tells the core of every frame's end on the line, express or preemptible, by a pulse of
one core cycle on the stream's bit of ``tx_frame_end``, once the MAC has sent the frame's last octet
(its FCS) on the line. A frame cut off by a transmit reset, its FCS included, gives no pulse, and
the core forgets the frames it was waiting for when the port's transmit domain has been reset.

While preemption is active on a port, an express frame that is ready while a preemptible frame is on
the line cuts it. The fragment ends at an allowed octet, with its mCRC, the express frames that are
ready go out in order, each after the usual gap, and the preemptible frame then resumes with a
continuation fragment. The cut is placed as late as it can be without delaying the express frame,
and never earlier than the first octet at which the size rules above allow it. Every express and
preemptible frame's SFD or SMD-S leaves exactly the fixed commit-to-SFD time after its commit event
(``TX_EVENT_TO_SFD``), so every egress timestamp, correctionField included, stays exact in both
streams, whether the frame was cut or cut another.

A flush can end a preemptible copy after an express frame has placed a cut in it (see Flush). What
follows depends on where the copy's last octet falls against the word of 8 frame octets of the
fragment that holds the cut octet (octets 8k + 1 to 8k + 8 of the fragment). A copy that ends ahead
of that word goes out whole and aborted, and no cut is made. A copy that ends in it stops at its
last octet or at the cut octet, whichever comes first, and goes out aborted with no continuation,
so part of the flush's eight zero bytes can be left off. A copy that ends past it is cut as usual,
and its last continuation goes out aborted, possibly shorter than the 60 octets of the size rules.
A cut is never carried over to a later frame.

Preemption is active when MM_CTRL.P_ENABLE is set and either MM_CTRL.VERIFY_DISABLE is set or the
verify state is SUCCEEDED. While it is not active, the frames of both streams go out whole as express
frames (SMD-E), in commit order. The active state and the addFragSize in force change only while no
preemptible frame is under way on the line or granted to start, and the port reports each change to
the core (MM_STATUS). A change of MM_CTRL therefore takes effect at the end of the preemptible frame
on the line, if any, or of the one already granted behind it, and no further preemptible frame is
granted until it has.

The port-wide commit sequence number (4 bits, modulo 16) starts at 0 when the transmit link comes
up and advances by one with every frame committed in either stream. A frame is granted when it
carries the next number, or when the other stream holds no frame at all. With every class express,
a source that leaves the number at 0 therefore sees the timing of release 1.0.

Frames of both streams that wait for the line leave back to back as under Transmit, each mPacket
starting exactly its wire time after the start of the one before, also after a continuation. For
that, the next preemptible frame is granted while the preemptible frame before it is still on the
line. This is not done while a cut is chosen in the frame on the line, while a verify or respond
mPacket waits, or while a change of the active state or addFragSize waits. The next frame is then
granted once the frame before has ended, and it starts up to ``TX_EVENT_TO_SFD`` later than back
to back, which leaves the mPacket or the change its gap.

A preemptible frame is released to the line only when its editor holds at least
``PRE_RELEASE_WORDS`` transmit FIFO words of it, or all of it, against ``RELEASE_WORDS`` for an
express frame (see the fixed latency table). It waits for the line only from its release on, so a
preemptible frame committed while a short frame is on the line can start later than back to back,
by at most ``PRE_RELEASE_EXTRA``, while its words are brought. A copy that ends short of its length, such as one cut
by a flush, is released in either stream once its last word is in the FIFO. The preemptible
transmit FIFO holds ``PRE_TX_FIFO_DEPTH`` words.

Verify
~~~~~~

The verify state machine of IEEE 802.3-2018 clause 99.4.7.3 runs in each port's transmit domain.

=========  ========================================================================================
State      Meaning
=========  ========================================================================================
DISABLED   MM_CTRL.VERIFY_DISABLE is set, whatever P_ENABLE. No verify mPacket is sent.
INITIAL    P_ENABLE is clear, or a port reset, a change of VERIFY_DISABLE or a clear of P_ENABLE has
           just restarted verification.
VERIFYING  P_ENABLE is set. A verify mPacket is sent, and another one every MM_VERIFY_TIME ms while
           no respond mPacket has been received, 3 in all.
SUCCEEDED  A respond mPacket was received while VERIFYING.
FAILED     The verify time ran out after the third verify mPacket with no respond.
=========  ========================================================================================

SUCCEEDED and FAILED hold until P_ENABLE is cleared, VERIFY_DISABLE changes, or the port's transmit
or receive domain is reset, which return the state to INITIAL. A respond mPacket is sent for every
valid verify mPacket received while P_ENABLE is set, in any verify state, as long as fewer than
three responds wait. A verify that arrives while three wait gets none. Verify and respond mPackets
go out only between frames, never inside a preemptible frame's fragments, and each delays a waiting
frame by at most its own 84 octet times (preamble, 64 octets and the gap).

Receive
~~~~~~~

The receive MAC recognizes every SMD and the fragment count, keeps the CRC of the preemptible frame
under assembly across its fragments, and tells a non-final fragment (its last four octets are a good
mCRC) from a final one (a good FCS). A preemptible frame is reassembled into the port's preemptible
stream and an express frame goes to the express stream, and each stream then passes the receive
rules of release 1.0 on its own (Frame handling). The mCRC octets are not part of the frame. The
minimum receive gaps of release 1.0 hold between all mPackets.

==================================================  ==============================================
mPacket received                                    Outcome
==================================================  ==============================================
SMD-E                                               express frame, as in release 1.0
SMD-Sn, P_ENABLE set, no frame under assembly       a new preemptible frame with frame count n
SMD-Sn, P_ENABLE set, a frame under assembly        the frame under assembly ends with a receive
                                                    error (assembly error), and a new frame starts
SMD-Cn, right frame count and fragment count        its octets continue the frame under assembly
                                                    (a fragment received)
SMD-Cn, frame count or fragment count wrong         the frame under assembly ends with a receive
                                                    error (assembly error), the fragment is dropped
SMD-Cn, no frame under assembly                     dropped (SMD error)
SMD-V or SMD-R, P_ENABLE set                        consumed; with 60 zero octets and a good mCRC
                                                    it is a valid verify or respond
any SMD other than SMD-E, P_ENABLE clear            dropped (SMD error)
an unknown SMD                                      dropped (SMD error)
fragment ending with neither a good mCRC nor FCS    the frame ends with an FCS error (assembly
                                                    error)
final fragment with a good FCS                      the frame ends, assembly OK if it had a
                                                    continuation
==================================================  ==============================================

A frame under assembly that is ended by an error keeps the octets already passed and ends with the
error status, so the ingress drops it as a receive or FCS error. An express frame may arrive between
the fragments of a preemptible frame and is received as usual. Clearing P_ENABLE ends a frame under
assembly with a receive error as soon as none of its fragments is being received. A continuation
is being received from its SMD-C on if P_ENABLE was set at that SMD-C, so clearing P_ENABLE right
after it still lets the fragment join the frame.

On GMII every octet up to the first 0xD5 is preamble, as in release 1.0, so an express frame is
received exactly as before. The other SMDs count only after exactly seven 0x55 octets from the start
of the burst, or exactly six for SMD-C, whose fragment count octet follows it. After exactly seven
0x55 octets, an octet other than 0x55, SMD-E, SMD-S, SMD-V and SMD-R is an unknown SMD. This
includes SMD-C, which counts only after six. On XGMII the /S/ in lane 0 or 4 is followed by five
0x55 octets and then either 0x55 and the SMD, or SMD-C and the fragment count octet. 0x55 followed
by an octet other than 0x55, SMD-E, SMD-S, SMD-V and SMD-R, SMD-C included, is an unknown SMD, and
0x55 followed by 0x55 is no start. Any other start is ignored as in release
1.0. A fragment count octet that is none of the four values is a wrong fragment count.

A fragment is non-final when it has at least four octets, its last four octets are a good mCRC and
it has no receive error. A fragment with a receive error, or one cut because the receive FIFO was
full, ends the frame with that status even if its mCRC is good. A fragment with a receive error
and a good mCRC counts no assembly error. The length L of a reassembled frame counts its octets
over all fragments without the mCRCs, and its status follows the precedence of release 1.0:
receive error, runt (L under 64), oversize, FCS error (the last fragment ends with neither a good
mCRC nor a good FCS), OK. An oversize frame is cut after 2,001 octets, and the rest
of its fragments is taken in without being passed on. A single mPacket of more than 2,001 octets
is cut by the MAC, which checks none of its later octets, as in release 1.0. It ends its frame as
oversize and counts no assembly error, whatever its last four octets, and a continuation behind it
finds no frame under assembly.

Each mPacket is judged with P_ENABLE as the receive domain saw it at the mPacket's SMD, so the
start-of-frame event and the stream always agree. An unknown SMD, a verify or respond mPacket and an
express frame between two fragments leave the frame under assembly as it is. A valid verify or
respond mPacket has exactly 60 zero octets, then a good mCRC, and no receive error.

The counters count as follows:

======================  ===================================================================
Counter                 Counts
======================  ===================================================================
MM_FRAG_RX              every SMD-Cn accepted into the frame under assembly
MM_ASSEMBLY_OK          every frame whose last fragment ends with a good FCS after one or
                        more continuations, unless it was cut as oversize
MM_ASSEMBLY_ERROR       every frame ended by a new SMD-Sn, a wrong SMD-Cn or the clear of
                        P_ENABLE, and every SMD-Sn or accepted SMD-Cn that ends with neither
                        a good mCRC nor a good FCS, including a frame that was never cut,
                        but not an mPacket that the MAC cut as oversize
MM_SMD_ERROR            every mPacket that the table above drops as an SMD error
======================  ===================================================================

The receive start-of-frame event is raised, with its stream, only for a start that goes into a
stream: SMD-E and an accepted SMD-S. It comes at the same time after the SMD as release 1.0's event
after the SFD, so receive stamps are unchanged. A continuation raises no event. Each stream's event
is captured and paired with that stream's frames on its own, with PORT_RX_LATENCY and the lane-4
correction as in release 1.0, and two events of one port in one cycle are both captured.

In the core the two streams of a port share the port's write slot, PORT_QUOTA and CELLS_USED, and
both count in the port's receive counters. A preemptible frame keeps its cells, its lookup result
and its timestamp while express frames pass between its fragments. Its receive stamp is the time of
its SMD-S, so an express frame received between its fragments has a later stamp but is settled
first, and its receive timestamp FIFO entry is ahead of the preemptible frame's.

Hold and release
~~~~~~~~~~~~~~~~

Every gate control list entry has an operation (ADMIN_GATES.OP): SetGateStates (0),
Set-And-Hold-MAC (1) or Set-And-Release-MAC (2), IEEE 802.1Q-2018 Table 8-7. Value 3 is stored and
read back, and acts as SetGateStates. A Set-And-Hold-MAC entry sets the port's hold, a
Set-And-Release-MAC entry clears it, and a SetGateStates entry leaves it as it is. The operation is
written, stored in all three copies, copied back, voted and scrubbed with the gate states.

The hold of an entry depends on the list alone. It is the one left by the latest Set-And-Hold-MAC or
Set-And-Release-MAC entry at or before it in the cycle, and for a SetGateStates entry ahead of the
first such entry, the one left by the last such entry of the cycle. Entries that the cycle time cuts
off do not count for the entries that run in every cycle. Only an extended cycle runs them (Config
change), and there each takes the hold left by the latest such entry at or before it. A list with
neither operation never holds. So every cycle holds alike, the first one after a config change
included, and at the change time the hold follows the new list from its entry 0 whatever the old
list did. For example, with entries 0 to 3 of 3 us in a 12 us cycle and the operations
SetGateStates, Set-And-Release-MAC, SetGateStates and Set-And-Hold-MAC, the hold is set in entries 3
and 0 and clear in entries 1 and 2, from the first cycle on. Note that IEEE 802.1Q carries the hold
over from the old list into the new list's first SetGateStates entries, which we do not.

The hold is clear while GATE_ENABLE is 0 or no oper list runs. While the engine finds its place
after a time step (RESYNC, see Time steps), the hold is set, together with the gates closed, because
the engine cannot tell whether a hold runs at the new time. It then follows the list again.

The gate engine keeps the hold of the running entry in its three copies with the gate states. The
voted hold is registered once more before it leaves the gate control, because it crosses into the
transmit domain and must start at a flop. So the hold shows one core cycle after the gate states,
``GATE_LATENCY`` + 1 cycles after the boundary, to the port's MAC merge sublayer, to transmission
selection and in HOLD_STATE. An upset of the hold in one copy is outvoted and counted like any upset
of the engine state.

While the hold is set and preemption is active, no preemptible frame or continuation starts, and a
preemptible frame on the line is cut at its first allowed octet. The core selects no preemptible
class during a hold. While preemption is not active, a hold does not cut a frame.

A frame granted before the hold was seen still starts, because its SMD-S time is fixed by its
commit event. If it was granted while the frame before it was still on the line (see Transmit under
Frame preemption), the hold does not cut that frame. It goes out whole and ends before the granted
frame starts, and the granted frame is cut at its first allowed octet instead. Cutting the frame
before would make the granted frame start while a frame is paused, which a receiver takes as an
assembly error.

MM_HOLD_ADVANCE and MM_RELEASE_ADVANCE give two worst cases in whole ns. holdAdvance runs from the
first core cycle whose PTP time reaches a Set-And-Hold-MAC boundary until the line carries no
preemptible octet, and releaseAdvance from the first core cycle that reaches a Set-And-Release-MAC
boundary until the first octet of a fragment that waits in the port (a paused continuation, or a
frame that asks for its start) can be on the line. Both follow the active state and addFragSize
in MM_STATUS and change only with it. A frame still queued in the core after the release is
selected as usual and is not covered by releaseAdvance.

The hold reaches the port ``GATE_LATENCY`` + 1 core cycles after the boundary and crosses into the
transmit domain through a two-flop synchronizer, which takes up to three transmit cycles. The MAC
merge sublayer acts in the first transmit cycle that sees the hold, so the worst case is a
preemptible frame granted in the cycle before. Its commit event comes in that first cycle and its
SMD-S ``TX_EVENT_TO_SFD`` later. While preemption is active, a frame of up to 123 + 64a octets (the
run of ``B`` that cannot be cut) then goes out whole. A longer one is cut after 60 + 64a frame
octets and its mCRC, and a frame already under way is cut at its next allowed octet, so both end
sooner. A frame that goes on whole because the next one was granted behind it ends before that one
starts. While preemption is not active the port does not act on the hold. The core then keeps
preemptible frames away from the hold by selecting none during it and by checking every one against
the next hold time, and the figure allows for one frame of the longest size (2,006 octets) granted
just before the hold arrives. On release the sublayer restarts a paused fragment, or grants a
waiting frame, in the first transmit cycle that sees the hold clear. A restart reaches the line one
cycle later, and a grant after the editor path of 16 cycles and one more, which is the worst case.

==================================  ===============================  ===============================
Term                                ``mts_switch_bus``               ``mts_switch_payload``
==================================  ===============================  ===============================
``GATE_LATENCY`` (G)                4 core cycles                    4 core cycles
hold register (H)                   1 core cycle                     1 core cycle
synchronizer (Y)                    3 transmit cycles                3 transmit cycles
``TX_EVENT_TO_SFD`` (D)             23 transmit cycles               16 transmit cycles
SMD octet                           1 transmit cycle                 1 transmit cycle
run behind the SMD, active (R)      123 + 64a transmit cycles        ceil((123 + 64a) / 8) cycles
run behind the SMD, not active (R)  2,006 transmit cycles            251 transmit cycles
grant to the line (P)               17 transmit cycles               17 transmit cycles
transmit cycle (T)                  8 ns                             6.4 ns
==================================  ===============================  ===============================

With the core period of 1/533 MHz, the figures are:

* holdAdvance = ceil((G + H) x 1.876 ns + (Y + D + 1 + R) x T)
* releaseAdvance = ceil((G + H) x 1.876 ns + (Y + P) x T)

==============  ==================  ======================
holdAdvance     ``mts_switch_bus``  ``mts_switch_payload``
==============  ==================  ======================
active, a = 0   1,210 ns            240 ns
active, a = 1   1,722 ns            291 ns
active, a = 2   2,234 ns            343 ns
active, a = 3   2,746 ns            394 ns
not active      16,274 ns           1,744 ns
==============  ==================  ======================

releaseAdvance is 170 ns on the bus variant and 138 ns on the payload variant, in every state.

For example, on the bus variant with a = 0 the hold shows at the port after 9.4 ns and the
synchronizer adds up to 24 ns. A frame of 123 octets granted just before then has its SMD-S 184 ns
later, and its last octet ends 992 ns after the SMD-S starts, so the line is free of preemptible
octets 1,210 ns after the boundary. Note that a boundary at a PTP time between two core cycles is
counted from the later cycle, so against the boundary itself a figure can be up to one core period
short.

Fit rule with preemption
~~~~~~~~~~~~~~~~~~~~~~~~

The fit check of release 1.0 (Transmission selection) projects when each committed frame starts and
ends on the line. With preemption both streams of a port share one projection, kept in commit order
in the same units, and the core holds four times for it: F, when the line is free of every committed
frame; X, the end of the last committed express frame; and S and E, the start and end of the last
committed preemptible frame. T is the release 1.0 floor (now plus the path latency), and T_P, the
floor of a preemptible frame, is T plus ``PRE_RELEASE_EXTRA``, the longest time the port's read slot
takes to bring the words by which the preemptible editor's release level exceeds the express one. A
frame of wire time W is projected as follows, and is refused by the fit check, as in release 1.0, when its end plus
PORT_GUARD is later than its limit.

=========================  ===========================================  ==========================
Frame                      Projected start P                            Limit
=========================  ===========================================  ==========================
preemptible                max(T_P, F)                                  the earlier of its class's
                                                                        close time and the next
                                                                        hold time
express, preemption        max(T, X, min(E, max(S, T) + B))             its class's close time
active
any frame, preemption not  max(T, F)                                    its class's close time
active
=========================  ===========================================  ==========================

When a preemptible frame is committed, S = P, E = P + W and F = E. When an express frame is
committed, X = P + W. If P is earlier than E, the express frame cuts the preemptible one, whose end
moves to E + W + C, where C is the cut's own cost (mCRC, gap and continuation preamble: 24 octet
times in the bus variant, 32 in the payload variant), and F becomes the later of the new E and X.
Otherwise F = X. B bounds the wait of an express frame from the later of the moment it is ready
at the line (T) and the start of the preemptible frame ahead of it (S), because a remainder of up to
123 + 64a octets may not be cut however long the preemptible frame is. When the hold sets while E
is later than the present time, the held remainder will resume with a continuation, so E and F move
by C once, and while the hold is set they move forward with the time, because the remainder waits
for the release. An express frame committed in that time goes ahead of the held remainder, which
may resume before the express frame ends, so E moves to the later of E and P, plus W and C, as for
a cut, and F becomes the later of F, the new E and X. The
projection is never earlier than
the line really becomes free, so a frame that fits never overruns its limit. It may be later,
because consecutive express frames that share one cut each count C.

The next hold time comes from a ninth precomputed run. With every entry the precompute at a config
change stores its hold run, the time from the entry's end to the start of the next Set-And-Hold-MAC
entry, following the list through the cycle end into the next cycle with the cycle time's cut. It is
0 when the next entry is a Set-And-Hold-MAC entry and saturates at ``OPEN_RUN_CAP`` like the open
runs, also in a list without a Set-And-Hold-MAC entry. No preemptible class is selected while the
hold is set.

The gate engine shows the next hold time beside the close times, with the same timing. It is the
end of the current entry plus the entry's hold run, as the close time of a ninth class that only a
Set-And-Hold-MAC entry closes. While the engine finds its place after a time step it is the end of
the current entry, and with GATE_ENABLE at 0 or no oper list it is infinite (all ones). While a
change is pending, a next hold time later than CT is cut to CT if the new list holds in its entry 0,
and otherwise to CT plus the duration of entry 0 and its hold run, with the first 7 cycles of the
cut going to CT itself as for the close times. For example, with five entries of 2 us in a 10 us
cycle and a Set-And-Hold-MAC entry 2, entry 4 stores a hold run of 4 us, so in entry 4 the next hold
time is the next cycle start plus 4 us.

While a change of the active state or of addFragSize is under way (MM_CTRL differs from what the
port last reported in MM_STATUS), the core counts with the worse of the two settings: not active
before active, and the larger addFragSize.

The hardware keeps to this rule with the following allowances, each of which can only make a frame
later or refuse it.

* Every frame of a preemptible class is checked against the next hold time, and starts from T_P,
  also while preemption is not active.
* A preemptible frame placed at T_P can be placed up to one core cycle later.
* Like F, the times X, S and E are not counted down in the cycle of a commit.
* An express frame committed while preemption is active takes its start and the E it compares with
  from two core cycles before its choice, and its updates of X, E and F take effect three cycles
  after its commit. Each such frame can therefore leave the projection later than the rule by up to
  seven core cycles, and these add up while the line stays busy.
* The charge of C for a hold is made two to five cycles after the hold sets, once no update of a
  commit is under way. If the hold has cleared by then, E and F end one cycle later than the rule.
  Because E can be later than the rule's, a hold may also stop E and F, and charge C, where the
  rule would not.

A frame chosen in the cycle in which the hold sets is placed ahead of the hold. After a commit
while preemption is active, after a change of the setting in force or of a class's stream, when a
hold stops E, and when its charge of C is made, the port commits no frame for nine cycles, so no
frame is checked against times that still lack the charge.

=========  ===========================================  ==================================
Variant    ``B``, octet times                           at a = 0
=========  ===========================================  ==================================
bus        8 + (123 + 64a) + 12 = 143 + 64a             143 octets, 1,144 ns
payload    (143 + 64a) rounded up to a multiple of 8    144 octets, 115.2 ns
=========  ===========================================  ==================================

``B`` is the preamble of a continuation, the longest run that cannot be cut and the gap, and is never
less than a verify mPacket with its gap (84 octet times). The payload variant rounds up because
every mPacket starts in lane 0.

An express frame committed after a preemptible frame may still cut it, and the remainder may then go
out after its class's gate has closed. That is the only case in which octets of a frame are on the
line outside its class's window.

Counters and status
~~~~~~~~~~~~~~~~~~~

Each port counts, as IEEE 802.3-2018 clause 30.14.1 defines them: continuation fragments sent
(MM_FRAG_TX) and received (MM_FRAG_RX), preemptible frames reassembled from two or more fragments
with a good FCS (MM_ASSEMBLY_OK), frames ended by an assembly error (MM_ASSEMBLY_ERROR), mPackets
dropped for an SMD error (MM_SMD_ERROR), and transitions of the hold from clear to set
(MM_HOLD). MM_STATUS shows the verify state, whether preemption is active and the addFragSize in
force, as the port last reported them. The MAC merge sublayer lives on the port side and, like the
MACs, is not hardened.

Resets
~~~~~~

A transmit reset cuts the line in mid-fragment and drops the frames of both streams on the port
side. A receive reset drops the frame under assembly and the frame being received, and in the core
the frames under reception in both streams, each counted in DROP_RX_ERROR with its cells freed. A
flush drops the frames under reception in both streams, as in release 1.0. Verify restarts
from INITIAL after a reset of either port domain, and the core counts preemption as not active until
the port reports again. After a core reset MM_CTRL is at its reset value, so P_ENABLE is clear.

Protection
----------

ECC
~~~

Every word of the RAMs in the protected RAM table is a Hsiao SECDED code word. A read that finds a
single-bit error returns corrected data and counts in ECC_CORRECTED of its RAM. A read that finds an
uncorrectable error counts in ECC_UNCORRECTED and has the effect given in that table. Every read
counts, whoever reads (a frame, a command or the scrubber), so a word read twice counts twice. A
read counts once however many of its code words (buffer lanes, FDB ways, the three words of a
stream entry) had the error. The one exception is a REFCOUNT read by a release that comes within
four cycles of an earlier release or the admit of the same frame. It takes the count from that
earlier write, which overwrites the word it read, so the result of its read is ignored, neither
counted nor acted on.
Scrubbing writes corrected FDB and stream words back. The other RAMs are not written back, since
their words are rewritten with every new frame. A word with an uncorrectable error is never
written back.

The frame information word and the descriptors are read a fixed number of times, so their counts
follow from the traffic. Admission writes a frame's information word once, at its head cell, and
one descriptor for each copy into the ring of the copy's queue. The egress ports then read them as
follows.

==========  ====================================  =================================================
RAM         Reads                                 When
==========  ====================================  =================================================
FRAME_INFO  one for every copy that is sent       after the commit of the copy, before its first
                                                  word enters the transmit FIFO
DESCRIPTOR  one for every enqueued copy           when the egress port takes the copy from its
                                                  queue, at the commit of a copy that is sent or
                                                  the discard of one during a transmit reset
==========  ====================================  =================================================

For example, a broadcast frame from port 0 of the bus variant has seven copies, so its frame
information word is read seven times and each of its seven descriptors once. A copy discarded
during a transmit reset (DROP_LINK_DOWN) reads its descriptor and no frame information. A copy
still queued when a flush clears the queues reads neither, and a copy that a flush cuts reads its
frame information at most once.

The head of every queue waits in flops as a DESCRIPTOR code word with its check bits. A descriptor
that enters an empty queue is encoded into the head from the enqueue. A descriptor that becomes
the head behind an earlier copy is copied into the head from its ring word as stored, with any
error in it. Transmission selection takes the length and R-TAG action of every head corrected, and
this neither counts nor changes the head. The read of the rule is made at the take, where the head
word is checked. For a descriptor that entered an empty queue, the ring word is read as well, by a
read-back that the take starts. The read-backs of the ports are served in turn, so the ring word
is read between 2 and ``NUM_PORTS`` + 1 cycles after the take (at most 9 cycles in the bus variant and
5 in the payload variant). The read counts once, for the worse of the two words. So a single-bit
upset counts one ECC_CORRECTED for its copy when it hits:

* the head flops while the copy waits there, or
* the ring word before it was read into the head behind an earlier copy, or
* the ring word before its read-back, when the copy entered an empty queue.

An upset in the ring word after that read is never seen. For example, a flip of the ring word of a
copy that entered an empty queue, one cycle after its take, counts one ECC_CORRECTED, and a flip 10
cycles after the take is never seen in either variant. In every case the copy is selected and sent
as if there were no upset. A head word with an uncorrectable error
is never selected. It is found in the cycle after it enters the head, without waiting for a take,
counts one ECC_UNCORRECTED, starts a flush, and its copy is then a copy still queued. We withdraw
it at once because a head behind a closed gate could otherwise hold a known error for a whole gate
cycle. A ring word that becomes the head behind an earlier copy therefore starts the flush a few
cycles after the take of that copy, which its port is then reading, so that copy is cut as well
(Flush, step 2). For example, with three copies held in one queue, an uncorrectable ring word of
the third cuts the second and leaves the first whole. An uncorrectable ring word found by the read
at a take counts in the same way and starts a flush, which cuts that copy. A head word that becomes
uncorrectable in the cycle of its take, after its copy was chosen on a good head, is treated alike.
The copy is taken and read, its take counts one ECC_UNCORRECTED, and the flush that it starts cuts
the copy while its last buffer word is still unread. A count reaches ECC_CORRECTED or ECC_UNCORRECTED within 24 cycles of the take, and one cycle later for each other
DESCRIPTOR event still waiting to be counted.

TMR
~~~

The gate control lists are held in three copies. Every read returns the bitwise majority, and a
read that finds the copies disagreeing writes the voted word back into all three and counts one in
TMR_GCL. A further read of the word while its write-back is still pending does not count again, so
one upset counts one. Each gate engine and each of the two clocks is held in three copies, each with its own
voter and next-state logic, so a disagreement is gone in the next cycle. TMR_GATE of the port,
TMR_TIME and TMR_RESIDENCE count the cycles with a disagreement, so one upset counts one.

The list store's read pipeline is held in three copies in the same way. It holds the request
registered on its way to the RAM copies (enable, write, address and write data), for every read in
flight the tag that names its reader (a port's fetch, the sequencer, a register read or the
scrubber) and its address, the voted word held for the sequencer and register reads, and the
pending write-back (its flag, address and word). Each RAM copy is driven by its own vote of the
request, and each stage takes the vote of the stage before. An upset there is outvoted, so every
read still returns to its reader on time with the voted word, and no copy takes a wrong write.

The store's writer, which runs the open-run precompute and the copy-back, is held in three copies
as well. Each copy holds the whole state of the job, the list under precompute included, takes its
next state from its own vote of the three, and supplies the write, address and data of its own RAM
copy. An upset in one writer copy, in any phase of a job, is therefore outvoted before it reaches
a write, and all three list copies receive the right words.

Each cycle in which the pipeline copies disagree counts one in TMR_GCL, and so does each cycle in
which the writer copies disagree. Events that meet in one cycle (a counting read and a
disagreement of either register) are counted one per cycle, the others being owed to the
following cycles. Every event counts as long as the store takes at most one upset per cycle. An
upset then makes at most one event, so during a run of cycles that each count one, the events
can exceed the cycles only by the list words that held an uncounted upset when the run began. At
most 1,024 events (bus variant) or 512 (payload variant) are ever owed.

Scrubbing
~~~~~~~~~

While CTRL.SCRUB_ENABLE is set, scrubbers walk the FDB, the stream table and both banks of every
gate control list, one word at a time, whenever the RAM has a free cycle. Without traffic or table
accesses, a full pass over each takes at most ``SCRUB_PASS_MAX`` cycles. A correction is written
through the table's own writer (the FDB command engine, the stream pipeline, the gate control list
arbiter) and is cancelled if the word is written in or after the cycle of the scrub read.

Flush
~~~~~

An uncorrectable error in the LINK, FRAME_INFO, REFCOUNT or DESCRIPTOR RAM, or a write of
CMD.FLUSH, starts a flush. It runs in this order:

#. FLUSH_BUSY is set, and admission and cell allocation stop. Frames under reception are cut and
   dropped (DROP_FLUSH at the ingress port) and raise no free, because the rebuild returns their
   cells. Each of them counts with its whole length when it ends on the line (see the Receive
   section). Admission takes the frames that have ended, in order, past one point between steps 3
   and 4 of the Admission table, where a frame of a stream is sent to the stream table. A frame that
   has not passed this point when the flush starts is dropped by admission and counts DROP_FLUSH at
   its ingress port. The places reserved for it count nowhere, and the stream table stays as it was,
   so the frame takes no GEN_SEQ value and recovery never sees it. A frame past this point is not
   stopped and settles by steps 4 and 5, so a recovery discard counts DROP_FRER and returns its
   reservations. An admitted frame has its copies enqueued during the flush, counts as admitted and
   pushes its receive timestamp entry, and each of its copies counts once at its egress port like
   any other copy (TX_FRAMES when it leaves whole, DROP_LINK_DOWN when it was discarded for a
   transmit reset before the flush, and otherwise DROP_FLUSH in step 2 or 4). For example, in the
   bus variant with port 1 in transmit reset, a broadcast from port 0 can have its copy for port 1
   discarded and its copies for ports 4 to 7 still to be enqueued when the flush starts. It then
   counts 1 DROP_LINK_DOWN at port 1, 1 DROP_FLUSH at each of ports 2 to 7 and nothing at port 0,
   and FLUSH_LOST adds 6. Frames that start during the flush are discarded whole and count nowhere.
   Until FLUSH_BUSY clears, the cell manager takes every admit, free and release offered to it in
   the cycle it comes and drops it, and a dropped release reads nothing.
#. Each egress port cuts the copy it is reading and does not free its cells (DROP_FLUSH at the
   egress port). The copy being read is the one committed last, until its last word has been read
   from the buffer. Copies whose last word has been read are not cut and go out whole, even when
   none of their bytes has reached the line yet, because their data no longer depends on buffer
   management state. A copy that has started into the transmit
   path ends with eight zero bytes after the bytes that its port had read from the buffer when the
   flush started, and goes out aborted, with no padding. Stored FCS bytes among those read are
   dropped as always, and the zero bytes stop where the whole copy, edited and padded, would have
   ended ahead of its FCS, so a cut copy is never longer than the whole copy. An inserted R-TAG
   belongs to a cut copy only when the stored byte at its place (byte 12, or 16 after a C-tag) had
   been read, and of an R-TAG to be stripped only the bytes read are removed. A copy starts into
   the transmit path only with its first buffer word, so a cut copy holds at least the bytes of
   that word as edited (8 stored bytes in the bus variant, 32 in the payload variant). For example, an unedited copy of 600
   bytes whose first 96 bytes had been read leaves a frame of 108 bytes: those 96 bytes, eight zero
   bytes and the inverted FCS. An unedited copy of 74 bytes whose first 72 bytes had been read,
   its 70 data bytes and two of its FCS bytes, leaves 74 bytes: the 70 data bytes and the inverted
   FCS, with no zero byte. The line then stays idle for the rest of the whole copy's wire time, so
   the next copy starts exactly as it would after the whole copy. A copy with nothing sent
   yet is dropped without leaving anything on the line or a transmit stamp. A release
   still in flight when the flush starts is suppressed as well, because the rebuild frees every
   cell anyway. While FLUSH_BUSY is set no copy is discarded from a queue for DROP_LINK_DOWN. A
   copy being discarded for a transmit reset when the flush starts counts DROP_FLUSH, unless its
   last word had entered the transmit FIFO, which the preemptible FIFO can still take in the cycle
   after the transmit link falls. Such a copy counts in DROP_LINK_DOWN, as a copy lost in the
   transmit path does. No further copy leaves a queue until the clear. A copy that the flush leaves whole and that a
   transmit reset then loses in the transmit path counts in DROP_LINK_DOWN (Transmit).
#. The flush waits until every ingress, egress, release and enqueue pipeline is idle.
#. The free list is rebuilt with all 1,024 cells, and every queue, head cache, reservation and
   CELLS_USED count is cleared. Each copy left in a queue counts DROP_FLUSH at its egress port,
   the copies enqueued during the flush included.
#. FLUSH_BUSY clears, FLUSH_COUNT counts one and FLUSH_DONE is raised.

The flush ends within ``FLUSH_MAX`` cycles. Tables, schedules, configuration and counters stay. A
further trigger during a flush does not start a second flush, and its error still counts in the ECC
counters.

Error injection
~~~~~~~~~~~~~~~

INJ_ECC with ARM set flips check bit 0, and with DOUBLE also check bit 1, in the next write of the
chosen RAM that starts after the INJ_ECC write completes, in lane 0 for the buffer. For FRAME_INFO
and REFCOUNT only the write of an admitted frame takes the error, never the init sequence or the
rebuild of a flush, so an error armed during a flush waits for the first frame admitted after it.
Its first copy sent then reads the frame info, and its first release reads the count, so the error
always shows unless a flush or a core reset comes first. For the other RAMs it shows at the next
read of the word, which for a LINK word on the free list can be long after. BIT and LANE are kept
for software but select nothing. ARM clears when the write has taken the error. A later read of
that word then counts and acts as any other error.

INJ_TMR with ARM set flips one bit of one copy. For the PTP clock and the residence clock, BIT 0 to
31 are the fraction, 32 to 95 the ns count, and 96 to 100 the carries owed to the 16-bit words 1 to
5 of the count, and bits 101 to 127 inject nothing. For a gate engine, bits 0 to 7 are the gate
states. For the clocks and a gate engine the flip happens in the cycle after the write completes.
For the gate control list, the next write into the store (from APB, the copy-back or a scrub
correction) has data bit BIT of copy COPY flipped. The stored word has the interval in bits 0 to
31, the gate states in 32 to 39, the operation in 40 and 41, the end offset of the entry in 42 to
73, and from bit 74 the open runs, 16 bits per class from class 0, so BIT reaches the open runs of
classes 0 to 2 and bits 0 to 5 of class 3. The hold (bit 202) and the hold run (bits 203 to 218)
are out of its reach. ARM clears when the flip is done.

Protection boundary
~~~~~~~~~~~~~~~~~~~

The packet buffer and every control RAM, the gate control lists with the list store's read pipeline
and writer, the gate engines and both clocks are hardened, and frame contents are covered from the receive MAC
to the transmit MAC by the FCS, which is checked again before a new one is sent. Everything else is
not hardened: configuration and status registers, counters, the timestamp FIFOs, the clock-crossing
FIFOs, the MACs, and the control flops of the ingress, lookup, admission, egress and FRER pipelines.
An upset there can drop, duplicate, delay or misroute a frame, change a counter or a register, or
stall a port until a reset. The R-TAG insertion, the correctionField adder and the FCS generator
come after the FCS check, so an upset in them can send a wrong field with a good FCS.

The waiting queue heads are hardened as DESCRIPTOR code words (see ECC), and so are the length
and R-TAG action of each head as transmission selection registers them for its fit check. The
valid and refill flags of every head are held in three copies with a vote. The ring pointers and
counts of each queue and the later stages of the fit check are single. An upset in a pointer or
count can make its queue send a copy twice or lose one until the next flush, and a copy sent twice
releases its frame's cells twice, so they can be reused while another port still reads them.

In the cell manager, the init done flag, the walk flag and the state of the flush sequence are
held in three copies with a vote, and FLUSH_BUSY and the clear of the queues are decoded from the
vote. The walk address and the drain wait counter are single. An upset in the walk address during
a rebuild can leave some cells with the words they held before, so the free list can be wrong
until the next flush. An upset in the drain wait can start the rebuild up to four cycles early,
before every unit has seen the flush.

Some parts of the hardened blocks are shared by their copies. The set and offset values of a PTP
command and the delayed increment feed all three clock copies, so an upset there shifts all three
by one cycle's value, the same exposure as INC_NS and INC_FRAC themselves. The close-time adders
of each port follow the gate engine's voter and are not triplicated, so an upset there can give
wrong close times for at most two cycles. The GATE_ENABLE delay flops and the MAC hold flop that
the gate control drives to the port are single as well. An upset of either flop that delays
GATE_ENABLE for the gates opens or closes the port's gates for one cycle. An upset of the flop that
takes GATE_ENABLE for the close times sets every close time and the next hold time to all ones for
one cycle, or to the list's values while GATE_ENABLE is clear. An upset of the hold flop gives a
hold pulse, or a release pulse while the hold is set, of one core cycle, which the transmit
domain's synchronizer takes about a quarter of the time on GMII, and the MAC
merge sublayer then cuts a preemptible frame at its next allowed octet. In the list store, the arbiter's round-robin pointer,
the scrubber's address, the injection flags and the count of owed TMR_GCL events are single. The
init sequence and the register response are triplicated, and a register read is in progress
exactly while its tag is in the read pipeline. An upset in the pointer or the scrub address changes
only the order of fetch grants or of the scrub walk. One in the injection flags can flip a bit in
one copy of a write, which then counts and is written back like any upset of that copy, or end an
armed injection (ARM cleared) without its flip. One in the owed count can add or drop TMR_GCL
events, at most 1,024 on the bus variant and 512 on the payload variant. None of them clears or
changes a word in more than one list copy or holds off an access.

Requests that meet
------------------

======================================================  ================================================
Requests                                                Outcome
======================================================  ================================================
FDB command and a lookup of the same set                The lookup sees the whole set as it was before
                                                        or after the command, never a mix. A frame that
                                                        ended before the FDB_CMD write sees the old
                                                        entry, and a frame that starts on the line after
                                                        BUSY has cleared sees the new one. Between the
                                                        two the order is free.
FDB command and a scrub correction of the same set      The command wins, and the correction is
                                                        cancelled.
Stream command and a frame of the same stream           Both pass through the recovery pipeline in issue
                                                        order, and the frame sees the entry wholly
                                                        before or after the command. A frame that ended
                                                        on the line at least ``STREAM_CMD_WINDOW``
                                                        before the STREAM_CMD write sees the old entry,
                                                        and a frame that starts on the line after BUSY
                                                        has cleared sees the new one. Between the two
                                                        the order is free.
Two frames of one stream in adjacent cycles             They are recovered in admission order, and the
                                                        second sees the state left by the first.
Two admissions in one cycle                             They are settled in ascending ingress port
                                                        order, for queues, recovery and counters.
An express and a preemptible frame of one port cut by   The express frame is settled first and the
one receive reset in the same cycle                     preemptible one in a later cycle (Admission).
Cell requests of both streams of one port               One per cycle, the express stream first. Both
                                                        count against the port's PORT_QUOTA and
                                                        CELLS_USED.
Releases, frees and admits in one cycle                 The cell manager takes one per cycle: an admit
                                                        first, then the free of a dropped frame, then
                                                        the releases of the egress ports in round-robin
                                                        order. Each release of a frame sees the count
                                                        that every earlier one left, so the chain is
                                                        freed exactly once, after the last copy.
Releases, frees or admits and a flush                   Those that completed before the flush started
                                                        stand. One in flight is suppressed, and every
                                                        later one is taken in the cycle it is offered
                                                        and dropped. A frame cut by the flush raises no
                                                        free. FREE_CELLS reads 1,024 after the flush.
A PORT_QUOTA write and a cell request of that port      A request answered from the second cycle after
                                                        the write's access cycle sees the new quota,
                                                        and an earlier one the old. Cells already held
                                                        stay held when the quota drops below
                                                        CELLS_USED. From the line, a frame under
                                                        reception at the write may see either value.
A PORT_CTRL write that changes ENABLE of port q, and    A lookup answered from the second cycle after
the lookup of a frame from another port                 the write's access cycle takes the new ENABLE,
                                                        and an earlier one the old. From the line, a
                                                        frame that starts after the access cycle takes
                                                        the new value, and one that started before it
                                                        may take either, so a long frame can still be
                                                        enqueued for q when it ends after ENABLE was
                                                        cleared.
A cell request and the return of a chain of the same    The request counts the chain as held until
port (the last release of a frame, or the free of a     FREE_CELLS and CELLS_USED show it back, within
dropped frame)                                          ``CELL_RETURN_MAX`` of the return being offered
                                                        to the cell manager. Within that window the
                                                        order is free, so the request may be denied on
                                                        quota or as full although the cells are on
                                                        their way back.
A read of TS_RES_NS and a push into the same FIFO in    The read returns the oldest entry and pops it
any cycle from the start of the read to its ``pready``  in its start cycle, and the push takes the freed
cycle                                                   place, so a full FIFO does not overflow. A
                                                        second push in that time finds the FIFO full
                                                        again and overflows. An empty FIFO reads zero,
                                                        pops nothing and keeps the pushed entry.
A counter read and its increment                        The read returns the value before the increment,
                                                        and the increment is kept. A read of RX_BYTES_LO
                                                        captures the high word of the same value.
A W1C clear and a new event of the same bit             The bit stays set.
Admin writes during a pending change                    Refused with ``pslverr`` (Config change).
Admin accesses during COPY_BUSY                         They wait until the copy-back is done.
An admin list access and gate engine fetches            The fetches are served first, and the access
                                                        completes a fixed time after its grant
                                                        (Gate control list registers).
CONFIG_CANCEL in the cycle of the swap, the first       The swap wins, and the cancel has no effect. A
cycle whose time is equal to or later than CT           cancel one cycle earlier clears PENDING, and
                                                        the swap does not happen.
CONFIG_CANCEL and the cycle end of an extended cycle    A cancel whose access cycle is at or before the
                                                        first cycle at or past the cycle end starts the
                                                        next old cycle there. A later one clears
                                                        PENDING, and the engine finds its place as
                                                        after a time step (Config change).
A time step during a gate cycle                         Every gate closes until its engine has found its
                                                        place (Time steps).
A time step while a frame is queued                     The correction is unchanged.
A table access during the init sequence                 It waits until INIT_DONE (Registers).
An APB transfer and a core reset                        A transfer cut by the reset is refused with
                                                        ``pslverr`` after the release (Resets).
A stream READ while frames of the stream are recovered  The counters and state are those after every
                                                        frame recovered before the read, and before
                                                        every later one.
======================================================  ================================================

Resets
------

Each domain can be reset alone. No port accepts a transfer while the logic behind it is in reset.

==================  ============================================  ============================================
Reset               During the reset                              After the release
==================  ============================================  ============================================
core (``rst_n``)    ``pready``, ``prdata``, ``pslverr`` and       From the first cycle, registers answer with
                    ``irq`` are 0, so no APB transfer completes,  their reset values and writes take effect,
                    and ``gate_state`` is 0xFF. Frames in the     and both clocks count from zero. The init
                    buffer are lost without being counted.        sequence writes every control RAM with valid
                    Receive MACs discard arriving frames without  check bits (free list rebuilt, FDB and
                    counting them, and transmit MACs end a frame  stream table empty, gate control lists zero)
                    on the line aborted and then stay idle.       and sets INIT_DONE within ``INIT_CYCLES``.
                    RX_READY and TX_READY read 0 afterwards       Until then table accesses wait with
                    until the handshakes complete.                ``pready`` low, receive MACs discard frames
                                                                  and transmit MACs stay idle. A frame already
                                                                  under way when receiving resumes is ignored
                                                                  until the line is idle.
receive of port p   The MAC ignores the line. The frame being     RX_READY is set within ``READY_DELAY``. The
                    received on port p is dropped, its cells      MAC ignores the line until then and
                    freed, and it counts in DROP_RX_ERROR but     afterwards until the line is idle, so a
                    not in RX_BYTES. Admitted frames, the         frame that starts in the first cycle after
                    port's queues, its transmit side, its         the release is ignored and not counted, and
                    registers, its timestamp FIFOs and every      the next one is received with a correct
                    other port carry on. RX_READY is 0.           timestamp.
transmit of port p  The transmit outputs go to their reset        TX_READY is set within ``READY_DELAY``, and
                    values at once, which cuts off a frame on     until then copies are still discarded. The
                    the line. The copy being read for port p is   outputs stay idle until the next copy is
                    dropped, and every copy that reaches the      committed, which starts with a full
                    head of its queues is discarded, both         preamble.
                    counted in DROP_LINK_DOWN. The copies in the
                    transmit FIFOs, the editors and on the line
                    are lost and count in DROP_LINK_DOWN too,
                    not in TX_FRAMES, unless a flush cut them
                    (Transmit). Admission still enqueues copies
                    for port p. Transmit stamps of copies not
                    yet captured are lost. The receive side,
                    registers and other ports carry on.
                    TX_READY is 0.
==================  ============================================  ============================================

A core reset can cut an APB transfer whose master holds the access phase across the release. The
reset either asserts after the setup phase, or the setup phase itself falls in the reset. In both
cases the register block has seen no setup phase since the release, so it does not know the address
or the direction, and it refuses the transfer. The access phase completes in the second cycle after
the release, or in its first cycle if that is later, with ``pready`` and ``pslverr`` high and
``prdata`` zero. The transfer has no effect: a write changes no register and starts no command, and
a read pops no FIFO and captures no counter. ``pready`` stays low during the reset and in the first
cycle after the release. A transfer whose setup phase is in the first cycle after the release or
later completes as usual, so a master that waits for the release before it starts a transfer never
sees this refusal.

For example, number the rising edges of ``clk`` at which ``rst_n`` is high from 1, so the core
reset ends at edge 2. A write to INT_MASK whose ``psel`` rises after edge 1 and whose ``penable``
rises after edge 2 has its setup phase in the reset. It completes at edge 4 with ``pslverr``, and
INT_MASK keeps its reset value. The same write started one cycle later (``psel`` after edge 2,
``penable`` after edge 3) also completes at edge 4, without ``pslverr``, and writes INT_MASK.

Fixed latencies and bounds
--------------------------

The values below are the designers' figures for the pipelines as planned. A cycle is a core cycle
unless the table says otherwise.

======================  ==========================  ====================================================
Name                    Value                       Meaning
======================  ==========================  ====================================================
``APB_READ_WAIT``       2 cycles                    wait states of every register read
``GCL_ACCESS_LATENCY``  8 cycles                    from the list store's grant of an ADMIN_GATES or
                                                    ADMIN_INTERVAL read to its ``pready``
``GCL_GRANT_MAX``       83 bus, 23 payload          at most, from the cycle after the first access
                                                    cycle of an admin list access (or after its wait
                                                    for INIT_DONE or COPY_BUSY) to the store's grant,
                                                    under the conditions in Gate control list
                                                    registers
``COPY_BACK_CYCLES``    321 cycles                  one copy-back with a free store (Gate control
                                                    list registers)
``PRECOMPUTE_CYCLES``   454 cycles                  one precompute of 64 entries with a free store
``COPY_BUSY_MAX``       15,418 bus, 6,070 payload   at most, cycles of GCL_STATUS.COPY_BUSY set for one
                                                    swap, under the conditions in Gate control list
                                                    registers
``INIT_CYCLES``         2,304 cycles                at most, from the release of ``rst_n`` to
                                                    STATUS.INIT_DONE
``PTP_CMD_LATENCY``     4 cycles                    from the first access cycle of a PTP_CMD write to
                                                    the cycle it acts on
``GATE_LATENCY``        4 cycles                    from the first cycle whose PTP time reaches a gate
                                                    boundary to ``gate_state`` and transmission
                                                    selection showing the new states
``MIN_INTERVAL``        64 ns                       shortest entry interval and cycle time of a gate
                                                    control list
``CUT_FETCH_LEAD``      20 bus, 12 payload          at most, cycles by which PENDING must come
                                                    before the first cycle whose PTP time reaches
                                                    the end of the cut entry of an extended cycle
                                                    for the entry after it to show at
                                                    ``GATE_LATENCY``, under the conditions of
                                                    ``CUT_FETCH_DELAY`` (8 with a free store)
``CUT_FETCH_DELAY``     17 bus, 13 payload          at most, cycles by which the entry after the cut
                                                    of an extended cycle shows later than
                                                    ``GATE_LATENCY`` gives, at increments up to
                                                    3.2 ns and with at most one upset being
                                                    corrected. With a free store it is 8 - k cycles,
                                                    and none from k = 8 on, for a PENDING set k
                                                    cycles before the first cycle whose PTP time
                                                    reaches the end of the cut entry (k down to -1).
                                                    Each cycle that the fetch of the entry waits for
                                                    the store's grant adds one, at most one for each
                                                    other port and one write-back. When the cut
                                                    entry is entry 0 and PENDING is set 2 to 5
                                                    cycles after the first cycle whose PTP time
                                                    reaches the cycle start, k counts as if it were
                                                    set 6 cycles after that cycle.
``OPEN_RUN_CAP``        65,535 ns                   value at which a stored open run saturates
``CHANGE_MARGIN``       8,192 ns                    earliest change time after T0 of a ConfigChange
                                                    (Config change)
``CHANGE_ACCEPT_MAX``   2,048 cycles                at most, from the first access cycle of a
                                                    ConfigChange write to its completion
``DIVIDE_CYCLES``       73 cycles                   one use of the shared divider
``RESYNC_CYCLES``       1,280 bus, 704 payload      at most, from a time set or offset add to every port
                                                    following its schedule at the new time
``SELECT_LATENCY``      7 cycles                    from the fit check of a copy to its dequeue
``EGRESS_LATENCY_MAX``  512 ns bus, 256 ns payload  at most, from the cycle of a copy's fit check, or
                                                    from the end of the 12 idle bytes after the copy
                                                    ahead of it on the line if that is later, to its
                                                    first preamble byte on the line, and the floor of
                                                    the backlog
``TS_RETURN_MAX``       10 transmit cycles          at most, from a transmit commit event to its
                                                    timestamp being held in the transmit domain
``EDIT_PATH``           16 transmit cycles          from the commit event to the correctionField adder,
                                                    longer than ``TS_RETURN_MAX``
``RELEASE_WORDS``       4 bus, 8 payload            transmit FIFO words in hand (beyond the edit
                                                    lead) before an express frame may start
``PRE_RELEASE_WORDS``   20 bus, 24 payload          the same for a preemptible frame, RELEASE_WORDS
                                                    plus the express FIFO depth of 16 words
``PRE_RELEASE_EXTRA``   511 ns bus, 256 ns payload  added to the fit check's floor for a preemptible
                                                    frame (T_P), for the words by which
                                                    ``PRE_RELEASE_WORDS`` exceeds ``RELEASE_WORDS``
``PRE_TX_FIFO_DEPTH``   32 words                    preemptible transmit FIFO of each port
``TX_EVENT_TO_SFD``     23 transmit cycles bus,     from the commit event of a frame, express or
                        16 payload                  preemptible, to its SFD or SMD-S on the line
``READY_DELAY``         16 cycles                   at most, in cycles of the slower clock, from the
                                                    release of a port reset (or of the core reset) to
                                                    RX_READY or TX_READY
``FDB_CMD_MAX``         16 cycles                   at most, for INSERT, DELETE, READ and READ_INDEX
``FDB_CLEAR_MAX``       160 cycles                  at most, for CLEAR
``STREAM_CMD_MAX``      16 cycles                   at most, for every stream table command
``STREAM_CMD_WINDOW``   133 ns bus, 67 ns payload   at most, from the end of a frame of a stream (as
                                                    for ``SETTLE_SKEW``) to the first access cycle of
                                                    a STREAM_CMD write whose result the frame sees,
                                                    with traffic on every port
``SCRUB_PASS_MAX``      4,096 cycles                at most, for one scrub pass over a table without
                                                    traffic or table accesses
``FLUSH_MAX``           2,048 cycles                at most, from the start of a flush to FLUSH_BUSY
                                                    clearing, while every transmit domain runs
``CELL_RETURN_MAX``     64 cycles                   at most, from the last release of a frame, or the
                                                    free of a dropped frame, being offered to the cell
                                                    manager to FREE_CELLS and CELLS_USED showing its
                                                    cells back, while no more than ``NUM_PORTS``
                                                    admits and frees are offered in between
``SETTLE_SKEW``         83 ns bus, 22 ns payload    at most, between the ends of two frames of
                                                    different ingress ports that are settled against
                                                    the order of their ends, for express frames of 64
                                                    bytes or more that are not truncated, with traffic
                                                    on every port and frames that end together on
                                                    every port. An end is the receive clock edge that
                                                    takes the last octet, in any lane of its XGMII
                                                    word.
======================  ==========================  ====================================================
