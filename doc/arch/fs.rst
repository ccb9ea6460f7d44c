=================================================
pcpm_fs frame synchronizer and byte stream output
=================================================

1. Design
=========

``pcpm_fs`` turns decided symbols into bits, finds the frame sync pattern
in the bit stream, packs the bits of each frame into bytes and sends them
on the AXI4-Stream master port through a 256-entry FIFO. It has four parts,
one module each:

* ``pcpm_fs_sync`` holds the symbol-to-dibit map, the 65-bit bit history,
  the Hamming distance pipeline and the frame state machine.
* ``pcpm_fs_pack`` packs the bits of accepted frames into bytes as the
  state machine takes them.
* ``pcpm_fs_fifo`` contains the held-byte register, the admission and
  overflow control, and the FIFO storage (a 256 x 10 flop array).
* ``pcpm_fs_out`` is the AXI4-Stream output register.

The first two parts are in the datapath reset (``rst_n``), the last two in
the chip reset (``chip_rst_n``). Section 7 describes the boundary.

All clock counts in this document are taken from the cycle in which
``vit_sym_valid`` is high, called cycle 0.

2. Ports
========

The ports are listed in the table below. Widths and meanings of the stream
and control inputs are those of the unit interfaces document.

.. list-table::
   :header-rows: 1
   :widths: 24 6 8 62

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``chip_rst_n``
     - in
     - 1
     - Chip reset, active low. Resets the FIFO and the output stage.
   * - ``rst_n``
     - in
     - 1
     - Datapath reset (chip or soft reset), active low
   * - ``reg_bit_map``
     - in
     - 8
     - Dibit of symbol U in ``[2U+1:2U]``
   * - ``reg_sync_pattern``
     - in
     - 64
     - Pattern in the low L bits, first bit most significant
   * - ``reg_sync_len``
     - in
     - 7
     - Pattern length L
   * - ``reg_sync_tol``
     - in
     - 6
     - Largest Hamming distance that counts as a match
   * - ``reg_check_count``
     - in
     - 4
     - Syncs to confirm in CHECK
   * - ``reg_flywheel``
     - in
     - 4
     - Consecutive missed syncs tolerated in LOCK and FLYWHEEL
   * - ``reg_frame_len``
     - in
     - 16
     - Frame length F in bits, sync start to sync start
   * - ``reg_commit``
     - in
     - 1
     - Commit strobe. Cuts the open frame.
   * - ``reg_commit_frame``
     - in
     - 1
     - Frame settings changed. Restarts the frame search.
   * - ``vit_sym_valid``, ``vit_sym``
     - in
     - 1, 2
     - Decided symbol index U
   * - ``vit_sym_restart``
     - in
     - 1
     - Decoded stream restarts. Restarts the frame search.
   * - ``sync_state``
     - in
     - 3
     - Acquisition state. SEARCH, FINE and STEP, and the decoded symbols
       after them up to the 192nd, hold the frame search restarted.
   * - ``sync_out_en``
     - in
     - 1
     - Output enabled
   * - ``sync_lost``
     - in
     - 1
     - Loss of lock. Holds the frame state and suppresses output.
   * - ``sync_alias_mark``
     - in
     - 1
     - The decided stream reads as a carrier alias (section 5.3)
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - 1, 1
     - AXI4-Stream handshake
   * - ``m_axis_tdata``
     - out
     - 8
     - Frame byte, first bit in time in bit 7
   * - ``m_axis_tuser``
     - out
     - 1
     - First byte of a frame
   * - ``m_axis_tlast``
     - out
     - 1
     - Last byte of a frame, complete or truncated
   * - ``fs_state``
     - out
     - 2
     - Frame state (``PCPM_FRM_*``)
   * - ``fs_ev_frame_lock``
     - out
     - 1
     - Strobe on entry to LOCK from SEARCH or CHECK
   * - ``fs_ev_frame_loss``
     - out
     - 1
     - Strobe on a return from LOCK or FLYWHEEL to SEARCH
   * - ``fs_ev_overflow``
     - out
     - 1
     - Strobe when ``fs_overflow`` rises
   * - ``fs_overflow``
     - out
     - 1
     - Bytes are being dropped for lack of FIFO space
   * - ``fs_frames_held``
     - out
     - 1
     - LOCK or FLYWHEEL with frames held back: before the delivery
       release (section 5.3) or before a check confirms the alignment
       (section 5.2)
   * - ``fs_ev_drop_byte``
     - out
     - 1
     - Strobe for each byte dropped for lack of FIFO space
   * - ``fs_ev_trunc_frame``
     - out
     - 1
     - Strobe for each frame closed before its last byte
   * - ``fs_ev_frame_done``
     - out
     - 1
     - Strobe for each complete frame written to the FIFO
   * - ``fs_ev_sync_err``
     - out
     - 1
     - Strobe for each sync checked in LOCK or FLYWHEEL with one or more
       bit errors
   * - ``fs_hunt_long``
     - out
     - 1
     - Frame search has tested W decoded symbols in TRACK without a match
       (section 5.4)
   * - ``fs_alias_held``
     - out
     - 1
     - CHECK, LOCK or FLYWHEEL held back by alias marks, with bit errors in
       the last two sync matches (section 5.3)

3. Configuration
================

The register fields are used as shown below. They are read every clock and
are expected to change only together with ``reg_commit_frame``. Derived
values are registered, so a change takes effect one clock later.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Value
     - Rule
   * - Pattern length L
     - ``reg_sync_len`` limited to 16..64. Values below 16 give 16 and
       values above 64 give 64.
   * - Frame length F
     - ``reg_frame_len`` with bits ``[2:0]`` cleared. A result below 64
       gives 64. The frame holds F/8 bytes. The register block keeps F at
       L+40 or more (section 5.3).
   * - Tolerance
     - ``reg_sync_tol`` as is (0 to 63). A distance equal to it matches.
   * - Checks
     - ``reg_check_count`` as is. Zero goes from SEARCH straight to LOCK,
       and frames wait for a check to confirm the alignment (section 5.2).
   * - Flywheel
     - ``reg_flywheel`` as is. Zero leaves LOCK on the first miss. An
       alignment that no check has confirmed leaves on its first miss
       whatever the setting (section 5.2).

4. Bit stream and sync detection
================================

4.1 Symbol map
--------------

Symbol U gives the dibit ``reg_bit_map[2U+1:2U]``. Bit ``2U+1`` is the
earlier bit in time. The upper bit enters the bit stream in cycle 1 and the
lower bit in cycle 2, so ``vit_sym_valid`` must not be high in two adjacent
cycles. Consecutive bits of the stream are numbered n = 0, 1, 2 from the
last restart.

4.2 Distance
------------

For each bit n the window W(n) holds bits n-L+1 to n, bit n in position 0
and bit n-L+1 in position L-1. The distance D(n) is the number of positions
k in 0..L-1 where W(n) bit k differs from ``reg_sync_pattern[k]``, so the
first pattern bit ``reg_sync_pattern[L-1]`` is compared with the oldest bit
of the window. D(n) is valid only when at least L bits have arrived since
the last restart or datapath reset. Bit n matches when D(n) is valid and D(n) <= tolerance.
Because every bit is tested, the pattern is found at either bit of a
dibit. The state machine takes D(n) in cycle 6 for an upper bit and in
cycle 7 for a lower bit.

5. Frame states
===============

5.1 Position
------------

The state machine keeps the frame position P of the newest bit, 0 to F-1.
A match found in SEARCH sets P to L-1, so frame bit 0 is the first bit of
the pattern. Every later bit advances P by one, wrapping from F-1 to 0. The
sync at the next frame is checked on the bit that lands on P = L-1. The
position keeps counting in every state, also while ``sync_lost`` is high.

5.2 Transitions
---------------

The transitions are listed in the table below. A check is made only while
``sync_lost`` is low. With ``sync_lost`` high, SEARCH finds nothing and
no sync is checked, so the state, check count and miss count hold.

.. list-table::
   :header-rows: 1
   :widths: 14 30 20 36

   * - State
     - Event
     - Next state
     - Action
   * - SEARCH
     - match, checks = 0
     - LOCK
     - P = L-1, A = 0, ``fs_ev_frame_lock``, no frame accepted
   * - SEARCH
     - match, checks > 0
     - CHECK
     - P = L-1, A = 0, confirmed = 0
   * - CHECK
     - check matches, confirmed + 1 < checks
     - CHECK
     - A = 1, confirmed + 1
   * - CHECK
     - check matches, confirmed + 1 >= checks
     - LOCK
     - A = 1, ``fs_ev_frame_lock``, frame accepted
   * - CHECK
     - check misses
     - SEARCH
     -
   * - LOCK, FLYWHEEL
     - check matches
     - LOCK
     - A = 1, misses = 0, frame accepted
   * - LOCK, FLYWHEEL
     - check misses, A = 1, misses < flywheel
     - FLYWHEEL
     - misses + 1, frame accepted
   * - LOCK, FLYWHEEL
     - check misses, A = 0 or misses >= flywheel
     - SEARCH
     - ``fs_ev_frame_loss``
   * - CHECK, LOCK, FLYWHEEL
     - better match off the check position
     - CHECK, or LOCK without checks
     - as a SEARCH match, ``fs_ev_frame_loss`` from LOCK or FLYWHEEL
   * - any
     - restart
     - SEARCH
     - history emptied, ``fs_ev_frame_loss`` from LOCK or FLYWHEEL

Every check in LOCK or FLYWHEEL with D(n) not zero, a miss included, gives
one ``fs_ev_sync_err`` strobe. The misses count is cleared when LOCK is
entered.

The flag A records that a sync check at the candidate's position has
matched since the SEARCH match that set it, so that no frame comes from an
alignment that no check has confirmed (interface specification, section
Frame synchronization). With checks set, LOCK is entered with A set. Without
checks, LOCK is entered on the SEARCH match with A clear, and no frame is
accepted until a check matches. An alignment with A clear gets no
flywheel: a missed check returns the state to SEARCH at once, as a miss in
CHECK does, with ``fs_ev_frame_loss`` and ``fs_ev_sync_err`` as for any
return from LOCK or FLYWHEEL, and SEARCH resumes with the bits after the
missed check. A chance match, a copy of the pattern in a payload among
them, therefore costs one frame period. A bit taken with ``sync_lost``
high clears A, because the symbol timing can drift through a dropout by
whole symbols and keep the index phase on an alignment that is off; after
a dropout frames wait for a check at the lock's position to match, and the
first check that misses there returns the state to SEARCH. A restart or a
datapath reset clears A.

The lock keeps B, the fewest bit errors of its matches, set by the SEARCH
match and lowered by every check that matches with fewer errors. In CHECK,
LOCK and FLYWHEEL every bit that does not land on P = L-1 is still
compared with the pattern, and a window that matches within the tolerance
with fewer than B errors is taken as a new candidate, exactly as a SEARCH
match in that bit would be. A payload that copies the pattern with errors
(the fill 0xB4 holds 0x2D2D, one bit from the 16-bit pattern 0x2D2C) is
therefore left for the true pattern as soon as that pattern comes, which
is within the first frame after the copy. A copy can never replace a lock
whose patterns have decoded without error, because no window has fewer
than zero errors.

The frame alignment taken is thus the first candidate found in SEARCH
that passes CHECK and that no window matches better, which is the
interface specification's rule for sync pattern emulation (section Frame
synchronization). A second position that carries the pattern with as
many errors as B or more does not move the candidate.

A restart is ``vit_sym_restart``, ``reg_commit_frame``, or a clock from one
in which ``sync_state`` is SEARCH, FINE or STEP up to the clock of the
192nd decoded symbol after the last such clock. It clears the bits in flight and
the bit count, so the search needs L new bits. A symbol in the same clock
as a restart strobe is the first symbol after it.

The coarse search of the acquisition slips the symbol timing by four
quarter symbols after each dwell but the last, and the return slips after
the last dwell bring it back to the best phase (timing loop, lock and
acquisition chapter, section Coarse search). Each whole-symbol slip moves
every later bit of the decoded stream by one symbol, and a candidate found
before a slip would be checked at a position the slip has moved. A slip
reaches the decoded stream up to the traceback latency later, at most 2T =
192 symbols at the largest traceback depth. FINE alone (136 symbols at the
reset dwell) lies between the last return slip and the start of PLL, so the
first bits decoded in PLL can still come from trellis columns before that
slip. Frame search is therefore held restarted through SEARCH and FINE and
until 192 decoded symbols have come after FINE, and starts on the 192nd of
them. The decoded stream gives at most one symbol per symbol period, so
that symbol comes at least 191 symbols into PLL and, with the guard of 8
symbols that FINE keeps at any dwell, at least 199 after the last slip (327
at the reset dwell), beyond the traceback latency at every traceback depth,
and every bit that frame search takes was decoded from trellis columns
after the last slip. The acquisition budget counts the frame sync from the
last hypothesis switch it allows, 512 symbols into PLL, plus the traceback
latency (acquisition plan, section Budget). A switch pauses the decoded
stream for at most T + 32 symbols, so with the one switch a round allows
the hold ends within 192 + 2T symbols of the start of PLL, inside the
budget's 512 + 2T, and the budget is unchanged. A datapath reset leaves no
hold, so frame search outside an acquisition starts at once.

The timing step of the acquisition (STEP) moves the symbol timing by up
to a symbol over 96 to 320 symbols, and the bits decoded across it belong
to no alignment. The same hold therefore covers
STEP and the first 192 decoded symbols after it, which come in PLL.

5.3 Delivery release
--------------------

Frames are delivered from the release of each lock on. After a cold start
or a relock the symbol timing is only known to be right once the payload
has fixed it. A payload that repeats every one or two symbols gives the
timing detector little or no slope, and a payload of period four whose
symbols move only between neighbouring indices gives it as little as 5%
(interface specification, section Data patterns). The timing can then sit
a fraction of a symbol off, and the bytes next to each sync pattern come
out wrong while the sync check still passes. Once a lock is released,
every frame accepted in LOCK and FLYWHEEL is delivered whatever its
payload, once a check has confirmed its alignment (section 5.2). The
timing loop coasts through a periodic stretch on a long mean of its
integrator (timing loop, lock and acquisition chapter, section Timing loop),
so idle and fill payloads (0x00, 0xFF, 0x55, 0x33) in the middle of a link
are delivered like any other.

The release is a flag T, set by the first judgement of the payload that
passes. Each decided bit is classified twice:

* it varies when it differs from bit n-4 (two symbols earlier),
* it steps when the symbol index U that carries it differs by 2 or more
  from the index of the symbol two earlier (\|U(m) - U(m-2)\| >= 2).

A bit is counted when its position P, taken by the increment of section
5.1, lies in the payload span P = L+20 to F-13. The span holds s = F-L-32
bits. The bits next to each sync pattern are left out, because an off
timing decodes the bytes next to the pattern wrong and those errors would
vary and step. The span opens 20 bits after the pattern, so that neither
its first bits nor the bits and symbols they are compared with lie in the
first 15 bits after it, and it closes 12 bits before the next pattern. For
frames that pass the sync check with the symbol clock 1/8 to 7/8 symbol
late, the model places every error within 6 bits after and 4 bits before a
pattern, on constant payloads, alternating symbols and 0x40 at every
rotation (``make analysis``, periodic payload part, which fails when an
error lies beyond 15 bits after or 12 bits before a pattern).

The step test is the one that measures timing. The detector slope comes
from the turn of the decided correlation with the frequency of the decided
symbols, and a payload whose symbols never move by two indices turns it
little. Over every payload of period one, two and four symbols, under
either alignment to the index phase, the payloads with steps give the
detector at least 27.8% of its slope on random data, and the payloads
without steps that vary give 4.9% to 31.3% of it (``make analysis``,
periodic payload part). These payloads step in none or in at least half of
their symbols. Longer periods can pass with fewer steps. Of the 16-bit
fill words (period eight symbols), 22,384 pass with an eighth or a quarter
of their bits stepping, and under both alignments every one of them gives
the detector at least 13.6% of its slope ({9/16,10/16}, 14.6% and 14.7%
for the other pairs), none under 10%. The weakest is the same payload for
every pair, the symbols (-1, -1, -3, -1, -3, -3, +1, -3). The release
therefore takes payloads down to about 13% of the slope, against the 5% on
which a cold start was seen to deliver a wrong byte, and cold starts on
that payload at 30 dB deliver no wrong byte under either alignment
(``accept_cold_word5108_idx2`` and ``accept_cold_word1442_idx2``). The
released payloads of period three and six symbols give at least 16.7% of
the slope ({9/16,10/16}, 18.3% and 18.5% for the other pairs). Payloads of
period five, seven or more than eight symbols were not analysed.

A release does not by itself keep the timing right on the payload that
follows. A cold start on the fill 0x02 (-3, -3, -3, +1) with pair
{4/16,5/16} at Rs/64 is released at frame LOCK, and at one seed of five
the timing then runs through a cycle of four frames between 0.08 symbol
early and late. Two frames accepted in FLYWHEEL at the late extreme are
delivered with wrong sync bytes, which breaks the rule of the interface
specification against wrong bytes at 30 dB (Known issues,
``accept_cold_fill02_idx0_seed2``). The cause lies in the timing loop on
this payload, and the release rule cannot hold back frames of a released
lock. The bit test is kept, because its bounds on payloads of period
one and two and on a short varying word stay valid whatever the bit map.

A payload of period four or eight can also read as another payload of
that period at a carrier alias, a whole multiple of Rs/128 off the
channel. For pair {5/16,6/16} at an error of +Rs/64 the fill (+1, +3, −1,
−3) decodes as the byte 0xE4, which varies and steps, while each sync
pattern decodes with 2 bit errors, within the default tolerance. Two
tests hold such a lock back.

The first reads the alias mark ``sync_alias_mark`` of the acquisition
controller, which is high while the decided stream holds the phase
advance of an alias (timing loop, lock and acquisition chapter, section
5.10). Two flags keep it. M0 is set by the mark in any clock, and at each
judgement M1 takes M0 and M0 is cleared. A judgement passes only when M0,
M1 and the mark are all clear, that is when no mark has come since the
judgement before the previous one. The mark needs 72 decided symbols of a
periodic run, and on a relock after a dropout the first judgement can
come sooner, which is why the interval before is read too. SEARCH and
``sync_lost`` leave M0 and M1 as they are, so the marks of the lock before
a dropout are still seen. A payload that reads as an alias at the
channel's frequency, 0xE4 sent on pair {5/16,6/16} for example, is held
back in the same way, because the decisions cannot tell the two apart.

The second needs no mark and also covers frames too short for one (F − L
< 160, where a sync pattern ends every run before it is full). Every
counted bit from 36 bits after the pattern on is compared with the bit 16
bits (eight symbols) earlier, both of them in the span. C counts the
compared bits and D those that differ. The payload varies over eight
symbols (R) when D >= 16 and 4D >= C at the judgement. Random data gives
D near C/2. A bit error makes at most two compared bits differ, and a
burst of 12.5 symbols or a copy of a 32-bit pattern at most 50 and 64,
so a fill with a few errors or with one pattern inside its span still
repeats. Random data fails R with probability 2e-9 at C = 128, 1e-5 at C
= 64 and 0.43 at C = 32 (exact binomial sums), and every span of F − L <
49 has no compared bit, so a judgement over few compared bits is passed
mostly by Q.

Q is set by an exact sync match, the SEARCH match or a check in CHECK,
LOCK or FLYWHEEL. Y is set by a window off the check position that
matches within the tolerance with exactly B errors, so a payload that
holds copies of the pattern as good as the lock's own match cannot tell
the true alignment from the copies. Q and Y, with C and D, are cleared at
each judgement and by the rows of the table below that clear the counts.
A judgement passes only when R is set, or Q is set and Y is clear, so a
repeating payload is released only on a lock whose patterns have decoded
without error since the judgement before and whose span holds no copy as
good. At the channel's frequency at 30 dB every pattern is exact. At an
alias the patterns decode with bit errors (2 of 32 in the case above),
so a right lock that a frequency step moves to an alias, where it reads
as the fill and shows no mark, is held back by this test.

Two more flags tell the controller that a held lock is probably at an
alias. G is set by a judgement that fails on the marks and cleared by a
judgement that does not, and by any bit taken in SEARCH without a match.
E counts the sync matches in a row with one or more bit errors, the
SEARCH match included, up to 2. An exact match, a bit taken in SEARCH
without a match and ``sync_lost`` clear it, and a better match that
replaces the candidate (section 5.2) sets it to 1 when inexact.
``fs_alias_held`` is high in CHECK, LOCK and FLYWHEEL while T is clear, G
is set and E stands at 2, and the controller then takes a frequency step.
At an alias every pattern carries bit errors, so E reaches 2 at the first
check after the SEARCH match. At the channel's frequency a burst of
impulse noise hits at most one pattern in a row. G is not
the confirmation flag A of section 5.2.

The restart of frame search (a restart of the decoded stream, a frame or
trellis commit, and the acquisition hold of SEARCH, FINE and STEP up to
the 192nd decoded symbol after them) clears M0, M1, Q, Y, C, D, G and E
with the counts and sets B to its largest value, so the marks of a lock
before a frequency step do not hold back the lock after it. A restart
wins over ``sync_alias_mark`` in the same clock, so M0 stays clear while
the hold lasts, and a mark that is still high after it sets M0 in the
first clock after the hold.

Three counts are kept, N counted bits, V varying bits and S stepping bits
among them. They and T are updated for every bit taken, as listed below.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Bit taken
     - Action
   * - Taken in SEARCH, with ``sync_lost`` high, or as a better match
     - N = 0, V = 0, S = 0, T = 0, Q = 0 (unless the bit is an exact
       match), C = 0, D = 0, Y = 0. In SEARCH without a match also G = 0
       and E = 0
   * - P in the payload span
     - N + 1, V + 1 when the bit varies, S + 1 when it steps. When P >=
       L+36 also C + 1, and D + 1 when the bit differs from the bit 16
       earlier
   * - P = 0, N >= 128
     - T = 1 when 4V >= N, 8S >= N, M0, M1 and the mark are clear, and
       D >= 16 with 4D >= C, or Q set with Y clear. A failed judgement
       leaves T as it is. G = 1 when M0, M1 or the mark is set, and G =
       0 otherwise. Then N = 0, V = 0, S = 0, C = 0, D = 0, Q = 0, Y = 0,
       M1 = M0 or the mark, M0 = 0
   * - P = 0, N < 128
     - No change, the next frame adds to the counts
   * - Restart or datapath reset
     - N = 0, V = 0, S = 0, C = 0, D = 0, T = 0, M0 = 0, M1 = 0, Q = 0,
       Y = 0, G = 0, E = 0, B largest

The payload is judged at the end of every frame that brings N to 128 or
more. A span of 128 bits or more (the default frame has 960) is judged
alone, and shorter spans are summed over consecutive frames of the same
alignment. The "frame accepted" rows of section 5.2 accept a frame only
when T is set in the clock of its check. T is cleared in SEARCH, so every
lock starts unreleased, and the counts start at the SEARCH match. A lock on
a payload that fixes no timing holds its frames back until the payload
varies and steps. A dropout (``sync_lost``) clears T while the frame state
holds, because the timing can move during the dropout, so the frames after
it wait for a new release. The transitions, the events and the counts of
section 5.2 do not depend on T. LOCK or FLYWHEEL with T or A clear is
shown as frames held back (``fs_frames_held``, STATUS.FRM_HELD).

The thresholds were sized as follows. In random data the varying bits are
independent with probability one half, and the bits of 3/8 of the symbols
step, the step tests of even and odd symbols forming two independent
chains. A bit cut from its symbol by the span edge counts when its symbol
steps. Random data fails the bit test of one judgement of 128 bits with
probability 2e-9. It fails the step test with probability 7e-6 when the
128 bits hold 64 whole symbols, and at most 2e-5 over every span of 8 to
300 bits with the span starting on either bit of a symbol (exact sums over
the chains, worst at s = 130). A span of 960 bits fails the step test with
probability 2e-31. Bit errors at a BER of 1e-2 make a bit vary with
probability up to about 0.02 on a payload of period two symbols, and a
judgement of 128 bits passes with probability below 1e-25. With error
events of 3 bits at a third of the bit error rate, 6 events in 128 bits
are needed, with probability about 6e-6. On a payload without steps an
error event of up to two symbols makes at most four symbols step, so a
judgement of 128 bits needs two events, with probability about 9e-4 at a
BER of 1e-3 and 0.07 at 1e-2, and a span of 960 bits needs 15, with
probability about 1.5e-6 at 1e-2. At 30 dB Eb/N0 no such event occurs. A
short word of w bits in a payload of period two makes at most w+4 bits
vary, so one 16-bit word per frame fails every judgement of a frame whose
span exceeds 80 bits. The model self-test (``make model``) repeats these
bounds over every pattern length and frame length of the registers.

With random payload and the default two checks the first judgement falls
at the end of the frame of the SEARCH match whenever the span holds 128
bits, so the frame accepted on the entry to LOCK is delivered. A span of s
bits needs k = ceil(128/s) frames to the first judgement, and the first
frame delivered is frame k after the match or the frame of the entry to
LOCK, whichever is later. The register block refuses a frame length below
L+40 (interface specification, section Shadowed configuration), so s is at
least 8 and k at most 16. The release adds most to the wait at L = 64 and
F = 104, 14 frames (1,456 bits) with the default checks. For any start
phase of the search the first delivered frame is then accepted at most
17F+L-1 = 1,831 bits and ends at most 18F-1 = 1,871 bits (936 symbols)
after the search starts. Where the first judgement fails (with
probability below 2e-5 on random data), the next one comes k frames later,
which adds at most 16F = 1,664 bits (832 symbols). The unit itself takes
any F, and with F <= L+32 it has no span and holds every frame back. The
first frame after a lock without checks (SYNC_CFG checks of zero) is never
delivered, because T and A are clear at its SEARCH match.

5.4 Search length
-----------------

The hunt count H tells the acquisition controller that frame search has
run through a whole frame of TRACK without finding a sync pattern (timing
loop, lock and acquisition chapter, section Timing step). H counts each
decoded symbol that comes while ``fs_state`` reads SEARCH,
``sync_out_en`` is high and ``sync_lost`` is low, up to W = F/2 + ⌈L/2⌉
+ 32, where it stays. Every clock without all three, a datapath reset
included, clears it, so a match clears it whether or not CHECK passes,
and a dropout or any state other than TRACK starts it again. A restart
sets H to 1 when a symbol comes in its clock, that symbol being the first
one after the restart, and to 0 otherwise. H and ``fs_hunt_long`` are
flops written in the same clock, and the flag is high exactly while H =
W. With frame search starting on the 192nd decoded symbol after an
acquisition hold, that symbol is the first one counted.

W is the number of decoded symbols that hold a whole sync pattern of
random framed data from any start, F + L − 1 bits, with 32 symbols of
margin. Because only TRACK counts, that pattern is decoded at the tracking
gains after VERIFY, and a lock is stepped on random framed data only when
the pattern carries more bit errors than SYNC_CFG tolerates. W is formed
from F and L of section 3, and a change of either with
``reg_commit_frame`` restarts the search. H and W are 17 bits wide.

6. Frame output
===============

6.1 Accepted frames
-------------------

A frame starts at frame bit 0 and holds bits 0 to F-1. It is accepted
when the sync checked at its bit L-1 leaves the state in LOCK or FLYWHEEL
with A set (the "frame accepted" rows of section 5.2) and T is set
(section 5.3). A
frame is output when it was accepted and no cut (section 7) occurs from the
clock after that check to the clock in which its last bit is packed. A cut
ends the frame.

6.2 Packing
-----------

The packer takes every bit in the clock after the state machine takes it,
and keeps the last 64 bits. A frame is accepted on its bit L-1, so at the
acceptance the packer loads frame bits 0 to L-1 from those 64 bits, and
then appends every later bit of the frame up to bit F-1. A byte leaves the
packer in every clock in which eight bits of the frame are pending, so the
L/8 whole bytes of the first L bits leave in the L/8 clocks after the
acceptance, and every later byte leaves in the clock after its last bit is
appended. Frame bits j = 8m to 8m+7 form byte m, bit j = 8m in bit 7 of
the byte. Byte 0 carries ``tuser`` and byte F/8-1 carries ``tlast``. The
write decision for a byte is made in the clock in which it leaves the
packer. A frame start is only accepted while the packer holds no frame,
which the frame spacing ensures. The frame state machine starts a frame at
least L bits after the last bit of the frame before, so the first byte of
a frame never leaves the packer in the clock after the last byte of the
frame before. The FIFO still takes a byte in that clock (section 6.3), so
its correctness does not rest on the frame spacing.

The first bytes of a frame are not delayed behind the frame state. When the
frame accepted on the entry to LOCK ends its pattern on an upper bit,
``fs_ev_frame_lock`` and the new ``fs_state`` appear in cycle 7, byte 0 is
held in cycle 8 and written with byte 1 in cycle 9, and it is shown on
``m_axis_tvalid`` in cycle 12, five clocks after the lock strobe (section
8). A host that polls the frame state can therefore receive the start of
that frame before it reads LOCK, so the first frame must be recognized by
its ``tuser`` byte and not by the time of the poll.

6.3 Held byte
-------------

Every byte passes through a held-byte register in front of the FIFO, so
that a frame can always be closed with ``tlast``. Each byte is decided as
shown in the table below, where "count" is the number of FIFO entries,
including the entry in the output register and any write in progress.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Case
     - Action
   * - First byte, count <= 254
     - Frame admitted. The byte is held. ``fs_overflow`` falls.
   * - First byte, count > 254
     - Frame refused. The byte and the rest of the frame are dropped.
   * - Later byte, count <= 254
     - The held byte is written and the new byte is held.
   * - Later byte, count > 254
     - The held byte is written with ``tlast``, the frame is truncated,
       and the new byte and the rest of the frame are dropped.
   * - Held last byte, no byte arrives
     - Written with ``tlast`` in the next clock, ``fs_ev_frame_done``.
   * - Held last byte, first byte arrives, count <= 253
     - The held byte is written with ``tlast`` (``fs_ev_frame_done``), and
       the next frame is admitted with its first byte held.
   * - Held last byte, first byte arrives, count > 253
     - The held byte is written with ``tlast`` (``fs_ev_frame_done``), and
       the next frame is refused.

A frame is therefore admitted only with two entries free, counting the
entry of a last byte written in the same clock, and the entry for the held
byte is always free while a byte is held. Output resumes at
the first frame whose first byte finds two entries free.

6.4 Overflow
------------

Each dropped byte gives one ``fs_ev_drop_byte`` strobe, and each frame
written with ``tlast`` before byte F/8-1 gives one ``fs_ev_trunc_frame``
strobe, whatever the cause. ``fs_overflow`` rises with the first dropped
byte (``fs_ev_overflow`` strobes once) and falls when a frame is admitted,
at a cut, or when the packer holds no frame and the frame state is SEARCH
or CHECK.
A frame refused while ``fs_overflow`` is high does not strobe
``fs_ev_overflow`` again.

7. Cuts and resets
==================

A cut closes the open frame. The cut conditions are:

* ``sync_out_en`` low or ``sync_lost`` high
* ``reg_commit`` or a restart
* the datapath reset (``rst_n`` low) while ``chip_rst_n`` is high

A frame whose last bit the packer has taken before the clock of a cut, other
than the datapath reset, is not cut. Its remaining bytes leave the packer and the FIFO takes them as
usual, so it is output whole unless the FIFO refuses it for lack of room.
Otherwise, in the clock of a cut, the packer forgets its frame and ignores a
frame start, and a byte leaving the packer in that clock is discarded
without a strobe. A held byte is written with ``tlast``. It counts as
truncated unless it was already the last byte of its frame. The bits of the
last symbol reach the packer 7 and 8 clocks after ``vit_sym_valid``, so a
cut in those clocks still shortens the frame, and a restart in them also
drops those bits (section 5.2).

The datapath reset returns the state machine to SEARCH with an empty bit
history and no ``fs_ev_frame_loss`` strobe. The held byte, the admission
and overflow control, the FIFO and the output register are reset only by
``chip_rst_n``. They take ``rst_n`` low as a cut, so the soft reset closes
an open frame and the FIFO keeps draining. The packer is cleared, so a
frame whose first bytes are still leaving it is closed too.
``m_axis_tvalid`` never falls without a transfer outside the chip reset.
During the chip reset ``m_axis_tvalid`` is low.

8. FIFO and output timing
=========================

The FIFO holds 256 entries of ``{tuser, tlast, tdata}``, counting the
output register. A write decided in cycle c is stored at the end of cycle
c+1. The output register loads the oldest entry in the next clock when it
is empty or being taken, so a byte written to an empty FIFO is presented on
``m_axis_tvalid`` in cycle c+3. The output register gives one transfer per
clock while ``m_axis_tready`` is high.

The latencies from the symbol strobe are listed below for an upper bit.
A lower bit takes one clock more.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Step
     - Cycle
   * - Bit is in the bit history
     - 2
   * - ``fs_state`` and the frame events change
     - 7
   * - Byte that the bit completes leaves the packer
     - 8
   * - ``fs_ev_drop_byte`` and ``fs_ev_trunc_frame`` for that byte
     - 9
   * - ``fs_ev_frame_done`` when it is the last byte of its frame
     - 10
   * - ``m_axis_tvalid`` for a byte written in cycle 8 to an empty FIFO
     - 11
