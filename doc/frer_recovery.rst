802.1CB sequence recovery
=========================

Recovery follows the VectorRecoveryAlgorithm and MatchRecoveryAlgorithm of IEEE 802.1CB
(clauses 7.4.3.4 and 7.4.3.5), chosen per stream. Each stream entry holds RecovSeqNum,
SequenceHistory (vector only, frerSeqRcvyHistoryLength bits up to 32), TakeAny, the time of the
last passed frame, and the passed, discarded, out-of-order, rogue and reset counters. Latent
error detection and its counters (including the lost-packets count) are not implemented.
Recovery is called from the admission pipeline only, after every other drop reason and the
destination set are settled, so it sees only frames that will be admitted.

Two Murphi models in formal/murphi/ check these rules before the RTL is written. They run under
``make model`` (rumur, verifier compiled with ``-O2 -mcx16``) and are not part of CI.

Recovery rules
--------------

For a frame with sequence number ``s`` and ``delta = s - RecovSeqNum`` taken modulo 2^16 as a
signed number, with history length ``H``:

==================  ==========================================  ==============
case                vector                                      match
==================  ==========================================  ==============
TakeAny set         pass                                        pass
``|delta| >= H``    discard, rogue                              as below
``delta < 0``       pass, OOO if its history bit is clear,      pass, OOO
                    otherwise discard
``delta = 0``       discard                                     discard
``delta = 1``       pass                                        pass
``delta > 1``       pass, OOO                                   pass, OOO
==================  ==========================================  ==============

A pass counts passed, and out of order (OOO) where the table says so, and restarts the reset
timer. A vector pass sets the history bit and moves RecovSeqNum forward when ``delta > 0``. A
match pass always moves RecovSeqNum and leaves the history alone, which a reset has cleared.
Every discard counts discarded, and a rogue
frame counts both rogue and discarded, so passed + discarded equals the frames that reached
recovery. A pass that follows TakeAny counts neither out of order nor rogue.

The reset timeout is checked when a frame arrives. If the time since the last pass is at least
frerSeqRcvyResetMSec and TakeAny is clear, the entry is reset (TakeAny set, history cleared,
RecovSeqNum = 0xFFFF), the reset counter is incremented, and the frame is then treated as the
first after a reset, so it passes. A stream that already has TakeAny set is not reset again and
its reset counter does not move. Note that the last-pass time must be held so that a long idle
period can never look short (a saturating age or a time wide enough for the longest timeout).

What is guaranteed
------------------

The message model checks these with sequence numbers modulo 16, a history of 4, copies of at
most 3 consecutive numbers in flight, two paths that lose and reorder freely, one rogue frame
and admission drops:

* Vector: between two resets, no sequence number is passed twice. A reset may pass once more a
  number that was passed before it, as the standard allows.
* Vector: a frame whose first admitted copy lies within ``H - 1`` of the last forward-passed
  number (in real sequence, not modulo) is passed, and a discarded copy that is not rogue always
  belongs to a number the listener has already received.
* Match: a number is never passed twice in a row, and every frame is passed except a copy of
  the number passed just before it. Match does not eliminate duplicates once copies of different
  numbers interleave (see below), so it is only for paths that do not reorder.
* The counter rules above hold for every frame, and no state deadlocks.

After ``H - 1`` consecutive numbers are lost on both paths, every later frame is rogue until
the reset timer runs out. If the timer has not run out by the time the gap reaches
``2^16 - H + 1`` frames, later numbers alias back into the window. So frerSeqRcvyResetMSec must
be shorter than the time the talker takes to send 65,505 frames (``H = 32``), which is 4.4 ms
for a stream of minimum-size frames at 10 Gb/s and 44 ms at 1 Gb/s. The model enforces this by
running the timer out at that gap (13 frames at its size).

A rogue frame that lands inside the window is passed and shadows the real frame with the same
number. The model checks only the counters and the duplicate rule after a rogue frame has passed,
until the next reset.

Stream-state pipeline
---------------------

The FRER takes one frame every two cycles. A frame's entry is read from the stream table at
issue, the data returns ``READ_LATENCY`` cycles later, and the new entry is computed and written
in that cycle through the FRER's single write port. A read in the cycle of a write returns the
old data. The last result register holds the newest entry of the last stream computed, and a
frame of the same stream takes the entry from it instead of the RAM data. Software writes to
the stream table are issued into the same slot as frames, so they are ordered with frames and
seen by the bypass like any other update.

The background scrubber reads an entry in a cycle with no issue. If the read shows a single-bit
error, it hands the corrected entry to the FRER, which writes it in the next cycle without a
frame write. A watch register holds the scrubbed address from the scrub read on. Any write to
that address from the cycle of the scrub read onward cancels the correction. A double-bit error
is never written back.

The pipeline model checks every decision and every stored entry against a reference that
applies each frame and each software write whole, in issue order. Its results:

=====================================  ==========  ==========  ========
configuration                          latency 2   latency 3   outcome
=====================================  ==========  ==========  ========
bypass from last result, watch fixed   pass        pass        chosen
bypass only at 2-cycle spacing         pass        fails       case 3
watch starting after the scrub read    not run     fails       case 4
=====================================  ==========  ==========  ========

The stream table is a SECDED RAM (``mts_ecc_ram_1r1w``, 3 cycles), so latency 3 is the one
built. At latency 3 a frame issued 3 cycles after the previous one of its stream reads the RAM
in the same cycle as that frame's write, so a bypass that fires only for frames 2 cycles apart
misses it. The bypass must compare against the last result whatever the spacing.

Counterexamples and tests
-------------------------

Cases 1 to 4 are counterexamples the models found, and case 5 is a rule they fixed. Each case is a directed test in dv/tests/cases/frer_recovery_cases.txt.

1. Recovery before the admission drops (old plan). Copy B of number 0 is truncated after
   recovery passed it, and copy A is then discarded as a duplicate, so number 0 is lost. Fixed
   by settling every drop reason before recovery.
2. Match with interleaved copies. A0, A1, B0 passes number 0 twice. This is the standard's
   behaviour and is kept.
3. Bypass only at 2-cycle spacing, latency 3. Stream 0 frames 0 and 1 back to back, then frame 0
   three cycles after frame 1. The third frame reads the entry before frame 1's write and stores
   a stale RecovSeqNum and passed count.
4. Scrub watch starting after the read. A frame with an expired timer resets stream 0 and writes
   in cycle 3, the scrubber reads stream 0 in cycle 3 and gets the old entry with an upset, and
   the correction later restores the entry from before the frame.
5. Both paths lose ``H - 1`` consecutive numbers. Every later frame is rogue until the reset
   timer runs out, then the next frame passes with a reset counted.

Model sizes and limits
----------------------

=================  ================================================  ==========  ========
model              size                                              states      run time
=================  ================================================  ==========  ========
frer_messages.m    modulo 16, H = 4, 3 numbers in flight, 1 rogue    7,713,064   92 s
frer_pipeline.m    2 streams, modulo 4, H = 2, latency 3             433,140     8 s
=================  ================================================  ==========  ========

Run times are from one ``make model`` run on commit 3bead75, on 8 threads of a machine shared with
other jobs at a load average of about 20. The same message model took 288 s in an earlier run at a
load average of about 45, and 34 s on the machine alone. The message model keeps sequence numbers
relative to the talker's next number, which loses no wrap case because recovery uses only
differences. With 4 numbers in flight it did not finish within 5 minutes, so reordering beyond 3
consecutive numbers is left out. It runs the vector and match algorithms as separate start
states, not together.

The pipeline model checks how entries move through the read-modify-write loop, not the recovery
rules, which are the message model's job. With everything below in it, it took 5,987,485 states
and more than 5 minutes on a loaded machine, so it was cut down to what the loop needs:

* It holds only the recovery state in an entry. The stream counters are left out, since every
  pass already changes RecovSeqNum, SequenceHistory or TakeAny, so a lost update still shows.
* It runs no reset timeout. A reset is one more entry update to the loop, and the message model
  checks the rule itself.
* Software writes, scrub reads and upsets go to stream 0 only, one upset at a time, and no
  double-bit error is run. Frames go to both streams, so a write can still meet a scrub read of
  its own address, and a bypass can still be taken for the wrong stream.
* Admission drops are left out because a dropped frame never reaches the FRER.

The cut model still fails as in cases 3 and 4 when the bypass or the watch is set back to the
rejected choice.

What the models leave out
-------------------------

The message model was checked again against the recovery stages of the RTL (``mts_frer_recovery``
and the order flags of ``mts_frer``) after the change that leaves a match stream's history alone.
Its rules still match them for each algorithm on its own, so it was not extended. These parts of
the design are in neither model:

* The SequenceHistory of a match stream. No match decision reads it, so the message model leaves
  it undefined. The RTL clears it on a RESET, at init and when the reset timer runs out, and a
  match pass leaves it alone, so software reads zero there unless the stream ran as vector before.
* Changes to the configuration of a stream that is recovering. Each model fixes the algorithm and
  the history length from the start, so a WRITE that changes MATCH or HISTORY_LENGTH without a
  RESET is not checked. Note what the RTL does then. A copy of RecovSeqNum is discarded by both
  algorithms whatever the history. A match stream keeps the history that it held when MATCH was
  set until a RESET or the reset timer clears it, and its own passes never mark a bit, so after
  MATCH is turned off a late copy of an older number that match passed can find its bit clear and
  pass again. A longer HISTORY_LENGTH likewise brings zero bits into the window for numbers that
  were already passed. The unit testbench runs these WRITEs against its model. A RESET after such
  a WRITE avoids both.
* Frames without an R-TAG, streams with recovery off, sequence generation and the R-TAG mask.
* Uncorrectable entries, the answer the FRER gives for them, and their repair by a WRITE.
* The width of the counters and of the reset timer. The message model counts each frame's
  increments and lets the timer run out at any moment, or at the latest at the alias gap above.
* HISTORY_LENGTH values of 0 and over 32, which act as 1 and 32.
* In the pipeline model, match recovery and the WRITE that keeps the state. Its loop carries any
  entry update the same way, so the model runs the vector update for frames and a RESET for
  software writes, with the cuts listed above.
