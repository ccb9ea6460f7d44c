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
The lag-product FLL and the noncoherent search metric are removed.

Note that the trellis follows any carrier phase in steps of 2π/16, because
every path exists in four label copies. A decision-directed frequency
detector built on Y_on therefore sees no mean error at any offset (section
7), and the carrier lock value stays high on a wrong lock. Verify uses the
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
     - For each symbol phase d = 0 to 3, a guard of 8 and a dwell of 384.
       16 trellises: 8 offsets (±0.3, ±0.9, ±1.5, ±2.1% of Rs) times both
       hypotheses. Contrast of d is the largest score less the mean of the
       16. The phase with the largest contrast wins, with its best offset
       and hypothesis
     - 4 × 392
     - NCO loaded with the offset, phase slipped back, to FINE
   * - FINE
     - Guard of 8 and dwell of 256 at the chosen phase. 15 trellises on
       the chosen hypothesis, offsets −0.7% to +0.7% of Rs in 0.1% steps
     - 264
     - best offset added to the NCO, to PLL
   * - PLL
     - Main trellis restarted, PLL and timing loop at acquisition gains.
       ``pcpm_srch`` runs the verify trellises
     - 256
     - to VERIFY
   * - VERIFY
     - Window means of the peak and resolver increments (section 4)
     - 256
     - both above threshold to TRACK, else to SEARCH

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

Every symbol of PLL, VERIFY and TRACK, with g the growth of the verify
trellises, ``pcpm_srch`` reports two increments:

* peak = 2·g(0) − g(−0.4%) − g(+0.4%) on the selected hypothesis;
* resolver = g(0) on the selected hypothesis − g(0) on the other.

A verify window passes when the mean of each over the window exceeds its
threshold. The thresholds in LSB of the branch metric, with \|Y_on\| =
25,600 at the AGC reference, are listed below. Software writes the value of
the committed index pair, and the reset value is that of pair 0.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Pair
     - Peak
     - Resolver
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

5. Budget
=========

The acquisition budget in symbols is as follows.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Step
     - Symbols
   * - SEARCH, 4 phases of 8 + 384
     - 1,568
   * - FINE, 8 + 256
     - 264
   * - PLL
     - 256
   * - VERIFY
     - 256
   * - Lock, one round
     - 2,344
   * - Traceback latency, TB = 64 plus two blocks
     - 128
   * - Frame sync, first sync plus one check at a 1,024-bit frame
     - up to 1,024
   * - Frame-synced data after one round
     - 3,496
   * - Frame-synced data after one retry
     - 5,840, against 6,000

6. Changes
==========

6.1 Units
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
       can be loaded by ``pcpm_sync``
   * - ``pcpm_sync``
     - FLL state replaced by FINE. SEARCH and FINE read the dwell result of
       ``pcpm_srch``. VERIFY uses the peak and resolver means
   * - ``pcpm_reg``
     - Registers of section 6.3

6.2 Ports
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
   * - ``sync_freq_load``, ``sync_freq_word``
     - ``pcpm_sync`` to ``pcpm_nco``
     - 1, 32
     - Loads or adds to the frequency integrator
   * - ``ssp_srch_a``, ``ssp_srch_b``, ``nco_fll_err``, ``sync_fll_en``
     - removed
     -
     -

6.3 Registers
-------------

The register changes are listed below. Addresses 0x0C8 to 0x0D0 are free in
the direct block today.

.. list-table::
   :header-rows: 1
   :widths: 9 14 14 63

   * - Address
     - Name
     - Reset
     - Fields
   * - 0x0A4
     - ACQ_DWELL1
     - 0x0100_0180
     - ``[15:0]`` search dwell per symbol phase, ``[31:16]`` fine dwell
   * - 0x0A8
     - ACQ_DWELL2
     - 0x0100_0100
     - ``[15:0]`` PLL dwell, ``[31:16]`` verify window
   * - 0x0C8
     - ACQ_GRID
     - 0x0042_0189
     - ``[15:0]`` coarse step, ``[31:16]`` fine step, 2^−16 cycle per symbol
   * - 0x0CC
     - ACQ_SIDE
     - 0x0000_0106
     - ``[15:0]`` verify side offset, 2^−16 cycle per symbol
   * - 0x0D0
     - ACQ_VERIFY
     - 0x0140_0140
     - ``[15:0]`` peak threshold, ``[31:16]`` resolver threshold
   * - 0x090, 0x0C4
     - NCO_FLL, FLL_SETTLE
     -
     - Retired
   * - STATUS
     - state code 2
     -
     - FINE instead of FLL

6.4 Cost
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

7. Results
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

8. Open items
=============

The following are not yet settled:

* Loss-of-lock flagging and relock after a 500-symbol dropout were not
  simulated. LOST windows of 64 symbols double the noise of the verify
  statistics, so windows of 128 symbols may be needed.
* The carrier lock value does not reveal a wrong lock. TRACK should judge
  trellis lock by the peak statistic, with thresholds still to be measured.
* The early-late loop restores timing only within about ±0.75 sample. A
  loop that drifts beyond that holds a wrong instant and must be caught by
  the lock detectors.
* The model is floating point. Metric and score widths of ``pcpm_srch``
  and the branch-metric bits it needs are to be fixed against it.
* The 100 ppm clock error, phase noise and the Doppler ramp of the
  acceptance test were not applied. The requirement gives no ramp value.
* Implementation loss with all loops closed is not measured here.

9. Integration status
=====================

SEARCH and FINE run on ``pcpm_srch`` in the chain, and the lag-product FLL
and the noncoherent search metric are removed from it. The rest of the plan
is not yet built, and the differences are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Verify
     - Still judged by the three lock flags and the resolver reports. The
       verify increments of ``pcpm_srch`` are wired to the top but unused,
       and ``sync_srch_mode`` never selects the verify grid
   * - ACQ_GRID, ACQ_SIDE, ACQ_VERIFY
     - Not mapped. The grid steps are the constants ``PCPM_COARSE_STEP``,
       ``PCPM_FINE_STEP`` and ``PCPM_SIDE_STEP`` of ``pcpm_defs.vh``, at the
       reset values of section 6.3. The register test of the top-level
       testbench still expects 0x0C8 to be unmapped
   * - NCO_FLL, FLL_SETTLE
     - Still mapped and stored, with no effect, because the register model
       of the top-level testbench still holds them
   * - ACQ_DWELL1
     - Reset value 0x0100_0180 as planned, with ``[31:16]`` the fine dwell

``make acq-trials`` runs 40 seeded cold starts of the top level per index
pair at an offset of 2% of the symbol rate with a Doppler ramp of 1e-7
cycle per symbol per symbol, 100 ppm and 30 dB Eb/N0. Every one of the 120
framed within 6,000 symbols, against the target of 38 of 40 per pair.
Acquisition at lower Eb/N0 is not measured yet.
