=================================================
Acquisition by trellis-scored frequency search
=================================================

1. Design
=========

Acquisition finds the carrier frequency, the symbol phase and the
index-phase hypothesis by running the 16-state trellis itself under several
frequency hypotheses at once. A new unit, ``pcpm_srch``, holds up to 16
small trellises. Each uses the correlations of the current symbol from
``pcpm_ssp`` and the branch metric of the main trellis, Re[Z exp(−j2π(φ_s +
m)/16)], where m is the frequency hypothesis's phase ramp rounded to 1/16
cycle. A hypothesis near the true frequency needs few error events to follow
the carrier, so its best-metric growth summed over a dwell is the largest.
All hypotheses see the same samples and noise, so their differences are
much cleaner than those of dwells taken one after another.

The sequence is a coarse search over the four symbol phases, a fine search
at the chosen phase, the decision-directed PLL and timing loop, and a verify
window. A failed verify starts a new search, and the budget holds one retry.
The lag-product FLL and the noncoherent search metric are removed. The
carrier frequency after the fine search is then steered by the PLL and by a
frequency-locked loop whose discriminator is the growth difference of the
two side trellises of the verify grid (section 5).

Note that the trellis follows any carrier phase in steps of 2π/16, because
every path exists in four label copies. A decision-directed frequency
detector built on Y_on therefore sees no mean error at any offset (section
8), and the carrier lock value stays high on a wrong lock. Verify uses the
growth of side trellises instead.

2. Sequence
===========

The controller states and their actions are listed below. The coarse step
of 0.6% and the fine step of 0.1% are of the symbol rate (Rs).

.. list-table::
   :header-rows: 1
   :widths: 12 50 14 24

   * - State
     - Action
     - Symbols
     - Exit
   * - SEARCH
     - For each symbol phase d = 0 to 3, a guard of 8 and a dwell of 160.
       16 trellises: 8 offsets (±0.3, ±0.9, ±1.5, ±2.1% of Rs) times both
       hypotheses. Contrast of d is the largest score less the mean of the
       16. The phase with the largest contrast wins, with its best offset
       and hypothesis
     - 4 × 168
     - NCO loaded with the offset, phase slipped back, to FINE
   * - FINE
     - Guard of 8 and dwell of 128 at the chosen phase. 15 trellises on
       the chosen hypothesis, offsets −0.7% to +0.7% of Rs in 0.1% steps.
       The timing loop runs at acquisition gains
     - 136
     - best offset added to the NCO, to PLL
   * - PLL
     - Main trellis restarted, PLL and timing loop at acquisition gains,
       the PLL gains lowered at tentative depth 3 and 4.
       ``pcpm_srch`` runs the verify grid, and the FLL follows it after
       its settle time
     - 256
     - to VERIFY
   * - VERIFY
     - Window sums of the peak and resolver increments less their
       thresholds (section 4)
     - 256
     - both sums, the three lock flags and the frequency check good to
       TRACK, a drifting frequency restarts the window once, else to SEARCH

A hypothesis switch by the resolver in PLL or VERIFY restarts the verify
grid on the new hypothesis. In VERIFY it also restarts the window, so the
statistics of a window always come from trellises of one hypothesis. VERIFY
restarts its window once at most in a round. A second strong report against
the selection in VERIFY fails the round to SEARCH, because reports that keep
alternating would otherwise hold VERIFY for good. The budget therefore
counts VERIFY as two windows at worst.

A search after the LOST timeout keeps the timing integrator, which was
loaded from TRACK on entry to LOST and holds the clock error of the link. A
retry after a failed verify clears it, because a wrong lock can walk it far
past the clock error.

The acquisition PLL leaves its frequency integrator jittering around the
carrier, and at the threshold Eb/N0 the value held at the switch to the
tracking gains was seen up to 0.06% of Rs off while the mean over the
verify window was within 0.01%. The tracking integrator removes such an
error only over thousands of symbols, and until then the trellis slips a
survivor-phase step every hundred symbols or so. Entry to TRACK therefore
loads an average of the frequency over about the last 64 symbols.

At the threshold Eb/N0 of pair {4/16,5/16} the integrator was also seen to
wander by 0.1 to 0.2% of Rs within one verify window, which the side
trellises at ±0.4% cannot see, and TRACK was then entered 0.05 to 0.18% of
Rs off (section 10.1). Two measures act on it. VERIFY measures how far the
averaged frequency moved over its window and, when it moved by more than
0.049% of Rs, runs the window once more instead of entering TRACK, so the
PLL gets 256 more symbols to settle. After a restart for any cause only
a move of more than four times that limit fails the round, and a smaller
one enters TRACK. In TRACK the PLL narrows in steps from
the acquisition to the tracking shifts, one step every 64 symbols, with
its integrator kept, so a residual left at the entry is pulled in by the
wider loop instead of over thousands of symbols. The timing and the rules
of both are in the loops chapter (pcpm_sync timing loop, lock and
acquisition, sections 5.6 and 5.7) and the carrier NCO chapter (section
5.1).

Two other estimates of the residual were measured on the reference model
and not taken. The FLL discriminator of the verify grid, summed over a
256-symbol window after a full acquisition round, correlated with the
true residual by only −0.25, −0.11 and −0.07 for the three pairs with
the side trellises at ±0.4% (−0.34, −0.10 and −0.17 at ±0.2%), too
weakly to correct the load. At the top level its 256-symbol mean had the
same sign with the NCO 0.1% below and 0.1% above the carrier (seed 19 of
the threshold set). Longer averages of the integrator were measured in
section 10.1 and do not cure the wander either.

TRACK copies the 64-symbol mean of the timing integrator and the NCO
frequency every 64 symbols into a five-deep history. The loss statistic on the verify increments
(pcpm_sync timing loop, lock and acquisition, section 4.5) flags a dropout
within 256 symbols, so on entry to LOST the oldest copy, taken 256 to 320
symbols earlier, predates the loss and is loaded back. Without
it the loops walk on noise until the flag, the timing integrator by about
2.4 times the whole 100 ppm value, and a held instant can be more than 0.75
sample off when the signal returns.

3. Search trellis
=================

Each trellis of ``pcpm_srch`` has 16 path metrics, 16 survivor phases and a
16-bit phase accumulator A, cleared at the start of each dwell and advanced
once per symbol by its offset in 2^−16 cycle per symbol. The turn added to
every survivor phase is m = ⌊(A + 2^11)/2^12⌋ mod 16. With m, the label
rotation of state (ℓ, a) becomes that of label (ℓ + m) mod 4 and the
quadrant follows bits [3:2] of φ_s + m, so the metrics come from the
rotation banks of ``pcpm_ssp`` with no multiplier. Trellises of hypothesis A
use the bank of hypothesis A, as in ``pcpm_vit``. Each symbol adds the
best-metric growth of every trellis to its 36-bit score, from the first
symbol after the guard.

The grid values are listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - Grid
     - Step (2^−16 cycle)
     - Offsets
     - Offset of trellis i
   * - Coarse
     - 393 (0.5997% of Rs)
     - 8 × 2 hypotheses
     - (2i − 7)/2 steps, i = 0 to 7
   * - Fine
     - 66 (0.1007% of Rs)
     - 15
     - (i − 7) steps, i = 0 to 14
   * - Verify
     - 262 (0.3998% of Rs)
     - 3 + 1
     - −1, 0, +1 step on the selected hypothesis, 0 on the other

The NCO frequency word in 2^−32 cycle per sample is the offset in 2^−16
cycle per symbol times 2^14, so the coarse load is (2i − 7)·step·2^13 and the
fine correction (i − 7)·step·2^14. The mean of 16 scores is their sum shifted
right by 4. Ties keep the earlier phase or the lower index.

4. Verify
=========

Every symbol of the verify grid, with g the growth of the verify trellises,
``pcpm_srch`` reports three increments:

* peak = 2·g(0) − g(−0.4%) − g(+0.4%) on the selected hypothesis;
* resolver = g(0) on the selected hypothesis − g(0) on the other;
* frequency = g(+0.4%) − g(−0.4%) on the selected hypothesis.

The grid starts on entry to PLL and on every hypothesis switch, and runs on
through VERIFY, TRACK and LOST. A verify window sums peak − P and resolver
− Q over its increments, P and Q being the thresholds of the active index
pair. It passes when both sums are zero or more at its last tick and all
three lock flags are high, so each mean is compared with its threshold
without a divide. The thresholds in LSB of the branch metric, with \|Y_on\|
= 25,600 at the AGC reference, are listed below. Each pair has its own
register, and the one of the committed pair is used, scaled to the
measured signal amplitude (loops chapter, section 4.9).

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Pair
     - Peak P
     - Resolver Q
     - Fraction of \|Y_on\|
   * - {4/16,5/16}
     - 320
     - 320
     - 0.0125, 0.0125
   * - {5/16,6/16}
     - 512
     - 384
     - 0.02, 0.015
   * - {9/16,10/16}
     - 768
     - 768
     - 0.03, 0.03

The verify windows of LOST follow the same rule on their own increments.

5. Frequency-locked loop
========================

The frequency increment g(+S) − g(−S) of the verify grid is the FLL
discriminator. A trellis offset toward the true carrier needs fewer error
events and grows faster, so the difference has the sign of the residual
frequency error, while data and noise reach both side trellises alike.
The lag product of successive samples is not used because its data noise
swamps the discriminator at the threshold Eb/N0.

While enabled by NCO_FLL, ``pcpm_nco`` adds ⌊e·2^14/2^s⌋ to its frequency
integrator with saturation for each increment e, s being the gain shift of
NCO_FLL. ``pcpm_sync`` enables the loop from FLL_SETTLE ticks after the
start of PLL through VERIFY, and in the PLL and verify windows of LOST. The
settle time lets the verify trellises leave their start-up transient. The
loop is off in TRACK, where the PLL alone follows the carrier, and in the
search states, whose trellises run on other grids.

At the threshold Eb/N0 the discriminator is weak against its noise. Over
256 symbols at a residual of about 0.06% of Rs its mean was −30 to −70 LSB
per symbol with a spread of about ±40 LSB between windows. In the threshold
cold starts of ``make acq-trials`` the FLL at gain shift 12 framed 37, 40
and 40 of 40 against 38, 39 and 39 with it off, and at gain shift 8 pair
{4/16,5/16} framed 34 of 40. NCO_FLL therefore resets with the FLL off.

6. Budget
=========

The acquisition budget in symbols is as follows, for a traceback depth T, a
frame of F bits and a sync pattern of S bits. Frame search runs on the
decoded bits from the 192nd decoded symbol after FINE, at least 191
symbols into PLL (pcpm_fs frame synchronizer and byte stream output,
section 5.2), so the first sync and its checks overlap PLL and VERIFY. Every change of ``sync_hyp_sel`` restarts the
decoded stream and with it the frame search (trellis chapter, section 8).
The last switch of a round can come on the last tick of the first verify
window, 512 symbols after the start of PLL, so the frame sync line counts
from there.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Step
     - Symbols
   * - SEARCH, 4 phases of 8 + 160, and the return slips
     - 676
   * - FINE, 8 + 128
     - 136
   * - Start of PLL, P
     - 812
   * - Failed round, P + PLL + two verify windows
     - 1,580
   * - Start of PLL in the retry, 1,580 + 812
     - 2,392
   * - Dwell ends and state changes at the top rate, two rounds
     - 10
   * - Entry to TRACK after the start of PLL, with one restart
     - 768
   * - Last hypothesis switch after the start of PLL
     - 512
   * - Traceback latency, T plus two blocks of T/2
     - 2T
   * - Frame sync, first sync plus two checks, 3F + S − 1 bits
     - ⌈(3F + S − 1)/2⌉
   * - Frame-synced data after one retry, 2,392 + 10 + max(768, 512 + 2T +
       ⌈(3F + S − 1)/2⌉)
     - 2,402 + max(768, 512 + 2T + ⌈(3F + S − 1)/2⌉)

After a restart the frame search needs S new bits, so a restart one bit
after the start of a pattern finds the next one F + S − 2 bits later, and
the two checks add 2F bits (frame sync chapter, section 5.2). Frame-synced
data is frame LOCK with the controller in TRACK, which is what the
threshold cold starts measure. Each round of the bound holds one restart
of VERIFY, for a hypothesis switch or for the frequency check, which is
the most a round can hold (section 5.6 of the loops chapter). The bound
covers every frame that FRAME_LEN accepts, and for the shortest frames at
small traceback depths the entry to TRACK sets it. The cases of the bound
are listed below against the 6,000 symbols of the specification.

.. list-table::
   :header-rows: 1
   :widths: 16 16 34 34

   * - T
     - S
     - After one retry at F = 1,024
     - Largest F within 6,000 (bits)
   * - 64
     - 32
     - 4,594
     - 1,960
   * - 96
     - 32
     - 4,658
     - 1,912
   * - 96
     - 64
     - 4,674
     - 1,904

The bound therefore holds for one retry, with a restart of VERIFY in each
round, up to a 1,904-bit frame at every traceback depth and sync length.
A 2,048-bit frame needs 6,210 symbols at T = 96 and S = 64. The frames are
multiples of 8 bits. A third round starts at most 3,160 symbols after
enable, and at F = 1,024 it fits within 6,000 symbols only when neither
failed round restarted VERIFY.

The first frame is delivered later than frame-synced data in two cases.
``sync_out_en`` is high only in TRACK, so a frame accepted before the entry
to TRACK is not delivered, and the first frame out can be accepted up to
F/2 symbols after the entry. With a payload span F − S − 32 under 128 bits the
release of the frame sync chapter (section 5.3) accepts the first
delivered frame up to (k + 1)F + S − 1 bits after the search starts, with k
= ⌈128/(F − S − 32)⌉. After one retry the first delivered frame is
therefore accepted within 2,402 + max(768 + F/2, 512 + 2T + ⌈((max(k, 2)
+ 1)F + S − 1)/2⌉) symbols when the first judgement of the payload passes,
and it ends F − S bits later. The acceptance
is 4,022 symbols at F = 104, S = 64 and T = 96, and it stays within 6,000
symbols for every frame up to 1,904 bits.

The dwells were chosen on the reference model of the controller (section
10.4). The coarse dwell of 384 symbols and the fine dwell of 256 symbols
gave a first round of 2,348 symbols, so a retry at the reset frame with
one restart passed 6,000 symbols by up to 210 symbols, and the median
frame lock in the threshold cold starts of ``make acq-trials`` was 3,193
symbols. The shorter dwells fail more first rounds, but two full rounds
and most of a third fit in the budget. The PLL dwell and the verify window
stay at 256 symbols.

7. Changes
==========

7.1 Units
---------

The units change as follows.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Change
   * - ``pcpm_srch``
     - New. One 16-state radix-4 ACS array time-shared over up to 16
       trellises, one trellis per clock, 16 clocks per symbol. Phase
       accumulators, scores, dwell result and verify increments
   * - ``pcpm_ssp``
     - Rotation banks readable by ``pcpm_srch`` until the next issue. The
       noncoherent search metric is removed and ``ssp_srch_valid`` stays as
       the symbol tick
   * - ``pcpm_nco``
     - Lag-product FLL and its multiplier removed. The frequency integrator
       can be loaded by ``pcpm_sync`` and is steered by the growth FLL
   * - ``pcpm_sync``
     - FLL state replaced by FINE. SEARCH and FINE read the dwell result of
       ``pcpm_srch``. VERIFY uses the peak and resolver means
   * - ``pcpm_reg``
     - Registers of section 7.3

7.2 Ports
---------

The new and removed ports are listed below.

.. list-table::
   :header-rows: 1
   :widths: 36 24 10 30

   * - Port
     - Path
     - Width
     - Function
   * - ``srch_rot_bank``, ``ssp_rot_re``, ``ssp_rot_im``
     - ``pcpm_srch`` to ``pcpm_ssp`` and back
     - 1, 18×64, 18×64
     - Four label rotations of the 16 pairs of the selected bank
   * - ``sync_srch_mode``, ``sync_srch_start``
     - ``pcpm_sync`` to ``pcpm_srch``
     - 2, 1
     - Off, coarse, fine or verify grid, dwell start
   * - ``srch_done``, ``srch_index``, ``srch_hyp``, ``srch_contrast``
     - ``pcpm_srch`` to ``pcpm_sync``
     - 1, 4, 1, 36
     - Dwell result
   * - ``srch_inc_valid``, ``srch_peak_inc``, ``srch_res_inc``
     - ``pcpm_srch`` to ``pcpm_sync``
     - 1, 20, 20
     - Verify increments, one per symbol
   * - ``srch_fll_inc``
     - ``pcpm_srch`` to ``pcpm_nco``
     - 20
     - Frequency increment, with ``srch_inc_valid``
   * - ``sync_fll_en``
     - ``pcpm_sync`` to ``pcpm_nco``
     - 1
     - FLL enable
   * - ``nco_freq``
     - ``pcpm_nco`` to ``pcpm_sync``
     - 32
     - Frequency integrator, copied for LOST
   * - ``sync_freq_load``, ``sync_freq_word``
     - ``pcpm_sync`` to ``pcpm_nco``
     - 1, 32
     - Loads or adds to the frequency integrator
   * - ``ssp_srch_a``, ``ssp_srch_b``, ``nco_fll_err``
     - removed
     -
     -

7.3 Registers
-------------

The register changes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 9 14 14 63

   * - Address
     - Name
     - Reset
     - Fields
   * - 0x090
     - NCO_FLL
     - 0x0000_000C
     - ``[4:0]`` FLL gain shift, ``[8]`` FLL enable
   * - 0x0A4
     - ACQ_DWELL1
     - 0x0080_00A0
     - ``[15:0]`` search dwell per symbol phase, ``[31:16]`` fine dwell
   * - 0x0A8
     - ACQ_DWELL2
     - 0x0100_0100
     - ``[15:0]`` PLL dwell, ``[31:16]`` verify window
   * - 0x0C4
     - FLL_SETTLE
     - 0x0000_0020
     - ``[15:0]`` ticks from the start of PLL before the FLL runs
   * - 0x0C8
     - ACQ_GRID
     - 0x0042_0189
     - ``[15:0]`` coarse step, ``[31:16]`` fine step, 2^−16 cycle per symbol
   * - 0x0CC
     - ACQ_SIDE
     - 0x0000_0106
     - ``[15:0]`` verify side offset, 2^−16 cycle per symbol
   * - 0x0D0 to 0x0D8
     - ACQ_VERIFY0 to 2
     - section 4
     - ``[15:0]`` peak threshold, ``[31:16]`` resolver threshold, one
       register per index pair
   * - STATUS
     - state code 2
     -
     - FINE instead of FLL

7.4 Cost
--------

The hardware added and removed is as follows.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Cost
   * - Complex multipliers
     - None added. The lag-product multiplier of the FLL is removed
   * - ACS
     - One 16-state radix-4 array with 21-bit modulo metrics, as one
       hypothesis slot of ``pcpm_vit``
   * - Trellis state
     - 16 × (16 × 21 + 16 × 4) = 6,400 flops
   * - Accumulators and scores
     - 16 × 16 + 16 × 36 = 832 flops
   * - Branch metrics
     - A 4-bit add of m to each survivor phase, a shared four-way label
       shift and the four-way quadrant select per state
   * - Clocks per symbol
     - 16 in SEARCH, 15 in FINE, 4 in PLL, VERIFY and TRACK
   * - Rotation bank copy
     - Up to 2 × 64 × 2 × 18 = 4,608 flops, if ``pcpm_ssp`` cannot hold its
       banks for the 16 clocks after issue
   * - Removed
     - The 32 \|Re\| + \|Im\| terms and maximum trees of the search metric

8. Results
==========

``dv/model/analysis_acq.py`` runs the scheme on a floating-point model of
the transmitter, channel, matched filter, the 16-state trellis with the
tentative decision at depth 2 and loops delayed by D + 4 symbols. Each pair
has 40 seeded trials with offsets uniform within ±2% of Rs, a ramp of
±10^−7 Rs per symbol, a symbol timing uniform over four samples, a random
carrier phase and Eb/N0 at the 1e-3 point of the float trellis. A trial
succeeds when verify passes within two rounds and the tentative symbol error
rate over the next 1,024 symbols is below 5%. The model runs those 1,024
symbols before a second round, so its retry starts later than the
controller's, and the times below are the controller's. The results below
were measured by ``make analysis``.

.. list-table::
   :header-rows: 1
   :widths: 16 8 10 10 14 14 14 14

   * - Pair
     - Eb/N0 (dB)
     - Success
     - Retries
     - Coarse error rms/max (% Rs)
     - Fine error rms/max (% Rs)
     - Locked SER, median
     - Ideal-sync SER
   * - {4/16,5/16}
     - 9.09
     - 39/40
     - 2
     - 0.34/1.43
     - 0.25/1.03
     - 0.0156
     - 0.0151
   * - {5/16,6/16}
     - 7.93
     - 40/40
     - 1
     - 0.32/1.57
     - 0.19/1.07
     - 0.0089
     - 0.0093
   * - {9/16,10/16}
     - 5.82
     - 40/40
     - 0
     - 0.17/0.42
     - 0.07/0.18
     - 0.0010
     - 0.0018

Acquisition times are therefore 3,496 symbols to frame-synced data for 116
trials and 5,840 for 3. Verify rejected every wrong lock of the first
round. Noise alone gave no
verify pass in 96 windows (225,024 symbols) per pair, and the larger of the
two statistics never exceeded 0.46 of its threshold. On the wrong locks of
the first round the planned carrier lock value was 0.70 to 0.78, far above
its 0.32 threshold, while the smaller of the peak and resolver ratios was at
most 0.30.

The other candidates were measured with the symbol phase and hypothesis
known. Their results are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Candidate
     - Result
     - Use
   * - Cross product of successive decided Y_on
     - Mean turn within ±0.013% of Rs at offsets of 0.25% to 2%
     - Rejected
   * - 16th-power line at the symbol-rate samples
     - −40.5 (at the estimate's floor of −39.8), −36.8 and −34.5 dB
       line-to-noise per symbol, so under 4 dB after 6,000 symbols
     - Rejected
   * - Early-late pull-in from any phase
     - Detector mean ±0.05 to ±0.33 of \|Y_on\| at ±0.5 sample, but −0.023
       to −0.007 at ±1 sample and at most 0.08 at ±1.5 and ±2
     - Rejected
   * - PLL alone after FINE
     - 0.006 to 0.068% of Rs rms after 512 symbols from 0.05 to 0.2%, but
       0.17% from 0.4% for the two lower pairs
     - Adopted
   * - Growth FLL from trellises at ±0.05% during PLL
     - 40, 39 and 40 of 40 trials, no gain over PLL alone
     - Not adopted

9. Open items
=============

The following are not yet settled:

* The early-late loop restores timing only within about ±0.75 sample. In
  the first round the symbol phase is picked during SEARCH and drifts with
  the clock error until FINE, where the timing loop starts. At 100 ppm the
  drift from the middle of dwell 0 to FINE is about 0.24 sample (588
  symbols) at the dwells of section 2, and it was 0.55 sample at the coarse
  dwell of 384 symbols. The clock-error analysis
  of ``make analysis`` measures its cost, which the design review lists
  under finding AC-2.
* The model is floating point. Metric and score widths of ``pcpm_srch``
  and the branch-metric bits it needs are to be fixed against it.
* The FLL gain and settle time are not yet fixed by the model.
* At the threshold Eb/N0 of pair {4/16,5/16} the acquisition PLL
  frequency wanders by 0.1 to 0.2% of Rs within a verify window (section
  10.1). The frequency check of VERIFY and the gear steps of TRACK act on
  it, and their figures are in section 10.3.
* On the fill (+1, +3, −1, −3) a cold start frames in one round on 20,
  24 and 14 of 64 model trials for the three pairs: the signal is
  indistinguishable by the search scores from another payload a third of
  a symbol early or at ±Rs/64, and on pair {9/16,10/16} the index-phase
  resolver fails verify at the right instant (section 10.5). The timing
  step of section 10.6 covers the ends a third of a symbol off. The ends
  at ±Rs/64 and the resolver stay open.

10. Integration status
======================

The acquisition of this chapter runs in the chain, with the FLL reset
disabled. ``make acq-trials`` measured the use case 2 figures at the
threshold Eb/N0 unless stated, at the dwells of 160 and 128 symbols, which
are listed below, and the README lists the rest.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Run
     - {4/16,5/16}
     - {5/16,6/16}
     - {9/16,10/16}
   * - Cold starts at 30 dB Eb/N0 framed within 6,000 symbols, of 40
     - 40
     - 40
     - 40
   * - Cold starts framed within 6,000 symbols, of 40
     - 38
     - 40
     - 40
   * - Median frame lock of the framed cold starts, symbols
     - 2,175
     - 2,175
     - 2,175
   * - Worst frame lock of the framed cold starts, symbols
     - 4,220
     - 4,220
     - 2,684
   * - Dropouts relocked, of 40
     - 39
     - 40
     - 40
   * - Worst loss flag after the dropout began, symbols
     - 138
     - 173
     - 192
   * - Worst frame-synced data after the return, symbols
     - 1,786
     - 1,622
     - 1,245
   * - Runs of 200,000 symbols of noise alone without a lock, of 3
     - 3
     - 3
     - 3

All rows were measured on the design before the gear steps that move ki
by one in their first two steps. With those steps merged the threshold
cold starts framed 40, 40 and 40 of 40 (median frame lock 2,175 symbols,
worst 5,245, 4,729 and 3,193), the fail_first and fail_first_long sets
missed the same four seeds as before, and the other sets were not run
again. The
worst frame-synced
data after the return leaves out the missed dropout. Each run on noise
alone entered VERIFY 147 to 150 times, about twice as often as at the old
dwells, and never passed. At the dwells of 384
and 256 symbols the median frame lock of the cold starts was 3,193 symbols
and the worst 5,246.
The cold starts share their payload start per seed, so the frame syncs of
a trial fall at the same symbols for every pair, which is why the medians
agree.

The missed dropout of pair {4/16,5/16} (seed 38) is flagged 111 symbols
into the dropout and returns to TRACK at symbol 4,606, 0.013% of Rs off,
but the frames that follow carry 6 to 12 wrong bytes each, and the NCO
drifts to 0.045% of Rs off by symbol 5,244. A trace shows the NCO held
0.010% of Rs below the ramping carrier through LOST, a swing to 0.12% off
at the acquisition shifts of the first gear steps after the return, and a
settling 0.04 to 0.05% off with every lock flag high, so the trellis slips
survivor-phase steps unseen (section 10.1). With ki stepped by one in the gear
steps, at the old dwells, the dropouts relocked 40, 40 and 39 of 40, and
the sets with the FLL on were not run again.

The floating-point analysis of section 8 predates the clock error, the
averaged frequency at TRACK, the frequency check, the gear steps and the
verify use of this chapter, and was not run again. The model count of 200
trials per pair that the acquisition target asks for is given in section
10.4. The causes of the missed cold starts are given in sections
10.1 and 10.3. The verify thresholds
are fractions of \|Y_on\| at the reference amplitude of each pair. The
loss statistic of TRACK scales them to the on-time magnitude learnt there,
and the verify windows of PLL, VERIFY and LOST to a mean of the same
magnitude clamped between the reference and a floor set by the committed
input ratio (loops chapter, section 4.9). At high input ratios noise fills
most of the AGC level and \|Y_on\| at the matched filter is lower, and the
floor keeps a good lock at the pair's design point above the thresholds.

10.1 Missed threshold cold starts
---------------------------------

The three missed cold starts of pair {4/16,5/16} (seeds 6, 12 and 30, all
at −100 ppm) were traced with the ``+TRACE_ACQ`` option of the acquisition
test, which logs the true carrier offset and the sampling phase beside the
controller state. The timing error below is in samples at 4 samples per
symbol, measured from the sampling phase on which the good locks of the
set settle (0.82 symbol at this rate).
The three first rounds fail alike. Coarse dwell 0 wins although its symbol
phase is 0.9 to 1.5 samples off and another dwell lay within 0.32 samples.
The drift through SEARCH then leaves FINE to start 0.7 to 1.4 samples off,
near or past the pull-in of the timing loop, and the fine pick lands 0.44
to 0.92% of Rs from the carrier. The rounds are listed below.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Seed
     - First round
     - What follows
   * - 6
     - Dwell 0 at +1.44 samples (contrast 144,000) beats dwell 3 at −0.04
       (119,800). FINE from +0.96 samples, fine pick +0.68% off. Verify
       fails at symbol 2,356.
     - The retry picks well and passes verify at symbol 4,937, 0.003% of
       Rs off, after a hypothesis switch in VERIFY at 4,682. Frame sync
       finds its first sync at 5,240, and the two checks that follow end
       past 6,000.
   * - 12
     - Dwell 0 at +1.16 samples (120,900, wrong cell) beats dwell 3 at
       −0.32 (106,500). FINE from +0.68 samples, fine pick −0.92% off. The
       timing slips one symbol and the hypothesis switches in PLL and in
       VERIFY.
     - Verify passes at symbol 2,503 with both sums barely positive and the
       averaged frequency 0.17% of Rs off. TRACK does not remove it, LOST
       follows at 3,271 on a resolver report, and the LOST timeout returns
       to SEARCH at 4,769.
   * - 30
     - Dwell 0 at −0.91 samples (141,500) beats dwell 1 at −0.07
       (138,500). FINE from −1.39 samples, fine pick −0.44% off. A
       hypothesis switch in VERIFY delays the failure to symbol 2,502.
     - The retry picks well (fine pick 0.06% off), but the PLL wanders in
       VERIFY and TRACK is entered at 4,861 with the average 0.125% of Rs
       off. The second frame check fails at symbol 5,240.

The timing loop in FINE pulls in reliably only from about half a sample.
In the 165 fine searches of the probe runs described below, the timing error at the
start of PLL was within 0.75 samples in 113 of the 117 that started within
0.5 samples, in 3 of the 9 that started 0.5 to 0.75 samples off and in 10
of the 39 that started further off. The quarter-symbol grid of SEARCH
leaves up to half a sample, and the drift through SEARCH at 100 ppm adds
about 0.55 samples for dwell 0 and 0.1 for dwell 3.

Dwell 0 won 30 of the 40 first rounds, but it had the nearest phase in
only 11 of them, and the nearest phase was picked in 21. Its contrast is
therefore raised against the other dwells. Two causes were found, and each
was removed in turn over the same 40 seeds by a probe module run beside the
testbench, which is not kept in the project.

* The payload PN23 of the testbench starts from the all-ones state, and its
  first few hundred bits hold long runs of equal bits. Dwell 0 of every
  trial sees that stretch, whose near-constant symbols score the frequency
  grid well at any symbol phase. With the payload started at a later point
  of the sequence dwell 0 won 10 of 40 and the nearest phase was picked in
  37 of 40.
* The AGC settles from its reset gain during dwell 0. At the threshold
  Eb/N0 its gain fell from 1.32 to 1.0 of its final value over the dwell,
  and the mean score of dwell 0 was 4% above the other dwells. With the
  gain held at its final value dwell 0 won 24 of 40 and the nearest phase
  was picked in 27.

Removing the first cause did not lift the count, because the same share of
trials then failed in other ways. 37 of 40 framed again, and the three
misses entered TRACK with the averaged frequency 0.07, 0.12 and 0.16% of
Rs off and delivered wrong frames. The threshold set of ``make
acq-trials`` was also run with the plusarg ``+PN_RANDOM``, which starts
the payload at a seeded point of the sequence. It framed 34, 39 and 40 of 40
for the three pairs, against 37, 40 and 40 with the payload from the
all-ones state. Four of the six misses of pair {4/16,5/16} entered TRACK
0.05 to 0.18% of Rs off, and two failed verify in both rounds. In seeds 19
and 30 the average was within 0.025% of the carrier at the end of PLL, and
the NCO then wandered by 0.1 to 0.2% of Rs in the second half of VERIFY.

The verify side trellises sit at ±0.4% of Rs, so verify cannot reject such
an error, while the trellis slips a survivor-phase step every 35 to 90
symbols at that offset and the tracking loop needs thousands of symbols to
remove it. A longer average does not cure the wander. The averages were
recomputed from the NCO traced every 16 symbols at the 143 entries to
TRACK of the probe runs. Entries more than 0.05% of Rs off numbered 16 with
the present 64-symbol time constant, 14 with 128 symbols and 27 with 256,
and 15 with the plain mean over the last verify window. The longer
averages shrink the error of most misses but enlarge it where the PLL
still pulls in, up to 0.43% of Rs.

The misses of pair {4/16,5/16} therefore have three causes of similar
weight, none of which a change of the coarse pick alone removes:

* a first-round phase pick off by about a sample, made likelier by the two
  causes above;
* a TRACK entry whose frequency is 0.05 to 0.18% of Rs off, which verify
  passes;
* a retry whose own round, or the failed round before it, contains a
  hypothesis switch in VERIFY, which the budget of section 6 does not
  cover.

10.2 Timing shifts in FINE and an AGC warm-up
---------------------------------------------

Two changes of the first round were tried against the misses above, each
alone and together, beside two settings of ``TIM_ACQ`` that need no change
of the design.

* In change A the timing loop runs in FINE at the tracking shifts of
  ``TIM_TRK`` (5 and 13) and returns to the acquisition shifts of
  ``TIM_ACQ`` from PLL on, so the integrator walks less during FINE.
* In change B a SEARCH entered from IDLE runs one coarse dwell (8 + N
  symbols) before dwell 0 and discards its result, so that the AGC has
  settled from its reset gain. A probe not kept in the project traced the
  gain in seed 6 of pair {4/16,5/16}, where it came within 2% of its final
  value about 350 symbols after enable. The extra dwell lasted 392 symbols
  at the coarse dwell of 384 symbols then in use. At the coarse dwell of
  160 symbols the AGC settles over the first two dwells.
* The register settings were written by the acquisition test through its
  plusarg ``+TIM_ACQ`` before enable.

The threshold set of ``make acq-trials`` gave the framed counts below, out
of 40 per pair. The two figures in parentheses are the trials at +100 ppm
and at −100 ppm, 20 each. The rows with ``+PN_RANDOM`` start the payload at
a seeded point of the sequence.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Run
     - {4/16,5/16}
     - {5/16,6/16}
     - {9/16,10/16}
   * - Design as it stands
     - 37 (20, 17)
     - 40 (20, 20)
     - 40 (20, 20)
   * - ``TIM_ACQ`` = 0x0C04
     - 36 (19, 17)
     - 40 (20, 20)
     - 40 (20, 20)
   * - ``TIM_ACQ`` = 0x0D05
     - 34 (17, 17)
     - 40 (20, 20)
     - 40 (20, 20)
   * - Change A
     - 37 (19, 18)
     - 38 (20, 18)
     - 40 (20, 20)
   * - Change B
     - 36 (19, 17)
     - 37 (18, 19)
     - 39 (19, 20)
   * - Changes A and B
     - 36 (18, 18)
     - 40 (20, 20)
     - 39 (20, 19)
   * - Design as it stands, ``+PN_RANDOM``
     - 34 (18, 16)
     - 39 (19, 20)
     - 40 (20, 20)
   * - Change A, ``+PN_RANDOM``
     - 36 (18, 18)
     - 39 (20, 19)
     - 40 (20, 20)
   * - Change B, ``+PN_RANDOM``
     - 38 (19, 19)
     - 40 (20, 20)
     - 39 (20, 19)
   * - Changes A and B, ``+PN_RANDOM``
     - 38 (19, 19)
     - 40 (20, 20)
     - 40 (20, 20)

No run reaches 38 of 40 on pair {4/16,5/16} with the payload of the
threshold set, and changes A and B each lose trials of the other pairs
there. The missed seeds differ from one run to the next, so a difference
of one or two trials in a set of 40 lies within the spread of the set.
With ``+PN_RANDOM`` change B, alone or with A, framed 38 of 40 on that
pair against 34, so the warm-up helps where the payload does not favour
dwell 0. Change B also cost the budget of section 6 at those dwells,
because every retry ended 392 symbols later. The sets whose first round runs on noise alone
framed fewer trials with it, as listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Run, framed of 4
     - {4/16,5/16}
     - {5/16,6/16}
     - {9/16,10/16}
   * - fail_first, design as it stands
     - 3
     - 3
     - 3
   * - fail_first, change B
     - 2
     - 1
     - 4
   * - fail_first_long, design as it stands
     - 2
     - 3
     - 4
   * - fail_first_long, change B
     - 0
     - 3
     - 4

Neither change was taken into the design, and the register defaults are
kept. Change A was measured again with the timing error referenced to the
running mean of the on-time correlations, and was again not taken (loops
chapter, section 3.4).

10.3 Loss statistic and TRACK entry
-----------------------------------

The threshold cold starts of ``make acq-trials`` framed the counts below,
out of 40 per pair, with the payload started at a point drawn from each
seed. The two figures in parentheses are the trials at +100 ppm and at
−100 ppm. The rows other than the first and the last were run on copies of
the design that differ from it only in the change named.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Run
     - {4/16,5/16}
     - {5/16,6/16}
     - {9/16,10/16}
   * - Before the loss statistic (known-issue figures)
     - 34 (18, 16)
     - 39
     - 39
   * - Loss statistic and gear steps, no frequency check
     - 36 (18, 18)
     - 40 (20, 20)
     - 39 (20, 19)
   * - Frequency check that fails the round after a restart, no gear
       steps
     - 37 (19, 18)
     - 38 (20, 18)
     - not run
   * - Frequency check, no gear steps
     - 37 (19, 18)
     - 39 (19, 20)
     - not run
   * - Frequency check and gear steps every 16 updates
     - 7 misses in the first 37 trials, stopped
     - not run
     - not run
   * - Frequency check and gear steps every 64 updates, ki by one
     - 37 (18, 19)
     - 40 (20, 20)
     - 39 (20, 19)
   * - Frequency check and gear steps every 64 updates, ki by two (the
       design)
     - 37 (18, 19)
     - 40 (20, 20)
     - 39 (20, 19)

The frequency check restarted the first verify window, or a hypothesis
switch did, in 5 of the 32 first rounds of pair {4/16,5/16} that entered
TRACK and in 3 of 32 of pair {5/16,6/16}. A rule that failed the round
after a restarted window that still drifted lost seeds 6 and 28 of pair
{5/16,6/16}, whose verify sums passed in both rounds, so the design
enters TRACK after the second window whatever the check.

The gear steps cut both ways. In seed 3 of pair {4/16,5/16} the averaged
frequency loaded at the entry to TRACK was 0.004% of Rs from the carrier,
but the PLL at the acquisition shifts of the first steps wandered to 0.2%
off within 120 symbols and settled 0.045% off as it narrowed, and every
frame was wrong. Seeds 19 and 30, which entered TRACK 0.08 and 0.21% off
before the change, framed with it. The misses of pair {4/16,5/16} in the
design are seeds 1 and 22, which did not reach TRACK in time (the phase
pick of section 10.1), and seed 3.

The relock set of the design is given in section 10. The other sets of
``make acq-trials`` framed the counts below on the design, out of the
trials of each set per pair. The design with ki stepped by one framed the
same counts in every set.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Set
     - {4/16,5/16}
     - {5/16,6/16}
     - {9/16,10/16}
   * - fail_first, of 4
     - 2
     - 4
     - 4
   * - fail_first_long, of 4
     - 3
     - 3
     - 4
   * - depth1, of 4
     - 4
     - 4
     - 4
   * - depth4, of 4
     - 3
     - 4
     - 4
   * - wrong_hyp, of 2
     - 2
     - 2
     - 2
   * - edge, of 2
     - 2
     - 2
     - 2
   * - low_rate, of 1
     - 1
     - 1
     - 1

The misses of fail_first and depth4 on pair {4/16,5/16} enter TRACK in
the retry at symbols 4,720 to 4,978, too late for frame sync within 6,000
symbols, and in the depth4 miss the frequency check restarted the verify
window of the retry. The misses of fail_first_long fail verify in the
retry. The retry path of section 6 was not shortened in this change.

10.4 Dwells of SEARCH and FINE
------------------------------

The dwells of section 2 were chosen on the model of the controller
(``dv/model/analysis_threshold.py``, run by ``make analysis``), whose
scope is given in the known issues under ``model:acq_threshold_scope``.
Each pair has 200 seeded threshold cold starts, and a trial is framed when
frame lock in TRACK comes within 6,000 symbols and a good frame within
7,200. The counts below are out of 200 per pair, with the median frame
lock of the framed trials in parentheses. The last two rows give the top
level on its own seeds for comparison, the last one run with
``scripts/acq_trials.py --sets threshold --trials 200``. Every model row other than the
first was measured with the options ``--search-dwell`` and ``--fine-dwell`` of
the model, and the row with the kept integrator with ``--keep-timing``.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Coarse and fine dwell (symbols)
     - {4/16,5/16}
     - {5/16,6/16}
     - {9/16,10/16}
   * - 384 and 256 (the design before)
     - 174
     - 191
     - 192
   * - 192 and 128
     - 190 (2,505)
     - 193 (2,409)
     - 200 (2,320)
   * - 192 and 128, a retry keeps the timing integrator
     - 184 (2,492)
     - not run
     - not run
   * - 160 and 128 (the design)
     - 189 (2,388)
     - 196 (2,275)
     - 199 (2,233)
   * - 160 and 128, threshold set of ``make acq-trials``, of 40
     - 38 (2,175)
     - 40 (2,175)
     - 40 (2,175)
   * - 160 and 128, the same set over seeds 1 to 200
     - 195 (2,175)
     - not run
     - not run

The shorter dwells fail more first rounds. At 160 and 128 symbols the
rounds of pair {4/16,5/16} ended 65 times on the verify sums and 17 times
on the verify tail before framing, and 19 TRACK entries were dropped by
the loss statistic. Because two full rounds and most of a third fit in the
budget, more trials frame than before. The median frame lock falls below
the 2,500 symbols aimed at only with the coarse dwell of 160 symbols on
pair {4/16,5/16}. A retry that kept the timing integrator of the failed
round framed 6 trials fewer than one that clears it, so the clear of
section 5.3 of the loops chapter is kept.

Pair {4/16,5/16} stays below the 196 trials that the 98% target needs.
Its 11 misses are listed below.

* In 5 trials (seeds 40, 70, 88, 105 and 117) the loss statistic dropped
  a TRACK entry, 223 to 2,585 symbols after the first entry of the trial.
* In 3 trials (seeds 146, 156 and 183) frame lock came in time but no good
  frame followed.
* In 3 trials (seeds 38, 42 and 171) three or four rounds failed verify and
  TRACK came too late.

The fail_first sets of ``make acq-trials`` keep the signal off for the
first 2,400 symbols, which the first round of 2,348 symbols at the old
dwells just filled. A round now lasts 1,324 symbols without a restart, so
the second round runs its SEARCH and FINE on noise and fails as well, and
the third round is the first on the signal. Its start of PLL comes at
3,460 symbols, and a failed third round leaves too little of the budget
for a fourth. With the signal off for the first 2,400 symbols (option
``--fade``) the model framed 135 of 200 trials of pair {4/16,5/16}, with a
median frame lock of 4,862 symbols. The other pairs and the old dwells
were not run with the fade.

The analysis of section 8 was run at the dwells of 384 and 256 symbols and
was not repeated.

10.5 Coarse pick on the fill
----------------------------

A cold start on the fill (+1, +3, −1, −3) at 30 dB frames only when the
first round ends at the right symbol phase and frequency. On this payload
the timing loop has stable points at −1.32, 0 and +1.07 samples for pair
{4/16,5/16}, −1.38, 0, +1.10 and +1.89 for {5/16,6/16} and −1.48, 0 and
+1.13 for {9/16,10/16} (timing detector part of ``make analysis``, carrier
locked), and pulls in to the right one only from within about 0.6 sample.
The coarse pick must therefore choose the phase nearest the right
instant, and the coarse cell must lie within the ±0.7% of Rs that the fine
search corrects. On this payload the scores of ``pcpm_srch`` give neither,
because the signal itself is ambiguous.

*Why.* The frequency pulses h_n·a_n of a payload (a, b, −a, −b) have no
mean and no harmonic at half the symbol rate, and their first harmonic is
2(h_0·a − j·h_1·b), h_0 and h_1 being the indices of the two symbol
parities. Among the payloads of this form, (−1, +3, +1, −3) has the same
magnitude as the fill, turned by π − 2·atan(3·h_1/h_0), which is a shift
of the fill by 1.33, 1.38 and 1.48 samples for the three pairs. These are
the early stable points of the timing loop, where the trellis decides that
payload. The two signals differ only in the third harmonic of the
frequency pulses, which the 3RC pulse shape takes down to 3.6% of the
first. Noise-free and best aligned (shifts of −1.31, −1.38 and −1.50
samples), the two signals lose only 0.020%, 0.029% and 0.096% of their
correlation against each other, while rounding the carrier phase to 1/16
cycle, as the search trellises do, loses 0.64% on average. No statistic
of their scores therefore tells the two instants apart. The fill at zero
offset also resembles payloads of period four that turn the carrier by
1/16 cycle per period, seen at ±Rs/64, such as (−1, −3, +3, +1) at +Rs/64
for pair {4/16,5/16} and (+1, −1, −3, +3) at −Rs/64 for the other two.
These lose 1.60%, 2.09% and 4.86% of correlation against the fill, and on
the first two pairs the coarse cells of ±1.5% of Rs often score best.

*Figures.* The acquisition analysis of the model, run with its option
``--fill``, gives the figures of this section. It runs 64 trials per pair
on the fill at 30 dB and zero offset, with
the timing and carrier phase drawn per trial, at the dwells of 160 and 128
symbols. Beside it are random symbols at the 1e-3 point. The table gives
the trials whose pick lies within 0.6 sample of the right instant under
four statistics of the 16 coarse scores of each dwell: the contrast of
``pcpm_srch`` (best less the mean of 16), the best score, the best less
the mean of its own hypothesis, and the best less the best of the other
hypothesis.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Of 64
     - {4/16,5/16}
     - {5/16,6/16}
     - {9/16,10/16}
   * - Fill, picks within 0.6 sample, by the four statistics
     - 29, 18, 30, 26
     - 40, 10, 27, 44
     - 42, 23, 25, 21
   * - Fill, best cell 1.2% of Rs or more off
     - 26
     - 16
     - 0
   * - Random symbols, picks within 0.6 sample
     - 57, 30, 49, 54
     - 56, 39, 44, 53
     - 63, 61, 62, 61
   * - Random symbols, best cell 1.2% of Rs or more off
     - 1
     - 2
     - 0

No statistic picks the right phase on the fill in more than 44 of 64
trials. One acquisition round on the fill in the same analysis ended as
below.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Of 64
     - {4/16,5/16}
     - {5/16,6/16}
     - {9/16,10/16}
   * - Right instant (within 0.5 sample) and frequency (within 0.5% of
       Rs), verify passed, decided symbols right
     - 20
     - 24
     - 14
   * - Right instant and frequency, verify failed
     - 2
     - 8
     - 32
   * - Right frequency, verify passed 0.5 sample or more early
     - 12 (−1.34 to −1.31 samples)
     - 17 (−1.95 to −1.37)
     - 0
   * - Verify passed 0.5% of Rs or more off (1.56 to 2.34%)
     - 29
     - 10
     - 0
   * - Verify failed elsewhere
     - 1
     - 5
     - 18

Verify cannot reject the early point or the frequency ±Rs/64 off, since
the trellis there follows another payload as closely as the right one. On
pair {9/16,10/16} the index-phase resolver fails instead: the phase of the
fill returns every four symbols, so a wrong index phase costs only a
bounded error per symbol and never the growing one of random data, and at
the right instant the resolver mean over the verify window lay between
−0.18 and 2.18 times the model's threshold.

*Top level.* The rows ``accept_cold_fill_bound_idx0`` to ``_idx2`` (30 dB,
zero offset, +100 ppm) were run on seeds 1 to 4 with ``+TRACE_ACQ``, with
DC removal on as listed and with IN_DC ``[8]`` cleared after the link is
set up in a probe copy of the testbench that is not part of the project.
They framed within the bound on 1, 1 and 0 seeds with DC removal on and on
2, 2 and 0 with it off, and the traces of the runs with it off give the
same three failure modes.

* Pair {4/16,5/16} seed 4: the dwells at sampling phases 0.889, 0.156,
  0.423 and 0.690 of a symbol, the right instant being 0.82, had
  contrasts 131,963, 53,190, 148,193 and 122,928. The pick took 0.423,
  and TRACK held 0.49 to 0.50 with the NCO within 0.002% of Rs.
* Pair {4/16,5/16} seed 1: SEARCH and FINE left the NCO at −1.50% of Rs
  with the carrier at zero, and TRACK held it at −2.34%, the instant at
  0.77.
* Pair {9/16,10/16} seed 2: all four rounds settled at the right instant
  (0.823 to 0.825) with the NCO within 0.006% of Rs. The first three
  failed verify on the resolver sum (−72,694, −30,117 and −64,134 at
  the last trace, 246, 237 and 229 ticks into the window, means of about
  0.62, 0.83 and 0.64 of the threshold of 768), and the fourth passed at
  symbol 5,324, too late for the bound. Seeds 1, 3 and 4 failed verify
  on the resolver sum in every round: seed 1 at 0.37 throughout, seeds 3
  and 4 at 0.864 to 0.876 in their first two rounds and at 0.416 to 0.455
  in the later ones.

*Consequence.* A change of the coarse pick, or a second pick after FINE at
the corrected frequency, scores the same ambiguous signal and does not
remove these failures. Frame sync is the first stage that can tell the
fill from the payloads it resembles, because its sync pattern has no
period of four. The acquisition therefore steps the timing when frame
sync finds no pattern in TRACK (section 10.6). The ambiguity is listed
under Open items.

10.6 Timing step on the fill
----------------------------

When a lock in TRACK has let frame search test W = F/2 + ⌈S/2⌉ + 32
decoded symbols of TRACK without a match, the controller enters STEP,
moves the symbol timing 1.5 samples later over 96 symbols and settles
again through PLL and VERIFY. If no pattern comes in the next TRACK
either, and the first step did not come back within half a sample of its
start, a second step moves the timing to 1.33 samples before the start of
the first, by a move the controller measures from the correction, and
restores the hypothesis of the first step. A frame lock ends the steps of
the round, and a round takes no more than two (loops chapter, section
5.8).

*Window.* W holds one whole sync pattern from any start, and only
symbols decoded in TRACK count, at the tracking gains after VERIFY. A
window of two frames counted from the start of frame search was built
first. It put the first step 1,264 symbols after the start of PLL whatever
the round, and with a restart of VERIFY both of its patterns could still
be decoded at the acquisition gains. One frame in TRACK puts the step 512
+ W symbols after the start of PLL without a restart and keeps the early
point within the bound.

*Bound.* Let P be the start of PLL of the round, with TRACK at P + 512,
or P + 768 after a restart of VERIFY. The first step comes W symbols into
TRACK and lasts 96 symbols, and frame LOCK with TRACK follows within
max(768, h + ⌈(3F + S − 1)/2⌉) symbols of the next start of PLL, h being
192, or 512 + 2T with a hypothesis switch after the step. With the 10
symbols of dwell ends and state changes of section 6, the cases at F =
1,024, S = 32 and T = 64 (W = 560) are as follows. The second step is
taken as 186 symbols, the move from the settled point near +2.6 samples
back to −0.23.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - End of the first round
     - No restart, no switch
     - VERIFY restart in the first round
     - And a switch after each step
   * - Early point, one step
     - 3,734
     - 3,990
     - 4,438
   * - Late point, two steps
     - 4,992
     - 5,248
     - 5,952
   * - Failed first round, early point in the retry
     - 5,314
     - 5,570
     - 6,018

The bound of 4,594 symbols holds for the early point of a first round in
every column. The late point misses it by 398 symbols without a restart
or a switch and stays within the 6,000 symbols of the requirements in
every column. The early point in a retry after a failed first round
misses 4,594 in every column and 6,000 by 18 symbols with a switch after
each step (Known issues, ``acq:fill_step_late``). The top level and the
model saw the early point (sections 3.7 of the loops chapter and 10.5),
and the late point in none of the traced runs. The early point stays
within 4,594 symbols for frames up to 1,454 bits, and within 6,000 for
those up to 1,904 bits like random payload. The late point stays within
6,000 for frames up to 1,427 bits.

*Top level.* The rows ``accept_cold_fill_bound_idx0`` and ``_idx1`` (30
dB, zero offset, +100 ppm) were run by hand on seeds 1 to 4 with DC
removal on, and with it off (``+DC_OFF``). With it off they framed within
the bound on 3 and 4 of 4 seeds, against 2 and 2 before the step. Seed 4
of pair {4/16,5/16} and seeds 3 and 4 of pair {5/16,6/16} held the early
point, took one step and framed at symbol 3,706, and seed 1 of pair
{4/16,5/16} held the frequency end, took one step, skipped the second
and did not frame. With DC removal on they framed within the bound on 1
and 1 of 4, as before, because the DC removal follows the fill's line at
zero offset. Seeds 3 and 4 of pair {5/16,6/16} then framed at symbols
5,244 and 5,243 after one step, and the other misses took both steps
without a frame. ``make acq-trials`` (sets threshold and cold30, 240
trials) took no step and framed every trial, with the same frame lock
times as before the step.

*Frequency.* A round on the fill can also end at a carrier error of a
whole multiple of Rs/128, and the timing steps do not move it. The
controller then takes one frequency step instead of the first step due,
by the alias it reads from the survivor phase (loops chapter, section
5.10). Where the sync patterns decode at the alias within the tolerance,
frame sync locks but holds the lock back, and the step is taken at the
first sync check after the payload judgement that the alias holds back,
when that check and the match before it carried bit errors. With frame
search starting at P + 192 the first whole pattern ends by P + 719, its
judgement comes by P + 1,216 and the next check L/2 = 16 symbols later,
by P + 1,232, which is 160 symbols after the P + 1,072 at which W would
have run out. With the 26 symbols of STEP and the start of PLL after it,
the lock then frames by P + 1,232 + 26 + max(768, h + ⌈(3F + S − 1)/2⌉),
with h = 192 without a switch after the step and h = 512 + 2T with one.
This gives the figures below for the default frame, computed from this
section and not measured.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - Alias held in frame sync
     - No restart, no switch
     - VERIFY restart after the step
     - Switch after the step
   * - From the entry to TRACK at P + 512
     - 2,490
     - 2,746
     - 2,938
   * - From the enable, first TRACK at symbol 1,334
     - 3,824
     - 4,080
     - 4,272
   * - Alias alone in a retry round (P = 2,402), T = 64
     - 5,404
     - 5,660
     - 5,852
   * - Alias alone in a retry round, T = 96
     - 5,404
     - 5,660
     - 5,916

Where the patterns at the alias miss the tolerance, the step comes on
``fs_hunt_long`` W = 560 symbols after the entry to TRACK, at symbol
3,474 in a retry round (3,730 after a VERIFY restart in that round). The
lock then frames by 5,244 without a restart or a switch, 5,500 with the
restart, 5,692 with a switch after the step (5,756 at T = 96), and 5,948
with both (6,012 at T = 96, which misses the 6,000 symbols of the
requirements, Known issues, ``acq:fill_alias_bound``). A first round
that ends at an alias meets the 4,594 of the interface specification
only without a restart or a switch after the step. The top-level rows
``accept_cold_fill_bound_*``, run by hand with
``+TRACE_ACQ`` on testbench seed 1 on the design before the frequency
step, entered TRACK at the errors in the table below (one figure per
TRACK entry), and each matched e = c − V of the decided stream.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 36

   * - Row
     - Channel (% of Rs)
     - Error e (Rs/128)
     - Survivor phase advance V over 8 symbols
   * - ``accept_cold_fill_bound_idx0``
     - 0
     - +3, +3
     - 3
   * - ``accept_cold_fill_bound_idx0_n1p9``
     - −1.9
     - +3, +5, +5
     - 3, 1
   * - ``accept_cold_fill_bound_idx0_p0p7``
     - +0.7
     - −3, −3
     - 9
   * - ``accept_cold_fill_bound_idx0_p1p9``
     - +1.9
     - −5, −5
     - 11
   * - ``accept_cold_fill_bound_idx1_n1p9``
     - −1.9
     - +6, +6, +6
     - 12
   * - ``accept_cold_fill_bound_idx1_p1p9``
     - +1.9
     - −2, −2, −2
     - 4

The rows that framed held V = c (6 for pair {4/16,5/16}, 2 for
{5/16,6/16}). A lock that is off in both frequency and timing takes the
frequency step and then the timing steps. The frequency step comes 1,232
− 512 = 720 symbols into TRACK, the alias fit leaves the timing 0.19 to
0.375 symbol late, and TRACK resumes 26 + 512 symbols later, so its
bound is that of the timing-step table plus 720 + 26 + 512 = 1,258
symbols: 6,250, 6,506 and
7,210 for the late point in the three columns, and 6,572, 6,828 and
7,276 for the early point in a retry. These miss both 4,594 and the
6,000 of the requirements (Known issues, ``acq:fill_step_late``). With
the frequency step, 7 of the 18 fill rows
(``python3 scripts/run_tests.py --only accept_cold_fill``, testbench seed
1) frame within the bound, against 3 before it. Of the others, four rows
of pairs {4/16,5/16} and {5/16,6/16} hold the timing alias after a first
timing step that the loop undoes (two of them after the frequency step),
one misses the bound by 136 symbols
after a failed first round, and the six rows of pair {9/16,10/16} fail
VERIFY on the resolver in every round.
