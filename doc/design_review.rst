=============
Design review
=============

1. Findings
===========

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and again later from the plan alone. Each finding
below is a case that failed on the plan, its severity, the fix now in the
design and the test or run that covers it. A test named here is a row of
``dv/tests.list``. The status column says whether that test passes on the
current design.

1.1 First review
----------------

The findings of the first review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 18 8

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - DR-01
     - Early and late correlations carry one sample's step of the tilt ramp,
       so the timing detector loses up to 15 dB of SNR at {9/16,10/16} and
       picks up carrier phase error.
     - serious
     - ``pcpm_ssp`` rotates Y_e by exp(-j dR) and Y_l by exp(+j dR), one
       constant per index pair.
     - ``unit_det`` (tilt cases)
     - passes
   * - DR-02
     - At exactly 4 samples per symbol with a fast transmitter clock a
       modulo-1 interpolation control drops a sample every 2,500 symbols.
     - serious
     - The Farrow control has an integer part and emits up to two outputs
       per input. Downstream units absorb the short symbol.
     - ``unit_rsmp`` (4.0 samples per symbol at +-100 ppm),
       ``top_e2e_hold``
     - passes
   * - DR-03
     - An impulse blanker tied to a frozen AGC can blank every sample for
       good after a level step.
     - serious
     - Detection on the gained sample, and a blanking run longer than the
       programmed maximum ends blanking and locks detection out while the
       AGC follows.
     - ``unit_in`` (level-step cases), ``top_e2e_level``
     - passes
   * - DR-04
     - Legal input bursts after a gap in ``s_axis_tvalid`` deliver symbols
       every 16 clocks, which a 17-clock matched filter cannot follow.
     - serious
     - 128 on-time products on 8 multipliers in 16 clocks, early and late
       on a ninth, an elastic buffer with an asserted bound.
     - ``unit_mf``, ``unit_det`` (16-clock symbols), ``top_e2e_gaps``
     - passes
   * - DR-05
     - The early and late sample history was too short for the decision
       latency at the top rate.
     - serious
     - A 64-sample history, sized for D = 4, with every read asserted inside
       it, and the selected hypothesis sent first by the matched filter.
     - ``unit_mf`` (decisions at D = 1 and 4, hypothesis B selected at
       D = 4), ``top_e2e_d1``, ``top_e2e_d4``, ``top_e2e_d4_hyp_b``
     - all pass
   * - DR-06
     - A single retry in LOST could push relock past 3,000 symbols.
     - serious
     - LOST holds the NCO frequency and Farrow step and repeats short PLL and
       verify windows until a timeout.
     - ``unit_sync`` (LOST cases), ``top_e2e_dropout``
     - passes
   * - DR-07
     - Frames cut by overflow, loss of lock, a commit or the soft reset
       lacked ``tlast``, and the soft reset withdrew ``tvalid``.
     - serious
     - One byte held back, a frame admitted with two entries free, truncated
       frames counted, FIFO read side and output stage outside the soft
       reset.
     - ``unit_fs`` (overflow and cut cases), ``top_e2e_stall``,
       ``top_e2e_resets``
     - passes
   * - DR-08
     - A committed change of traceback depth dropped or repeated up to 64
       symbols.
     - serious
     - Depth latched per block, a change restarts traceback and frame
       search and suppresses output until TB+32 columns are written.
     - ``unit_det`` (depth commits), ``unit_fs`` (restart case),
       ``top_e2e_trellis``
     - passes
   * - DR-09
     - DC removal converged on the carrier line of fill data.
     - serious
     - The DC estimate freezes from the PLL state onward.
     - ``unit_in`` (freeze case), ``accept_patterns_dc``,
       ``accept_patterns_line``, ``top_e2e_fill``, ``top_e2e_alt_symbols``
     - unit passes, lock held on both patterns, cold starts known issues
   * - DR-10
     - The APB window cannot hold the capture memory.
     - minor
     - Indirect read port for the capture memory.
     - ``unit_cap`` (readback of all 4,096 words after a wrapped capture);
       register block and top not run yet
     - unit passes

1.2 Second review
-----------------

The second review worked cases through the plan without running anything.
Its findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 18 8

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - R2-1
     - Random data leaves the lag-product FLL with a frequency error of up
       to about 2% of the symbol rate over the FLL dwell, so the
       decision-directed PLL may slip.
     - serious
     - A trellis-scored frequency search, ``pcpm_srch``, replaces the FLL
       for the coarse and fine search, and its verify statistics judge
       the lock (section 1.4).
     - ``analysis_fll.py`` and ``analysis_acq.py`` in the model,
       ``unit_srch``, ``make acq-trials``
     - confirmed, 1.0 to 2.2% rms (``make analysis``); with the search,
       cold starts at 30 dB and at the threshold Eb/N0 in section 1.4
       (``make acq-trials``)
   * - R2-2
     - At 7.9 samples per symbol the Farrow decimates by almost 2 with no
       anti-alias filter and folds noise onto the signal.
     - serious
     - The half-band gets a mode that filters without decimating, required
       above about 6 samples per symbol.
     - ``unit_rsmp`` (half-band modes), ``analysis_farrow.py`` in the model
     - confirmed, 1.5 to 1.8 dB without the filter (``make analysis``);
       unit passes
   * - R2-3
     - A FIFO source holding ``tvalid`` high delivers samples back to back,
       overrunning the datapath.
     - serious
     - ``s_axis_tready`` is held low for three clocks after each accepted
       sample.
     - ``unit_in`` (FIFO source case), ``top_resets``
     - passes
   * - R2-4
     - A capture read during the soft reset could hold the APB bus for good.
     - serious
     - The capture data register answers with ``pslverr`` at once while the
       soft reset is active or the capture is not stopped.
     - ``unit_reg`` (refused CAP_DATA reads), ``top_cap_reads`` (reads in
       ARMED, TRIGGERED and the soft reset)
     - passes
   * - R2-5
     - The noncoherent metric separates right and wrong symbol phases too
       little to choose the phase in SEARCH.
     - serious
     - The coarse search of ``pcpm_srch`` scores each symbol phase by
       trellis growth under a frequency grid.
     - ``analysis_search.py`` and ``analysis_acq.py`` in the model,
       ``unit_srch``
     - confirmed, phase chosen at chance (``make analysis``); with the
       search, 120 of 120 cold starts at 30 dB (``make acq-trials``)
   * - R2-6
     - A commit never completes if the host stops the sample source first.
     - serious
     - An armed commit also takes effect after COMMIT_TIMEOUT clocks
       without a symbol boundary.
     - ``unit_reg`` (commit timeout case), ``top_commit``
     - passes

1.3 Matched filter review
-------------------------

A later review took the matched-filter chapter alone. Its findings are
listed below, with the result of checking each against the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 18 8

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - MF-1
     - A decision request in the commit clock is looked up in the old table
       and then runs on the cleared history.
     - moderate
     - Did not hold. The request is not taken in a commit clock, and the
       flush also clears the waiting slot and the early-late path. The
       chapter now states the rule.
     - ``unit_mf`` (requests 20 clocks before to 3 after a commit, alone
       and with one waiting)
     - passes
   * - MF-2
     - The early-late path would use the lanes' line of four accumulators,
       mixing the early, on-time and late sums.
     - moderate
     - Did not hold. The ninth multiplier has one accumulator, restarted
       for each of the three sums, which the chapter now describes.
     - ``xcheck_mf`` (all three results against the model)
     - passes
   * - MF-3
     - The stream and partition documents did not give the selected-first
       order and its timing, and gave the partition unit's bank margin as
       11 clocks.
     - moderate
     - Held in part. The margin is 7 clocks when the selection changes
       between symbols. Both documents were corrected.
     - ``unit_det``, ``xcheck_ssp``
     - passes
   * - MF-4
     - A symbol sent whole across a commit keeps its old tag while new
       symbols restart at 0, so the tag sequence breaks its parity and a
       stale tag can meet a new symbol.
     - moderate
     - Held. Numbering goes on after the last tag sent, so no new symbol
       repeats it and its request is dropped.
     - ``unit_mf`` (commits inside bursts), ``xcheck_mf_tags``
     - passes
   * - MF-5
     - ``mf_ev_overrun`` also fired for a dropped decision request, which
       the interface specification counts as an input-buffer overrun.
     - minor
     - Held. The event now covers the input buffer only, and a dropped
       request is a cover point of the checker.
     - ``unit_mf`` (request queue case)
     - passes

1.4 Review of the acquisition redesign
--------------------------------------

The acquisition chapter, the search-unit chapter and the loops chapter were
reviewed again after the trellis-scored search replaced the FLL. The
reviewer worked cases through them with the documents' numbers and ran
nothing. The findings and what the runs named with them showed are listed
below. The threshold runs are at the Eb/N0 of the float model's BER 1e-3
with offsets within ±2% of the symbol rate, a Doppler ramp and ±100 ppm.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 18 8

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - AR-1
     - The timing loop is stopped through SEARCH and FINE, and at 100 ppm
       the sampling instant drifts past the 0.75-sample pull-in before the
       PLL starts. The retry clears the timing integrator again.
     - major
     - The timing loop runs in FINE. A search after the LOST timeout keeps
       the integrator, which was loaded from TRACK. A retry after a failed
       verify clears it, because a wrong lock was seen to walk it to ten
       times the 100 ppm value. The phase is not searched again after
       FINE.
     - threshold cold starts at +100 and −100 ppm (odd and even seeds) of
       ``make acq-trials``
     - 38, 39 and 39 of 40 framed (``make acq-trials``, set ``threshold``).
       Two misses reached the right coarse cell in both rounds and failed
       verify, whether by timing drift was not established. The model was
       not run with clock error
   * - AR-2
     - Two frame checks of a 1,024-bit frame take up to 1,536 symbols, so a
       round and a retry total 6,352 symbols unless frame search overlaps
       PLL and VERIFY. The PLL dwell reset value was 500.
     - major
     - Frame search runs from the start of PLL, which the budget now counts
       (5,848 symbols after a retry). ACQ_DWELL2 resets to a 256-symbol PLL
       dwell. The coarse dwell was not shortened.
     - ``make acq-trials`` set ``fail_first``, the first round on noise
       alone
     - 4 of 4 per pair framed within 6,000 symbols, the latest frame lock
       at symbol 5,755 (``make acq-trials``)
   * - AR-3
     - A 500-symbol dropout walks the timing integrator on noise until loss
       is flagged, LOST holds the walked value and about one dropout in five
       returns past the pull-in.
     - major
     - TRACK keeps five copies of the timing integrator and the NCO
       frequency, 64 symbols apart, and entry to LOST loads the oldest,
       taken 256 to 320 symbols before, ahead of a loss that the hold test
       of AC-1 flags up to 256 symbols into a dropout.
     - ``make acq-trials`` set ``relock``, 40 dropouts per pair;
       ``unit_sync`` ``track_lost_track`` and ``track_hold_loss``
     - fixed: 40 of 40 per pair, loss flagged within 136, 200 and 217
       symbols and frame-synced data within 1,897, 1,440 and 1,384
       symbols of the return (``make acq-trials``)
   * - AR-4
     - After a hypothesis switch in PLL or VERIFY the verify trellises stay
       on the old hypothesis, so a good lock fails verify.
     - moderate
     - Every switch starts the verify grid again on the new hypothesis, and
       a switch in VERIFY also starts the window again.
     - ``unit_sync`` ``hypothesis_switch_*``, ``xcheck_sync``, ``make
       acq-trials`` set ``wrong_hyp``
     - unit and cross-check pass; 2 of 2 per pair framed, three of the six
       only in the second round (``make acq-trials``)
   * - AR-5
     - At tentative depth 4 the loop delay of 8 symbols leaves the
       acquisition PLL under 10 degrees of phase margin.
     - moderate
     - At tentative depth 3 and 4 the acquisition PLL shifts are applied
       one (proportional) and two (integral) larger, which gives 50° and
       45° of phase margin and halves the pull-in to 0.25% of Rs, five
       times the fine-search residual. Depth 1 is unchanged.
     - ``unit_nco`` ``pll_shifts_by_depth``, ``make acq-trials`` sets
       ``depth1`` and ``depth4`` at 40 per pair
     - fixed at depth 4: 38, 40 and 40 of 40 framed against 34, 38 and 40
       before. Depth 1 open: 35, 36 and 40 of 40 against 35, 37 and 40
       before, listed as known issues (``make acq-trials`` script with
       ``--trials 40``)

The chapter on ``pcpm_sync`` disagreed with itself on whether a strong
resolver report that switches the hypothesis sets or clears the resolver
flag. The design, the model and the unit test set it, and section 4.3 of
the chapter now says so.

1.5 Review of the verify, FLL and loop-restore chapters
-------------------------------------------------------

The acquisition chapters were reviewed again after the verify statistics,
the growth FLL, the timing kept across a retry and the loop restore on loss
were written into them. The reviewer had only the requirements and those
chapters and worked the cases with a floating-point model of their own. The
findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 18 8

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - AC-1
     - After a dropout the carrier and trellis lock values stay above their
       unlock thresholds on noise, because the decided Y_on of the best path
       is biased positive, and the timing flag never clears. Only the
       resolver report can flag the loss, so about 40% of 500-symbol
       dropouts are flagged later than 256 symbols.
     - serious
     - TRACK also goes to LOST on a hold test of the verify increments,
       which do not follow the AGC level. The mean of the peak and
       resolver increments over the last 192 ticks, taken every 32 ticks,
       must stay at or above 7/16 of the sum of the active pair's verify
       thresholds (ACQ_HOLD, loops chapter, section 4.5). The loop history
       of AR-3 is five deep, so LOST loads a copy taken 256 to 320 symbols
       before, ahead of a dropout that the hold test flags up to 256
       symbols in.
     - ``make acq-trials`` set ``relock``, 40 dropouts per pair,
       ``unit_sync`` ``track_hold_loss``, ``xcheck_sync``, ``make ber-hw``
       seed 1 for false losses
     - fixed: 40 of 40 per pair, loss flagged within 136, 200 and 217
       symbols and frame-synced data within 1,897, 1,440 and 1,384 symbols
       of the return (``make acq-trials``). The seed-1 BER runs held TRACK
       with no loss at both points of every pair (``make ber-hw``)
   * - AC-2
     - With 100 ppm the symbol instant drifts past the 0.75-sample pull-in
       between the phase pick and FINE in about 9% of first rounds, and the
       timing integrator kept for a retry carries 110 to 262 ppm of noise.
     - serious
     - The timing loop runs in FINE, and a retry after a failed verify
       clears the integrator instead of keeping it. The drift through
       SEARCH remains.
     - threshold cold starts at +100 and −100 ppm of ``make acq-trials``,
       clock-error analysis of ``make analysis``
     - open: in the model, 160 first rounds per pair at the threshold
       Eb/N0, the instant lies beyond the pull-in at the start of FINE in
       7.5 to 12.5% of rounds at +100 ppm and 8.8 to 14.4% at −100 ppm,
       against 0 to 3.1% at 0 ppm. First-round locks of the three pairs are
       392, 391 and 375 of 480 at +100, 0 and −100 ppm. The −100 ppm side
       is worse for two reasons. Its drift of 0.16 sample per dwell runs
       against the slips, which leaves a 1.47-sample gap between the
       phases seen by the dwells (1.16 at +100 ppm). The early-late
       detector also restores an early instant less than a late one, with
       a mean of +0.015 against −0.045 of \|Y_on\| at ∓0.75 sample for
       {4/16,5/16}, and its sign is wrong from 1 sample early. A 384-symbol
       dwell loses no contrast to the drift. The larger loss is the timing
       loop in FINE, whose integrator passes 300 ppm in 89 to 100% of
       rounds at every clock error. With shifts of 5 and 13 in FINE the
       locks rise to 427, 438 and 397. Pair {4/16,5/16} frames 20 of 20
       cold starts at +100 ppm and 17 of 20 at −100 ppm (``make
       acq-trials``). The three misses pass verify and never frame, which
       the model does not show more often at −100 ppm. Listed as known
       issues
   * - AC-3
     - A hypothesis switch restarts VERIFY with no limit, so alternating
       strong reports can hold VERIFY for good and the budget is lost.
     - major
     - One switch per round in VERIFY. A strong report against the
       selection after the restart fails the round to SEARCH, so VERIFY
       lasts two windows at most. The bound checker asserts it.
     - ``unit_sync`` ``hypothesis_alternating``, ``xcheck_sync`` (a second
       strong report in VERIFY), ``make acq-trials`` set ``wrong_hyp``
     - fixed: unit and cross-check pass (both fail on the old
       controller); 6 of 6 wrong-hypothesis starts framed, latest at
       symbol 5,754 (``make acq-trials``)
   * - AC-4
     - The budget omits the dwell transitions at the top rate (10 symbols),
       traceback depth 96 (64) and a 64-bit sync word (32), which leaves 46
       symbols of slack for a retry, and a 2,048-bit frame needs 7,384.
     - major
     - The budget counts the dwell transitions, 2T of traceback latency
       and S − 32 symbols for the sync pattern. The specification states
       the bound for frames up to 1,048 bits at every depth and pattern
       (1,112 bits at T = 64 and S = 32). A 320-symbol coarse dwell was
       tried and not adopted (36 of 40 threshold starts of pair
       {4/16,5/16}).
     - ``make acq-trials`` sets ``fail_first`` and ``fail_first_long``
       (T = 96, S = 64)
     - limit stated; ``fail_first_long`` 2, 3 and 4 of 4 framed and
       ``fail_first`` 3 of 4 per pair, as on the design before, the
       misses listed as known issues (``make acq-trials``)
   * - AC-5
     - At tentative depth 4 the acquisition PLL has 11.7 degrees of phase
       margin and about 13.6 dB of peaking, so its jitter at threshold
       reaches the pi/16 cell.
     - moderate
     - As AR-5.
     - ``make acq-trials`` sets ``depth1`` and ``depth4``
     - fixed at depth 4, depth 1 open, as AR-5
   * - AC-6
     - LOST restores the timing integrator but not the timing phase, and
       the timing loop is stopped in LOST, so about 1 to 3% of dropouts
       return beyond the pull-in.
     - moderate
     - LOST loads the timing integrator and NCO frequency kept from 256
       to 320 symbols before (AR-3). The timing phase is not restored
       and the timing loop stays stopped in LOST.
     - ``make acq-trials`` set ``relock``
     - not seen: 120 of 120 dropouts relocked, worst 1,897 symbols after
       the return (``make acq-trials``)
   * - AC-7
     - At the default FLL shift the loop moves the carrier by only about
       0.04% of the symbol rate over PLL and VERIFY for the two lower
       pairs, and its settle time counts from the start of PLL, not from
       each grid start.
     - minor
     - The FLL resets disabled. Runs with it on at shift 12 gave no
       gain.
     - ``make acq-trials`` sets ``threshold_fll_on`` and
       ``relock_fll_on``
     - held: 37, 40 and 40 of 40 with the FLL on against 38, 39 and 39
       off; relock 39, 40 and 40 of 40 on

A further fault was found by the top-level BER runs. In TRACK one
64-symbol resolver report past the switch margin by noise cleared the
trellis lock flag and dropped a good lock (pair {5/16,6/16} at 8.00 dB: one
loss in ``make ber-hw`` on seed 3, two in ``make ber-impair``). A strong
report that follows a firm one for the selection now keeps the flag in
TRACK (loops chapter, section 4.3). ``unit_sync`` case
``track_resolver_firm`` covers it, and both runs then showed no loss.

1.6 Review of the hold test
---------------------------

The loops chapter was reviewed again after the hold test in TRACK was
written into it and before the loop history was made five deep. The review
worked from the chapter and its measured figures. The findings are listed
below. Pair 1 is {5/16,6/16} and pair 2 is {9/16,10/16}.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 18 8

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - HT-1
     - The flag within 256 symbols is not sure in every trial at k = 7.
       The noise spans of the top-level runs spread 0.22 in r and those
       of the model 0.41 to 0.45, for no known reason. With 0.22 about
       1.6% (pair 1) and 0.8% (pair 2) of dropouts are flagged late, so 40
       of 40 relocks pass with a chance of 52 and 73%, and with the
       spread of the model about 10% are late.
     - serious
     - None yet. The AGC ramp inside the top-level dropouts is a
       candidate cause of the difference. A statistic free of the noise
       level (the count of ticks with a positive increment), a decision
       every 16 ticks and a level per pair were not tried.
     - ``make acq-trials`` set ``relock``
     - open: 40 of 40 per pair, loss flagged within 136, 200 and 217
       symbols, which cannot show a rate near 1%. Listed as
       ``sync:hold_late_flag``
   * - HT-2
     - LOST restored the loops from a history entry that could lie inside
       the noise of the dropout.
     - major
     - Five copies 64 ticks apart. After 256 or more ticks of TRACK the
       oldest was taken 256 to 320 ticks before its last tick (loops
       chapter, section 5.7).
     - ``unit_sync`` ``track_lost_track`` and ``track_hold_loss``,
       ``make acq-trials`` set ``relock``
     - fixed: unit cases pass, 40 of 40 per pair relocked, frame-synced
       data within 1,897, 1,440 and 1,384 symbols of the return
   * - HT-3
     - Good locks can be lost. The lowest span of the BER runs (0.61, a
       phase slip of pair 1) lies only 0.17 above the level, a normal fit
       to the observed minima gives many false losses per hour at 28.75
       Msym/s for pair 1, and 2 of 120 relock trials had a span below the
       level within 400 ticks of the entry to TRACK.
     - major
     - None yet. A false-loss target, longer BER runs and a loss only on
       two failing spans in a row (32 ticks later) were not tried.
     - ``make ber-hw`` seed 1
     - open: no loss in the seed-1 BER runs, 200,000 bits per point, far
       too short for a rate per hour. Listed as ``sync:hold_false_loss``
   * - HT-4
     - The test is blind for 192 ticks after every entry to TRACK. A
       verify window of 256 ticks still passes with up to 156, 169 and 182
       trailing noise ticks per pair, and the LOST verify window with up
       to 42, so a dropout starting there is flagged 348 to 374 symbols
       late.
     - major
     - With the hold test enabled a verify window also needs the sum of
       the increments less T over its last 64 ticks to be zero or more
       (loops chapter, section 5.6). The 64-tick LOST verify window is its
       own tail, so the change does not reach it.
     - ``unit_sync`` ``verify_hold_tail``, ``xcheck_sync``, ``make
       acq-trials`` sets ``relock`` and ``threshold``
     - partly fixed: the case and the cross-check pass and fail on the
       controller without the tail; relock 40, 40 and 40 of 40 (loss
       flagged within 136, 200 and 217 symbols) and threshold 37, 40 and
       40 of 40, as before. At the mean signal levels a tail still passes
       with about 53, 54 and 56 trailing noise ticks, so such a dropout
       is flagged near 250 symbols after its start, later when a noise
       span passes the level (estimate, not run). The LOST verify window
       is unchanged. Listed as ``sync:hold_blind_entry``
   * - HT-5
     - The LOST verify window can pass on noise, 0.9% of dropouts with the
       top-level spread and 15 to 19% with that of the model, and the
       history then refills with values walked on noise.
     - moderate
     - None yet.
     - none
     - open. Listed as ``sync:hold_lost_pass``
   * - HT-6
     - The chapter did not let a verifier predict the clock of a hold
       loss. The part boundary read two ways, the clock in which T is read
       and whether the test runs only when H completes were not given,
       nor the LOST entry, ``sync_ev_lost`` and restore clocks relative to
       the part-ending tick. The age of the restored copy was not derived.
     - moderate
     - Section 4.5 gives the boundary by the clock of ``srch_inc_valid``
       against that of the part-ending tick (s), the clocks of P, Q and k
       in T, a test in every clock of TRACK, LOST and ``sync_ev_lost`` in
       clock s + 4 and the restored integrator from s + 5. Section 5.7
       derives the 256 to 320 ticks of the oldest copy.
     - ``unit_sync`` ``track_hold_loss``
     - fixed: the case checks the boundary from both sides, LOST four
       clocks after the tick and LOST one clock after an enable. The
       clocks of P, Q and k in T are not tested, and the reference model
       takes them from the clock of the strobe, which the cross-check
       streams cannot tell apart because they write no register in TRACK
   * - HT-7
     - ``track_hold_loss`` lacked register writes in TRACK (ACQ_HOLD,
       ACQ_VERIFYn), an enable in TRACK, a collision with the part
       boundary and the restore after a hold loss.
     - minor
     - All five added to the case.
     - ``unit_sync``, ``unit_sync_rand``
     - fixed: both pass. A controller that drops the increment of the
       part-ending clock, or counts it in the part that ends, fails the
       case, so ``sync:hold_boundary`` left the known issues
   * - HT-8
     - "k = 7 lies between them" is false against noise maxima of 0.48
       and 0.59, the ACQ_HOLD row restated the rule, the level section
       named a script and a make target and read as history, one line
       passed the wrap width, and no status bit tells software whether a
       loss came from the hold test or a lock detector.
     - minor
     - Text corrected (loops chapter, sections 4.5 and 4.6), and the
       register row points to the chapter. No status bit was added.
     - none
     - fixed for the text. The status bit is open and listed as
       ``sync:hold_loss_source``

1.7 Review of the verify tail
-----------------------------

The loops chapter was reviewed again after the verify tail was added. The
review worked from the chapter alone, and its figures are normal
approximations, not runs. The findings are listed below. Pair 1 is
{5/16,6/16} and pair 2 is {9/16,10/16}.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 18 8

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - VT-1
     - A tail wholly in the noise still passes in about 12.5% of cases
       with the top-level figures (a 64-tick noise spread of 0.38 in
       units of P + Q) and 29% with those of the model. A dropout over the last 53 to 56 ticks of a window can therefore
       still enter TRACK, and the hold test then needs 192 ticks, which
       puts the first flag at 256 symbols or later. For a dropout that
       starts anywhere in a 128-tick window, the late-flag rate falls
       from 13 to 22% to 1.9 to 3.1% with the tail, and stays at 12 to
       15% with the spread of the model and a 256-tick window. The
       64-tick LOST window gains nothing.
     - major
     - None yet. Running the hold parts through the verify window and
       carrying them into TRACK, or a tail level near 0.88 (k about 14)
       checked against the signal dips, were proposed and not tried.
     - none
     - open: estimate, not run. Listed as ``sync:tail_noise_pass``
   * - VT-2
     - When TRACK is entered inside a dropout, all five history entries
       are filled at the entry with I and A already walked in the
       dropout, and a hold loss within 256 ticks restores exactly those.
     - moderate
     - None yet. A copy of I and A taken on tick N − 64 of the window and
       used for the fill was proposed.
     - none
     - open. Listed as ``sync:tail_entry_fill``
   * - VT-3
     - The rate at which the tail rejects good locks rests on no
       measurement in VERIFY or LOST windows, where the acquisition gear
       and the FLL run. From the dips of the BER runs the review
       estimates 5e-4 per window.
     - moderate
     - None yet. The 64-tick tail statistic is to be measured in the
       VERIFY and LOST windows of the acquisition and BER runs and added
       to the table of the hold level section.
     - none
     - open: estimate, not run. Listed as ``sync:tail_good_reject``
   * - VT-4
     - The clock from which six parts have ended was not given. A count
       that rose in clock s + 1 with H updated only in s + 3 would
       compare a five-part H in clocks s + 1 and s + 2.
     - moderate
     - The controller was read. The count of ended parts and H are
       updated in the same clock from the registered part end, so both
       change in clock s + 3 and no five-part H is compared. Section 4.5
       states it. The RTL was not changed.
     - ``unit_sync`` ``track_hold_loss``
     - fixed in the text. The case checks LOST exactly four clocks after
       the tick that ends the sixth part and passes
   * - VT-5
     - The clock in which ``reg_hold_enable`` is read for the tail, and
       whether the tail runs with the enable low, were not given.
     - minor
     - Section 5.6: the enable is read in the clock of the decision on
       the last tick, and the tail sum runs whatever the enable.
     - ``unit_sync`` ``verify_hold_tail``
     - fixed in the text. The case covers a window with the enable low
       throughout. An enable raised during a window is not tested
   * - VT-6
     - One ``srch_inc_valid`` clock at the VERIFY to TRACK boundary is
       claimed by neither the tail nor the first part, and the chapter
       gave neither boundary in those clocks.
     - minor
     - Section 5.6 gives the tail as the ``srch_inc_valid`` clocks s(N −
       64) to s(N) − 1 and the first part of TRACK from s(N) + 1, with
       the latency of 16 clocks from ``ssp_srch_valid`` to
       ``srch_inc_valid``. With ticks more than 16 clocks apart the tail
       holds ticks N − 64 to N − 1 and clock s(N) carries no increment.
     - ``unit_sync`` ``verify_hold_tail``
     - fixed in the text. The gap at clock s(N) is left in the RTL and
       is not tested. Listed as ``sync:tail_boundary_gap``
   * - VT-7
     - The clock of ``reg_verify_peak`` and ``reg_verify_res`` used by
       the window sums was not given, while T uses clock c − 2.
     - minor
     - Section 5.6: the window sums subtract the thresholds of the clock
       of ``srch_inc_valid``.
     - none
     - fixed in the text. No case writes a threshold during a window
   * - VT-8
     - Section 4.6 gave 52% for 0.985^40 = 0.546, and the 1.5% late flags
       per dropout from a spread of 0.22 were not derived, although one
       noise span alone passes 0.44 with 2.3%.
     - minor
     - Section 4.6 derives the figure. A late flag needs the first span
       wholly in the noise and the next one, which shares five parts,
       above the level. With independent normal parts and the noise
       means of the table this gives 1.6% (pair 1) and 0.8% (pair 2),
       against 3.2% and 1.7% for one span, so 40 of 40 relocks pass with
       52% and 73%. The spread of the model (0.41, pair 1) gives 10%.
       HT-1 and ``sync:hold_late_flag`` carry the new figures.
     - normal draws, 400,000 per case, not a run of the design
     - fixed
   * - VT-9
     - Section 5.7 gave a copy age of 256 to 319 ticks and the
       ``track_lost_track`` row 256 to 320. Section 4.5 said the tail
       covers the 64 ticks before the entry, which is untrue with the
       hold test disabled or a window of 64 ticks or fewer.
     - minor
     - Section 5.7 gives 256 to 320 ticks, 320 when TRACK is left in the
       clock of the decision on a 64th tick, in which no copy is taken.
       HT-2 and HT-6 were corrected to match. Section 4.5 now limits the
       tail to an enabled test and windows over 64 ticks. No other claim
       that the LOST windows are covered at the reset length was found
       in the chapter, this table or the known issues.
     - ``unit_sync`` ``track_lost_track``
     - fixed in the text
   * - VT-10
     - The tail sum had no stated width.
     - minor
     - Section 5.6: 29 bits, 128 increments without wrapping.
     - none
     - fixed in the text
   * - VT-11
     - The chapter did not say whether the first tick after a hypothesis
       switch is tick 1, no case combined a switch with the tail, the
       ``verify_hold_tail`` row named no ``srch_inc_valid`` clocks, and
       the sentence on the clocks of the hold loss did not parse.
     - minor
     - Section 5.6: the sums are cleared in the clock of the switch, a
       tick decided in it is not counted and the next tick is tick 1.
       The case ``verify_tail_switch`` was added, the
       ``verify_hold_tail`` row gives the clocks of its two boundary
       increments, and the sentence in section 4.5 was rewritten.
     - ``unit_sync``, ``unit_sync_rand``, ``xcheck_sync``
     - fixed: all three pass. The case checks the pass and the length of
       the restarted window only. A temporary probe, not kept, read the
       tail sum at −73,625 in the last symbol before the switch. A
       controller that kept the old tail across the switch would still
       pass, because the restart on tick N − 64 overwrites it

1.8 Review of the payload timing gate
-------------------------------------

The frame sync chapter was reviewed after frames were first held back until
the payload had fixed the symbol timing. That gate set a flag once a frame
held 16 varying bits in its payload span and kept it until SEARCH, a
restart or a loss of lock. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 18 8

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - PT-1
     - Sixteen varying bits do not show that the timing is fixed. A 0x99
       payload with one 0x6969 word per frame has exactly 16 varying bits
       and set the flag while 504 of 512 symbols alternate, so its frames
       could be delivered with the timing a quarter symbol late.
     - serious
     - The payload passes when at least a quarter of at least 128
       counted bits vary (frame sync chapter, section 5.3). One 16-bit
       word makes at most 20 bits vary, which fails in every frame with
       a span over 80 bits. A timing measure from the detector was not
       tried.
     - ``unit_fs`` ``case_vary_fraction``, model ``fs_payload_timing``,
       ``fs_vary_rule_binomial`` and ``fs_vary_rule_errors``,
       ``accept_cold_fill_word``
     - fixed: all pass. ``accept_cold_fill_word`` reaches no frame LOCK at
       seed 1, so the top level does not reach the judgement on this
       payload (``fs:fill_word_cold``). A period-four payload always has
       a quarter or more of its bits varying and still passes, listed as
       ``fs:period4_slope``
   * - PT-2
     - The flag was sticky. Bit errors at a BER of 1e-2 set it in 71% of
       default frames of a 0x99 payload and it stayed set on a clean
       link, and random data followed by a periodic payload kept delivery
       while the timing loop had 2% of its slope.
     - serious
     - The payload is judged at the end of every frame (or group of
       frames holding 128 counted bits), and a failed judgement clears
       the flag, also in LOCK. A payload that turns periodic is held back
       from its second frame on.
     - ``unit_fs`` ``case_turns_periodic``, ``accept_patterns``,
       ``accept_patterns_dc``, ``accept_patterns_line``
     - fixed. ``unit_fs`` passes. The pattern rows were changed to expect
       the period-two payloads held back with STATUS.FRM_HELD set and LOCK
       kept, which they are, with every byte right. Each row then counts
       37 right fill frames against the 38 it asks for, because the first
       fill frame follows a periodic one, and is listed under its own name
   * - PT-3
     - Random payloads in short frames were not delivered within the
       bound (a 64-bit pattern in 128-bit frames never, a 32-bit pattern
       in 112-bit frames almost never), while STATUS showed frame LOCK.
     - moderate
     - The guard next to each sync pattern is 16 bits instead of 32, the
       counts are summed over frames until 128 bits, and STATUS.FRM_HELD
       shows LOCK or FLYWHEEL with frames held back. The smallest frame
       that delivers within the bound is the first multiple of 8 from
       L + 40 (interface specification, section Data patterns).
     - ``unit_fs`` ``case_short_frames``, ``unit_reg``, model
       ``fs_vary_rule_errors``
     - fixed: all pass. Frames of L + 33 to L + 39 bits still deliver
       later than the bound (``fs:short_frames``)
   * - PT-4
     - Payloads of period two symbols lose delivery after any commit or
       dropout, against the relock of use case 4.
     - moderate
     - None. A data-aided timing update on the sync pattern was proposed
       and not tried. Period-two payloads are never delivered after a
       cold start or a relock, a limit of the specification (section Data
       patterns).
     - ``accept_cold_alt``, ``accept_cold_zero``, ``accept_patterns``
     - open: a limit of the specification, listed as ``fs:period2_relock``

1.9 Review of the timing error limit
------------------------------------

The loops chapter was reviewed after the tracking limit of the timing error
was added. The review used its own model of the early and late correlators
with ideal decisions, so its figures are estimates. Pair 1 is {5/16,6/16}
and pair 2 is {9/16,10/16}. The findings are listed below.

The limit was later withdrawn. With it, two of the 40 dropout trials of
pair {5/16,6/16} in ``make acq-trials`` failed (seed 11 flagged the loss
509 symbols into the dropout and did not relock within 3,000 symbols),
against 40 of 40 without it, so the fixes
and statuses in the table describe the withdrawn design. The traced
cause stays listed as a known issue (``sync:ted_carrier_coupling``).

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 18 8

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - TL-1
     - PLL and VERIFY run at the Eb/N0 of TRACK with the acquisition
       pair and the full range. A 5-symbol burst at d = 25,000 in VERIFY
       moves the instant 0.156 symbol, more than the 0.14 symbol that
       dropped the lock in TRACK.
     - moderate
     - None. The acquisition pair keeps the full range and no gate, so
       the pull-in and the acquisition trials stay those of the design
       before the limit, which were not rerun with a limit.
     - none
     - open. Listed as ``sync:tloop_acq_burst``
   * - TL-2
     - The limit slows a wrong push but does not bound it. With d held
       at 8,192 or more for 35 symbols in TRACK the instant moves 0.146
       symbol.
     - moderate
     - None built. A gate that gave a zero error in TRACK for a strobe
       whose carrier value Re(Y_on) − \|Im(Y_on)\| was below 8192 was
       tried. Over the burst that dropped the lock of pair 1 it dropped
       the strobes that carried three quarters of the push, but it also
       dropped 9.8% of the strobes of pair 2 in normal tracking, and the
       loss of pair 2 rose to 0.41 and 0.48 dB on seeds 2 and 3.
     - ``make ber-hw`` seeds 1 to 3 with the gate
     - open. Listed as ``sync:ted_carrier_coupling``
   * - TL-3
     - The mean bound and the clip figures held for pair 1 only. Pair 2
       has about 2.3 times the detector slope, so E = 8192 clips its
       mean beyond 0.39 sample and lowers its slope by far more than 12%.
     - minor
     - The chapter gives the spread of d and the clipped share per
       pair. One E is kept for all pairs, and pair 2 keeps about 72% of
       its detector slope. A limit per index pair near 0.9 K_e was not
       built.
     - symbol traces of the BER test, seed 1
     - partly fixed
   * - TL-4
     - No test covered the limit. E held at 32767 in TRACK, or chosen
       one clock late at a gear change, passed every case.
     - minor
     - A unit case drives d = ±32,767 and ±32,768 in VERIFY and ±8,192,
       ±8,193 and 25,000 in TRACK. On copies of the unit it fails with E
       held at 32767 and with the tracking flag held low. A strobe in
       the clock of each gear change is not yet driven.
     - ``unit_sync``
     - partly fixed. Listed as ``sync:tloop_gear_edge``

1.10 Review of the clipped-run detector
---------------------------------------

The input chapter was reviewed after the clipped-run detector was added.
The review worked from section 4.3 of the chapter alone, and its figures
come from its own model of the rules, not from runs of the design. The
findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 18 8

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - CR-1
     - A run was started by I or Q at full scale. Band-limited clipped
       signal at high input rates keeps one rail at full scale for many
       samples, so 6.1% of samples were blanked at 40 samples per symbol
       and 12 dB (pair {4/16,5/16}, 10% clipped), with impulse events
       several times per frame. At 30 dB and 5 samples per symbol the
       signal's own peaks started 16 runs besides the burst's in
       ``top_e2e_impair`` at a length of 6 and 4 at 8.
     - serious
     - A run is started only by samples with both I and Q at full scale,
       and either rail continues a run that is blanking. A
       constant-envelope signal reaches both rails only when overdriven
       by more than 3 dB. IN_CLIP resets to a length of 3, so a 20 dB
       burst (both rails in about 79% of its samples) is blanked from
       about its fifth sample (section 4.3 gives the reasons).
     - ``unit_in``, ``unit_in_w12``, ``unit_in_w14``,
       ``top_e2e_impair``, ``make ber-impair``
     - fixed. The unit cases pass. ``top_e2e_impair`` passes with
       CNT_IMPULSE at 2, the burst's run and one more. ``make ber-impair``
       reads 1.95, 2.22 and 2.19 times the clean BER with no loss of
       lock. ``make ber-impair-mid`` reads 1.37, 3.24 and 1.27 times, with
       one loss of lock on pair {5/16,6/16} (``ber-impair:mid:pair1``).
       ``make ber-impair-long`` was not run again. Band-limited noise at
       20 and 40 samples per symbol is not in the tests
   * - CR-2
     - From 3 dB over full scale the count stayed at 255 and every
       lockout end restarted a run, so 64 of every 1,089 samples were
       blanked and the BER was near 3%.
     - serious
     - A run starts only in the sample where the count first reaches N,
       so an input held on both rails gives one run and one level step.
     - ``unit_in`` held-rail cases, checker ``a_clip_start_first``
     - fixed. Both rails held for 3,267 samples give one event and 64
       blanked samples at every width. A signal overdriven by well over
       3 dB still gives short runs near odd multiples of π/4 of its phase
       (``in:probe:overdrive_runs``)
   * - CR-3
     - The default 16-bit build compared with 0x7FFF, so the rail of a
       left-justified 14-bit converter (0x7FFC) or 12-bit converter
       (0x7FF0) was never seen.
     - moderate
     - A half is at full scale when v ≥ 0x7FF0 or v ≤ −0x7FF0 at every
       sample width.
     - ``unit_in`` full-scale and 14-bit top code cases
     - fixed. The cases pass at 16 and 14 bits, and one code short of
       0x7FF0 starts no run at every width
   * - CR-4
     - A gap of exactly H samples kept the run, while the chapter said
       shorter than H.
     - minor
     - The chapter now says a gap of at most H keeps the run. The RTL was
       not changed.
     - ``unit_in`` gap cases
     - fixed in the text. Gaps of H and H + 1 are checked, the second
       with one rail and with both rails after it

1.11 Review of the delivery rule
--------------------------------

The frame sync chapter was reviewed after frames were delivered for every
payload once a lock is released, FRAME_LEN and SYNC_CFG writes were
refused under the frame length rule, and the FIFO was made to take a byte
in the clock of a flushed last byte. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 18 8

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - FD-1
     - A released lock at 30 dB Eb/N0 followed by a long constant or
       alternating stretch delivers every frame, although the same
       section said that the timing drifts under such payloads, and a
       quarter symbol of drift leaves each sync pattern with 2 bit errors
       that pass the check while the bytes next to it are wrong. No bound
       on the drift over a stretch was given, and the two chapters gave
       different statements of the detector slope.
     - major
     - Delivery in a released lock is kept, because a demodulator in lock
       must deliver idle and fill payloads. The interface specification
       now says that a cold start can settle with the timing off and that
       a released link relies on the timing loop coasting on its
       integrator (timing loop chapter). The slope is stated in one place
       (section Data patterns) and the frame sync chapter refers to it. A
       bound on the drift under a Doppler ramp over a long stretch was not
       derived, and no test runs a ramp through a periodic stretch.
     - ``accept_patterns``, ``accept_patterns_dc``,
       ``accept_patterns_line``, ``accept_patterns_ramp``,
       ``accept_patterns_ramp_down``, ``unit_fs``
     - open. At seed 1 each periodic payload delivers 39 right frames in
       20,000 symbols at offsets of 1%, zero and Rs/64 with 100 ppm and no
       byte error. The new rows ``accept_patterns_ramp`` and
       ``accept_patterns_ramp_down`` add a ramp of ±1e-7 Rs per symbol
       per symbol and fail: frame lock is lost 1,602 symbols into the
       constant payload, after 3 wrong frames were delivered. With the
       coasting timing loop applied to a copy of the tree, both ramp rows
       delivered every frame right. With the referenced timing error and
       its information gate merged, both ramp rows and the pattern rows at
       +100 and -100 ppm pass at seed 1 (``make test``). The drift over a
       long stretch is still not bounded (``fs:periodic_drift``)
   * - FD-2
     - The longest wait to the first delivered frame (L = 64, F = 104)
       was given as 17F bits (884 symbols), which assumes that the search
       starts on a pattern start. One bit later the first delivered frame
       is accepted at bit 1,830 and ends at bit 1,870. "Waits longest"
       held only for the wait added by the release.
     - moderate
     - Both chapters give 17F + L − 1 = 1,831 bits to the acceptance and
       18F − 1 = 1,871 bits (936 symbols) to the end of the first
       delivered frame for any start phase, and say that F = 104, L = 64
       is where the release adds most (14 frames with the default
       checks).
     - ``unit_fs`` ``case_short_frames``
     - fixed in the text. The unit case starts the search 6 bits ahead
       of a pattern and checks that the first packet is frame 16
   * - FD-3
     - The new rows of the held-byte table and the sentence of the packing
       section describe a first byte in the clock after a last byte, which
       the frame state machine never produces, because a frame starts at
       least L bits after the last bit of the frame before.
     - minor
     - The packing section now says that the case does not arise from
       frame sync and that the FIFO handles it so that its proof does not
       rest on the frame spacing. The rows stay, because they define the
       FIFO's behaviour that the output FIFO proof covers. No cover point
       was added.
     - formal ``fs_fifo``, checker ``a_flush_takes_next``
     - fixed. ``fs_fifo`` proves by induction without the spacing
       premise. The same proof on a copy with the previous FIFO fails in
       its base case at step 2 (a byte neither held nor counted). The
       three arms of the flush clock are never reached in simulation, so
       ``make coverage`` counts them as missed branches of ``pcpm_fs``
   * - FD-4
     - The register table cells judged the written sync length and frame
       length, while the text below judged the clamped values, so a
       SYNC_CFG length of 127 with a 104-bit frame, or a 100-bit frame
       with a 60-bit pattern, got different answers.
     - minor
     - The cells refer to the frame length rule, stated once on the values
       as they take effect, and the register chapter says the same.
     - ``unit_reg`` ``case_frame_rule``
     - fixed. The case covers a length above 64 acting as 64 with a
       104-bit frame (taken) and 103 acting as 96 with a 64-bit pattern
       (refused)

1.12 Review of the referenced timing error
------------------------------------------

The loops chapter was reviewed after the timing error was referenced to a
running mean of the on-time correlations and gated by the information of
the decided symbols. The review worked from the chapter and its own loop
model, not from runs of the design. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 18 8

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - TR-1
     - The chapter gave one detector slope and one set of gains and
       margins, while the slope of the detector grows about 4.3 times from
       pair {4/16,5/16} to pair {9/16,10/16}. At one error scale the
       acquisition shifts would leave pair {9/16,10/16} with little or no
       phase margin at depth 4.
     - major
     - The error scale is 2^−14, 2^−15 and 2^−16 for the three pairs,
       selected by the committed index pair, so K_e lies between 4,240
       and 8,410 for every pair at its threshold and at 30 dB. The chapter
       lists K_e, the gains and the phase margins per pair (55 to 69
       degrees at depth 4), from a loop model in ``make analysis``.
     - ``unit_sync`` (``timing_info_gate`` at pair {9/16,10/16},
       ``timing_loop_sign_and_limits`` at {5/16,6/16}), ``sync_tloop``
       proof, ``make analysis``
     - fixed
   * - TR-2
     - The drift through a gated stretch was given without a figure. A
       PI loop model gives a rate jitter of I of 3.1e−4 samples per symbol
       for pair {4/16,5/16} at its threshold, so a periodic payload with
       the default frame spreads the instant to 0.30 samples rms against
       0.09 on random data.
     - moderate
     - The chapter gives the rate jitter, the rms and largest instant
       error per pair on random data and on a constant payload (section
       3.5). No top-level run at the threshold Eb/N0 with a long periodic
       payload was made.
     - ``make analysis`` (linear loop model only)
     - open. Listed as ``sync:coast_threshold``
   * - TR-3
     - R named both the complex reference and the run count of the gate.
     - minor
     - The run count is N_run in the chapter.
     - none
     - fixed

1.13 Review of the blank flag
-----------------------------

The chapters of the blank flag were reviewed before its RTL landed: the
input conditioner's output, the resampler's flag rules, the NCO latency,
the matched filter marks, the branch-metric and search marks, the mark
table of the trellis lock and the skip rules of the loops and the quality
monitor. The review worked from the chapters alone. The findings are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 18 8

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - BF-1
     - The timing loop keeps its proportional term p between strobes as a
       step rate. With the strobe of a marked symbol dropped, a marked run
       repeated the p of the last unmarked symbol on every sample, which
       could move the sampling instant by 0.4 sample in TRACK and several
       samples in VERIFY after one large error ahead of a burst.
     - major
     - A marked symbol reaches the timing loop with its strobe and with
       Re(Y_e) and Re(Y_l) forced to zero, so e = 0 clears p and leaves I.
       With the referenced timing error merged, whose product also takes
       the imaginary parts, the mark itself is carried into the timing
       detector instead and gives the strobe e = 0, as the reference model
       does (loops chapter, section 3.1). The timing lock detector skips the value through a two-clock mark
       pipe in ``pcpm_sync`` (loops chapter, section 4.7). The marks were
       not extended over the unblanked head of a clipped burst, because
       after the fix that head reaches the loops through one or two
       symbols only.
     - ``unit_sync`` case ``blank_hold``, checker
       ``a_sync_tim_mark_step``, ``make ber-impair``
     - fixed. Before the fix ``make ber-impair`` lost lock on pair
       {5/16,6/16} seed 2 (timing integrator stepped by about 450,000 at a
       burst). After it that run holds lock, and the pairs read 2.05, 1.93
       and 1.89 times the clean BER, with the one loss of pair
       {5/16,6/16} seed 1 that its clean run shows too
   * - BF-2
     - The chapter bounded the marks of one blanking run for the
       half-band in bypass only (67 outputs, 18 symbols). Filter mode at
       4 samples per symbol flags 81 outputs and up to 22 decided results.
       Only a run that reaches RMAX is followed by the lockout, so runs
       ended by the hold can follow each other and mark a whole span.
     - minor
     - The chapter gives both modes and says that a span can pass on
       marked symbols alone when bursts repeat.
     - none, by reasoning
     - fixed in the text. The weakness stays listed
       (``blank:repeated_runs``)

The loop history's mean of the timing integrator (loops chapter, section
4.8), added later to restore the dropout relock of the acquisition trials,
was not part of this review and has not been reviewed.

1.14 Review of the trellis metric width
---------------------------------------

The trellis chapter was reviewed after the path metrics were widened to 22
bits, so that the compare stays exact over symbols lost before the trellis,
together with the interface sentence on a CAP_DATA read right after the
chip reset. The review worked from the documents alone. Its findings are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 18 8

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - VP-1
     - Section 5.1 said that the trellis applies the index of the lost
       symbol's neighbours twice. The step into a symbol takes the index of
       the symbol before it, so it is the lost symbol's index that repeats.
       A checker written from that sentence would count even steps on the
       wrong losses.
     - minor
     - The chapter now says that the step into the lost symbol's successor
       takes the lost symbol's index, which the step into its predecessor
       took already. The checker counts the runs from the label step of
       each column, which the unit produces, so it was right before.
     - every simulation holding ``pcpm_vit`` (``a_spread_a``,
       ``a_spread_b``, ``a_even_run``)
     - fixed in the text
   * - VP-2
     - The outcome of a CAP_DATA read whose setup phase falls in the chip
       reset was not stated.
     - minor
     - The interface specification now states it: the read completes in
       the first clock after the release edge with ``pslverr``, zero data
       and CAP_ADDR unchanged. The register testbench checks CAP_ADDR after
       that read as well.
     - ``unit_reg_cap_reset``
     - fixed. The case passes

1.15 Review of the loss statistic and TRACK entry
-------------------------------------------------

The loops chapter (sections 4.5 to 5.7), the carrier NCO chapter (section
5.1) and the acquisition chapter (sections 2, 6, 9 and 10.3) were reviewed
after the hold test was replaced by the clipped loss statistic and the
frequency check and the gear steps were added. The review recomputed the
rates, widths and budgets from the chapters alone. The findings are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 18 8

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - LS-1
     - The rates of the chapter rest on the reset level k = 11, while the
       interface still reset ACQ_HOLD to k = 7, at which one noise span
       lies above the level in 0.8 to 2.3% of dropouts.
     - major
     - ACQ_HOLD resets to 0x0000_010B in the register header, the
       software header and the interface, whose row now names the loss
       statistic.
     - ``make regs``
     - fixed
   * - LS-2
     - The restart of VERIFY for the frequency check adds a window that
       the budget did not count. A retry with a restart reaches 6,114
       symbols at T = 64, S = 32 and F = 1,024, and a second drifting
       window also failed the round, adding retries.
     - major
     - The budget of the acquisition chapter and the interface count the
       restart and give the largest frame with it (880 bits at every
       depth and sync length, 944 at T = 64 and S = 32). A window that
       passes after a restart now enters TRACK whatever the check, so the
       check never fails a round.
     - ``unit_sync`` case ``verify_drift``, threshold set of ``make
       acq-trials``
     - fixed in the text and the design. The reset frame of 1,024 bits
       with a retry and a restart still passes 6,000 symbols by up to 210
       symbols, and the share of rounds that restart is in the
       acquisition chapter, section 10.3
   * - LS-3
     - The false rate of a good lock is 3 to 6 per hour for pair
       {4/16,5/16} at 28.75 Msym/s by the normal law, and the model's
       measured tail (1 good-lock span in 36,000) would give about 9e4
       per hour, about one false LOST in a 100,000-symbol BER point.
     - major
     - None yet. Requiring two negative spans in a row was weighed, but
       neighbouring spans share five of six parts, so the normal rate
       falls by much less than its square, and the dips seen in the model
       lasted up to nine part ends, so they would still flag. A top-level
       measurement over 10^7 symbols of good lock per pair was not run.
     - ``make analysis`` (hold analysis), ``make ber-hw``
     - open, listed as ``sync:hold_false_loss``. The 18 BER runs
       (about 600,000 symbols of TRACK per pair) lost lock in none
   * - LS-4
     - The gear pair was said to follow the acquisition pair without the
       depth rule, and one step of each shift divides the damping by √2,
       down to about 0.28 and 23 to 27 degrees of margin at (6, 13) from
       the reset pair (2, 9), right at the entry to TRACK.
     - moderate
     - The NCO chapter states that the gear pair starts from the pair as
       applied, with the depth rule, which the RTL already did. ki now
       steps by two for each step of kp, which keeps the damping, and
       both reach the tracking pair after 256 updates. The threshold set
       framed the same counts with either step pattern.
     - ``unit_nco`` cases ``pll_shifts_by_depth`` and ``pll_gear_steps``,
       proof ``nco_freq``, threshold set of ``make acq-trials``
     - fixed. The margin of each step is not given in the chapter, listed
       as ``nco:gear_damping``
   * - LS-5
     - Case ``verify_drift`` claimed a pass at 4,000 LSB per tick, which
       fails the check in a 256-tick window.
     - moderate
     - The case runs with the testbench window of 64 ticks, which the
       chapter now states.
     - ``unit_sync`` case ``verify_drift``
     - fixed in the text
   * - LS-6
     - Case ``track_loss_clip`` holds only for some thresholds and named
       none.
     - minor
     - The chapter names the testbench thresholds (P = 320, Q = 384,
       k = 7).
     - ``unit_sync`` case ``track_loss_clip``
     - fixed in the text

1.16 Review of the timing integrator mean
-----------------------------------------

The section of the loops chapter that lets the loop history take a
64-tick mean of the timing integrator (section 4.8) was reviewed after its
RTL had been written on its own branch and before it was merged, from the
requirements and the chapters alone. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 18 8

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - TM-1
     - The width of d = 2^6·I − M was not given. With TIM_ACQ ki = 9, I at
       −2^25 and e = +32,767 on every symbol, a 32-bit d wraps after 45
       ticks and the mean reads the opposite limit for about 1,000 ticks.
     - minor
     - The design forms d in 33 bits, which cannot wrap, and the chapter
       now states the width.
     - ``unit_sync``; no case drives I from one limit to the other
     - fixed in the text
   * - TM-2
     - The loops chapter (section 5.7) and the acquisition chapter
       (section 2) still said that the history copies I itself, and the
       relock counts of the five-deep history disagreed between sections.
     - minor
     - Both chapters now say that the history takes the mean, and section
       5.7 gives both counts with the design they were measured on.
     - relock set of ``make acq-trials``
     - fixed in the text
   * - TM-3
     - No test covers a load or clear in the clock after a tick, whose
       rule drops that tick's update. A design that lets the update win
       keeps a walked mean, which a second loss within 256 ticks would
       restore.
     - minor
     - A ``unit_sync`` case drives a restart and, later, the hold enable
       on a failing span in the clock of a tick, so that the clear and the
       load fall in the clock after it. M must read 0 and 2^6 times the
       oldest copy. A copy of the design in which the update wins fails
       both checks.
     - ``unit_sync`` case ``mean_tick_clear_and_load``
     - fixed

1.17 Review of the timing shifts in FINE
----------------------------------------

The loops chapter (sections 3.3 and 3.4), the acquisition chapter (sections
2 and 10.2) and the TIM_TRK row of the interface specification were
reviewed with the timing loop taking the tracking shifts in FINE, from the
requirements and the chapters alone, before its RTL was merged. The
findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 18 8

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - FC-1
     - The change rested on first-round locks of the model, whose gains of
       9, 7 and 2 rounds of 240 per pair lie within about one standard
       deviation, and the top-level figures of the acquisition chapter
       were of the acquisition shifts in FINE.
     - medium
     - The threshold set was run at the top level with the tracking shifts
       in FINE and framed 36, 38 and 40 of 40, losing seeds 14 and 20 of
       pair {4/16,5/16}. The RTL change was withdrawn, and the loops
       chapter keeps the acquisition shifts in FINE and gives the model
       and top-level figures of the comparison. The three model settings
       ran on the same seeds, but the paired counts were not taken.
     - ``make acq-trials`` (threshold, fail_first, depth1, depth4 and
       edge sets) on the copy with the tracking shifts and on the design
     - change withdrawn
   * - FC-2
     - With the tracking shifts in FINE the pull-in of FINE would depend on
       TIM_TRK and on the fine dwell, which the text fixed at their reset
       values.
     - low
     - No longer applies, because FINE keeps the acquisition shifts. The
       step limit of an eighth of a sample per symbol, which the review
       took for a quarter, comes from the 26-bit saturation of the
       correction, and the chapter now says so.
     - none
     - closed by the withdrawal
   * - FC-3
     - The loops chapter gave 38, 39 and 40 of 40 threshold cold starts
       for the design, and the table of the acquisition chapter 37, 40
       and 39, both said to be of the design as it stands.
     - low
     - The table of the acquisition chapter now gives the threshold set
       run again on the design (38, 39 and 40, with the missed seeds), and
       the loops chapter points to it.
     - threshold set of ``make acq-trials``
     - fixed in the text

1.18 Review of the payload step test
------------------------------------

The delivery release of the frame sync chapter (section 5.3) and the
section Data patterns of the interface specification were reviewed after
the payload judgement was given its step test, from the requirements and
those chapters alone. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 18 8

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - FL-1
     - The first counted bits (P = L+16 to L+19) were compared with bits
       inside the 16-bit guard. With F = 104 and L = 64, a constant
       payload whose last guard symbol decodes as 3 at a late timing
       passes both tests after 16 frames, and wrong guard bytes are then
       delivered.
     - medium
     - The span now runs from P = L+20 to F-13, so no counted bit or its
       reference lies in the first 15 bits after a pattern or the last 12
       before the next. The span length and every wait stay as they were.
       The model analysis places the errors of late timings that pass the
       sync check within 6 bits after and 4 bits before a pattern, and
       fails beyond 15 and 12.
     - ``unit_fs``, model self-test, ``make analysis``
     - fixed
   * - FL-2
     - Periodic payloads of period up to four step in none or half of
       their symbols, so the slope analysis never saw a released payload
       near the threshold of an eighth. 22,384 16-bit fill words pass
       with an eighth or a quarter stepping, and their slope was not
       known.
     - medium
     - First a sample of 150 words, then every word (FL-5). The interface
       specification names payloads of period eight or more as not
       specified for acquisition. The threshold is kept.
     - ``make analysis``
     - fixed (FL-5)
   * - FL-3
     - The random-data bound of 4e-5 assumed that a bit cut by the span
       edge never steps, and with that assumption a span that starts on
       the lower bit of a symbol fails up to 6.1e-4.
     - low
     - The design counts a cut bit when its symbol steps, as the chapter
       now says. The model self-test sums the chains exactly over every
       span of 8 to 300 bits and both alignments, worst 1.9e-5 at s =
       130, and the chapter and interface give 2e-5.
     - model self-test (``fs_step_rule_bounds``)
     - fixed
   * - FL-4
     - The fill bytes 0x40, 0x10, 0x15 and 0xBF are free of steps only
       when each byte lies on four whole symbols. With frame bit 0 on a
       lower bit, 0x40 reads as (+1, -3, -3, -3), which steps and is
       released.
     - low
     - The interface specification names the payloads by their symbols
       and gives the byte with its alignment.
     - none needed
     - fixed in the text
   * - FL-5
     - The sample of 150 words did not bound the weakest released word,
       and the 18.4% it found was under the quarter of the slope that the
       analysis required of released payloads of period four. A word near
       5% would have been released at a cold start.
     - medium
     - The analysis takes all 22,384 words under both alignments. The
       weakest gives 13.6% of the slope (the same payload for every pair,
       0x5108 under the default map), none under 10%, and the analysis
       fails under 13%. Two cold-start rows run that word under both
       alignments at 30 dB and deliver no wrong byte on seeds 1 to 5.
       Payloads of period three and six, added to the analysis after the
       review, give at least 16.7%.
     - ``accept_cold_word5108_idx2``, ``accept_cold_word1442_idx2``,
       ``make analysis``
     - fixed
   * - FL-6
     - A cold start on the fill 0x02 with pair {4/16,5/16} at Rs/64 is
       released, the timing then cycles, and at one seed of five two
       frames accepted in FLYWHEEL are delivered with wrong sync bytes,
       against the rule of the interface specification on wrong bytes at
       30 dB. The review proposed to clear the release on every missed
       check in LOCK or FLYWHEEL.
     - high
     - None yet. Clearing the release on a miss would stop a released
       lock from delivering the frames of FLYWHEEL and would judge the
       payload again after the entry to LOCK, which the requirements on
       the delivery release rule out, so it was not made. The cause lies
       in the timing loop on this payload (a cycle of four frames between
       0.08 symbol early and late, also on a passing seed), whose fix
       needs a change of the loop with its own review. The interface rule
       is kept and the case is listed as a known issue.
     - ``accept_cold_fill02_idx0_seed2``
     - open

1.19 Review of the carrier PLL gear steps
-----------------------------------------

The gear steps of the carrier NCO chapter (sections 5.1 and 6.1) and the
sentence of the loops chapter (section 5.7) that follows them were
reviewed in three rounds from the requirements and the chapters alone,
first with ki stepping by one on the first two steps and by two after,
then with the first step moved to the first update in TRACK, and last
after the fix of GR-1. The first round found no fault. It noted that the model trial was run at the reset dwells of the
coarse and fine search only, which is listed in ``dv/known_issues.txt``
under ``model:acq_threshold``. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 18 8

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - GR-1
     - The first step at update 0 was chosen on differences of one or two
       trials per set, inside the spread of a set of 40, while the model
       trial of 200 seeds pointed the other way, and the design misses the
       cold start at 0.5 Msym/s and one more cold start at depth 1.
     - medium
     - The chapter gives the paired count between update 0 and update 63
       over the model seeds (5 against 6, no separation) and states that
       the threshold and relock sets decided, whose targets pass at update
       0 and were missed at update 63. The two shortfalls are listed with
       their causes as ``acq:low_rate:pair0`` and ``acq:depth1:pair0``.
     - model trial of ``make analysis``, ``make acq-trials``
     - fixed in the text, shortfalls listed. The third round closed it
       and noted that the sets which decided use the fixed seeds of the
       acceptance, listed under ``nco:gear_damping``

1.20 Review of the loss level and rates
---------------------------------------

The sections of the loops chapter that set the clip and the level of the
loss statistic from measured increment laws (sections 4.5 and 4.6) were
reviewed from the requirements and the chapter alone, at the first choice
of a clip of 4.5·(P + Q) with k = 11. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 18 8

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - LR-1
     - The false-loss rate of the chosen clip rested on the model alone,
       while at the clip of 4 the top level computed up to 1.6 times the
       model's rate. Scaled the same way, the clip of 4.5 with k = 11
       would give about 0.22 per hour at the top level, 75% above the goal.
     - major
     - The top level was measured at both settings (``make hold-hw``). The
       clip of 4.5 with k = 11 gave 0.086 to 0.223 per hour for pair
       {4/16,5/16}, and the clip of 4 with k = 10 gave 0.042 to 0.110 per
       hour with late rates of at most 7.5e-4. The clip stays at 4 and the
       reset level is 10. Its model late rate of 1.04e-3 on one seed is
       listed as a known issue.
     - ``make hold-hw``, ``make analysis``
     - fixed
   * - LR-2
     - The ``track_loss_clip`` case passed with the old clip as well, so it
       checked that a clip exists and not its value.
     - minor
     - Two stages pin L at 2,816 for the unit thresholds: an increment of
       3,000 with the others 85 below the level must go to LOST, and one of
       2,800 with the others 77 below must stay. Copies of the design with a
       clip of 4.5 and 3.5 times P + Q each fail the case.
     - ``unit_sync`` case ``track_loss_clip``
     - fixed
   * - LR-3
     - The widths of a part and of H were not given, and a clip of 4.5
       would need 29 bits for H at the largest thresholds.
     - minor
     - Section 4.5 gives 32 bits for a part and 35 for H. With the clip
       of 4, H reaches 124,254,336 at the largest thresholds.
     - reading of the design
     - fixed in the text
   * - LR-4
     - The tail figure of section 5.6 was taken from the normal law of the
       old noise spreads and no longer followed from section 4.6.
     - minor
     - Section 5.6 now gives 1.6 to 4.8% from the law of two independent
       noise parts at the reset level, which keeps the anti-correlation of
       the noise increments inside each part.
     - ``make analysis`` (part law)
     - fixed in the text
   * - LR-5
     - The reset value of ACQ_HOLD (0x0000_010A) changed only in the
       documents. Headers holding 0x0000_010B would reset the block to
       k = 11.
     - major
     - The register header, the software header, the register testbench
       and the unit model reset the level to 10 in the same change as the
       RTL.
     - ``unit_reg``, ``make model``
     - fixed
   * - LR-6
     - The interface rounded the late rate of pair {4/16,5/16} (1.04e-3 on
       one model seed) onto its goal and did not state the goal.
     - minor
     - The interface gives 1.04e-3, states both goals and says that this
       pair misses the late goal by 4% on one model seed.
     - none
     - fixed in the text

1.21 Review of the lock hold on gated stretches
-----------------------------------------------

The sync chapter (sections 3.2, 4.2 and 4.3) was reviewed with the lock
detectors and the resolver reports held while the information gate is
closed, from the requirements and the chapters alone, before its RTL was
merged. The finding is listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 18 8

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - LP-1
     - The count D of gated less open strobes saturated at ±511, so with a
       resolver window of more than 1,022 symbols the majority rule
       followed only the last strobes of the window.
     - low
     - D is 17 bits wide and saturates at ±65,535, which holds the longest
       window of the RESOLVER register.
     - none. ``xcheck_sync`` and ``unit_sync`` run windows of 64 symbols
       only
     - fixed, not run at a long window

1.22 Review of the acquisition dwells and budget
------------------------------------------------

The acquisition chapter (sections 2, 6, 9, 10 and 10.4) and the interface
specification (section Data patterns) were reviewed after the coarse and
fine dwells were cut to 160 and 128 symbols and the budget was restated
with a restart of VERIFY in each round. The review recomputed the budget
from the chapters and the frame sync rules. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 18 8

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - AF-1
     - The frame sync term 3F/2 + (S − 32) left out the pattern. A restart
       one bit after the start of a pattern finds the next one F + S − 2
       bits later, so LOCK comes up to 3F + S − 1 bits after the restart.
       At T = 64, S = 32 and F = 1,968, stated to be within 6,000, one
       retry reaches 6,009.5 symbols.
     - moderate
     - The budget and the interface use ⌈(3F + S − 1)/2⌉. The largest
       frames become 1,960 bits at T = 64 with S up to 32 and 1,912 at T
       = 96 with S = 32, and 1,904 bits at every depth and length is
       unchanged.
     - threshold, fail_first and fail_first_long sets of ``make
       acq-trials``
     - fixed in the text
   * - AF-2
     - The interface bound was said to hold for every FRAME_LEN, but it
       left out the delivery release for payload spans under 128 bits and
       the output enable, which is high only in TRACK. At F = 104, S = 64
       and T = 32 the first delivered frame ends up to 3,894 symbols after
       the enable against the 3,170 of the formula.
     - moderate
     - The bound is now stated for frame LOCK in TRACK, which is what the
       cold starts measure, and the first delivered frame is bounded
       apart with both rules, 4,022 symbols at worst for those frames and
       within 6,000 symbols for every frame up to 1,904 bits.
     - none at F = 104; the delivery rule has its own cases in ``unit_fs``
     - fixed in the text
   * - AF-3
     - Sections 9 and 10 kept results of the dwells of 384 and 256
       symbols as results of the design, above all the noise-alone runs,
       which now hold 127 to 151 rounds in 200,000 symbols instead of 77
       to 85. Section 10 also said that the 200-trial model count was not
       available.
     - moderate
     - Section 9 gives the drift of the new dwells (0.24 sample from the
       middle of dwell 0 to FINE at 100 ppm). Every set of ``make
       acq-trials`` was run again at the new dwells, and section 10 gives
       those figures and points to section 10.4 for the model count. The
       noise runs entered VERIFY 147 to 150 times each and never locked.
     - ``make acq-trials``, all sets
     - fixed
   * - AF-4
     - The bound of the first delivered frame gave its acceptance but
       said that the frame ends there. At F = 1,904, T = 96 and S = 64
       the frame accepted at 5,994 symbols ends at 6,914.
     - moderate
     - Both chapters now say that the first delivered frame is accepted
       within the bound and ends F − S bits later, which keeps the
       formula and the 1,904-bit limit of the acceptance.
     - none
     - fixed in the text
   * - AF-5
     - A dropout of pair {4/16,5/16} (seed 38) returns to TRACK 0.013% of
       Rs off and then delivers frames with 6 to 12 wrong bytes each while
       the NCO drifts to 0.045% off, a wrong lock that neither the lock
       detectors nor the loss statistic flag. All 40 relocked at the old
       dwells.
     - moderate
     - None yet. A trace shows the NCO held 0.010% below the ramping
       carrier through LOST, a swing to 0.12% off at the acquisition
       shifts of the first gear steps after the return, and a settling
       0.04 to 0.05% off with every lock flag high. The case is listed
       among the known issues as data delivered wrong, for the gear steps
       and the LOST load.
     - relock set of ``make acq-trials``
     - open, listed as ``acq:relock:pair0``
   * - AF-6
     - The interface gave the default frame bound at one traceback depth
       only.
     - minor
     - The interface names the depth and pattern length of each figure
       (4,594, 4,658 and 4,674 symbols).
     - none
     - fixed in the text
   * - AF-7
     - The interface (section 2.3, merged with this change) clears
       STATUS.OVERFLOW when the packer holds no frame and no frame is open
       at the FIFO, while the frame sync chapter (section 6.4) clears it
       only when the packer holds no frame and frame sync is in SEARCH or
       CHECK. With the host stalled in frame LOCK the first reading sets
       the flag and the interrupt once per refused frame, the second once
       for the whole stall.
     - moderate
     - The RTL follows the chapter (the clear waits for SEARCH or CHECK
       besides an empty packer). The interface now states that rule and
       that the flag stays set through a stall in LOCK and FLYWHEEL.
     - none
     - fixed in the text

1.23 Review of the timing detector on periodic payloads
-------------------------------------------------------

Section 3.6 of the loops chapter (timing detector on the released payloads
of period four, and the period-four gate that was tried and not built) was
reviewed from the requirements and the chapters alone, in its first form,
when the cause of the 0x02 cycle was still open. The round found no fault.
It confirmed the count of 39 released payloads, that the gate of section
3.2 stays open on every payload of exact period four, the 0.4% closing
rate of the trial gate on random data, and the size of the timing and
carrier coupling. The points it left unchecked are listed below with what
was done about them.

.. list-table::
   :header-rows: 1
   :widths: 6 40 40 14

   * - Ref
     - Point not checked
     - Action
     - Status
   * - TN-1
     - The S-curve and closed-loop figures of the model.
     - None. They are reproduced by ``make ted-periodic``.
     - open
   * - TN-2
     - Whether the model, which cannot clear the design on 0x02, leaves out
       the part of the loop that makes the cycle.
     - The cycle was traced at the top level to the DC removal of the
       input conditioning, which the model leaves out. The section now
       gives the runs with the DC removal off and at other estimator
       shifts, and the cause is listed as ``in:dc_line``.
     - the later text is sent for review
   * - TN-3
     - The frame sync rule that lets the two wrong frames out.
     - Left to the frame sync review (FL-6).
     - open

The second round reviewed the text that names the DC removal as the cause.
It checked the line condition and the line amplitudes of 0x02 and 0x2A
with a modulator of its own. Its findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Status
   * - TB-1
     - The exposure was counted over released payloads only, but a
       released lock delivers every payload. Alternating symbols at
       ±Rs/64 and (−1, −1, +1, +1) at zero offset carry lines of up to
       0.998 and 0.93 of the envelope.
     - medium
     - The count now covers every payload of period one, two or four (22,
       26 and 12 cases of 0.3 or more per pair) and names the two
       strongest. Top-level rows for such stretches after a release on
       random data were not added, and the fix of the DC removal is left
       to the owner of the input conditioning (``in:dc_line``).
     - fixed in the text, rows open
   * - TB-2
     - The offsets that can meet the condition were stated as multiples
       of Rs/128, but on payloads of period two or four they are
       multiples of Rs/64 only.
     - low
     - The text gives Φ as a multiple of 1/16 and names zero and ±Rs/64 as
       the only such offsets within the acquisition range.
     - fixed

The third round found no new fault. It closed TB-2 and the text of TB-1,
and kept the top-level rows for alternating symbols and 0x5A after a
release, and the fix of the DC removal, open.

1.24 Review of the constant-modulus DC estimate
-----------------------------------------------

Section 4.1 of the input conditioning chapter (the DC estimate taken on the
constant-modulus error in place of the input mean) and the IN_DC and
DC_EST rows of the interface specification were reviewed from the
requirements and those chapters alone. The reviewer checked the figures
with a float model of the section. An earlier form that bounded the input
mean at REF/32 was replaced before the review and is not covered by it.
The findings below were fixed on the change, which was then withdrawn
before it reached the design: on the merged design it lost acquisition
trials that pass with the input mean (``wrong_hyp`` and ``low_rate`` of
pair {4/16,5/16}, ``fail_first`` of pair {9/16,10/16}) and raised the
bad-input ratio of pair {4/16,5/16} from 2.16 to 2.59 times clean. The
input mean and its listed DC-line faults (``in:dc_line``) stay. The test
column names the runs made on the change.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DC-1
     - The chapter gave the estimate after 4,594 symbols, but it is held
       from PLL on (symbol 812 of the budget, 1.22 time constants at 5
       samples per symbol), so 0.29 of a converter offset is left and
       held, 0.03 of the envelope for the bad-input offset, against the
       0.002 to 0.005 stated.
     - moderate
     - The figures are taken at the start of PLL at the top rate, and the
       offset left there (0.23 to 0.29 of it) is stated as a limit
       (``in:dc_pll_start``).
     - ``make analysis`` (DC part)
   * - DC-2
     - The loop gain went with the square of the gained envelope, so a
       weak input at the reset gain of a cold start converged slowly:
       0.30, 0.45, 0.57 and 0.83 of an offset left at PLL start at input
       levels of 0.25, 0.08, 0.05 and 0.02 of full scale, worse than the
       input mean below 0.05.
     - moderate
     - The step is shifted by the leading one of the running modulus
       mean, so the time constant is 2^(S−1) to 2^S samples at every
       level and reference down to 1/128 of full scale; 0.23 to 0.29 left
       at every level in the model. The modulus error is clamped to twice
       that power of two, so a level step early in a cold start does not
       throw the estimate.
     - ``unit_in`` (weak tone and level-rise cases)
   * - DC-3
     - At each pair's threshold Eb/N0 the noise term still follows part
       of a zero-frequency line (0.17, 0.14 and 0.06 of the envelope on
       the fill, 0.25 to 0.30 on 0x2A at −Rs/64), and only one pair's
       threshold was tabled.
     - minor
     - Per-pair rows at each threshold in the chapter, IN_DC reworded.
       No top-level cold start at threshold on these fills was run
       (``in:dc_line``).
     - ``make analysis`` (DC part)
   * - DC-4
     - Shifts of 0 to 2, which the register accepts, make the loop
       unstable (largest pole 1.24 at shift 0), and a step at shift 0 can
       overflow its slot.
     - minor
     - Shifts 0 to 4 act as 5, stated in IN_DC and asserted in the
       checker.
     - ``unit_in`` (small-shift case)
   * - DC-5
     - Sections 4.3 and 7 said the estimate is held from the third sample
       of a clipped run, but the three-sample step delay holds it from
       the fourth.
     - minor
     - Text corrected in both sections.
     - ``unit_in`` (clipped-run hold check)

1.25 Review of the frame lock confirmation, PN search fill and reset release
----------------------------------------------------------------------------

The frame synchronizer chapter (the confirmation flag A, the frame search
held restarted through SEARCH and FINE), the quality monitor chapter (the
PN search fill), the architecture's reset text and sections 3, 4.3, 9.2
and 11 of the interface specification were reviewed from the requirements
and those chapters alone.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - FS-1
     - An alignment that no check had confirmed still got the flywheel. A
       copy of the pattern taken with no checks set missed three checks
       in FLYWHEEL and cost four frames (frame-synced data about 6,130
       symbols after the enable at flywheel 3), and a dropout that slipped
       the timing by a symbol kept LOCK at the old position for four
       missed checks, so frame relock came about 3,599 symbols after the
       return.
     - moderate
     - While A is clear, a missed check in LOCK or FLYWHEEL returns to
       SEARCH with the frame loss and sync error events of any such
       return, and FLYWHEEL is entered only with A set.
     - ``unit_fs`` (no-checks copy and dropout-with-drift cases),
       assertion ``a_flywheel_confirmed``, ``top_frame_nocheck_copy``
   * - FS-2
     - The latency argument assumed no slip after the last coarse dwell,
       but the return slip after SEARCH leaves only FINE (136 symbols)
       before PLL, less than two traceback depths at a depth of 96, so a
       pattern decoded early in PLL could come from before the slip.
     - minor
     - Frame search is held restarted until the 192nd decoded symbol
       after FINE, at least 199 symbols after the last slip. The hold ends
       within the budget's 512 + 2T symbols of the start of PLL.
     - ``unit_fs`` (sync early in PLL, then a slip)
   * - FS-3
     - "For every SYNC_CFG that the register accepts" included tolerances
       that match random data on almost every bit (16-bit pattern with 16
       errors tolerated).
     - minor
     - The rule is stated for settings whose chance match of random data
       is at most 2e-5 per bit. The register is unchanged.
     - none (text)
   * - FS-4
     - The interface specification derived the datapath reset from the
       synchronizer's output stage, which would release it an edge late.
     - minor
     - Section 3 names a flop beside the output stage, fed from the first
       stage and the soft reset, as built.
     - ``reg_apb_release`` proof
   * - FS-5
     - Section 11.1 named confirming checks in CHECK or LOCK only, though
       a match in FLYWHEEL also confirms.
     - minor
     - Wording corrected to CHECK, LOCK or FLYWHEEL.
     - none (text)

1.26 Review of the coasting mean of the timing integrator
---------------------------------------------------------

Sections 3.2, 3.3, 3.5 and 3.7 of the loops chapter (the timing loop
coasting through gated stretches on a mean of its integrator, and the
stable points of the loop on the fill) were reviewed from the requirements
and the chapters alone. The reviewer rebuilt the chapter's linear loop
model and reproduced its tables.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - TC-1
     - The fill (+1, +3, −1, −3), which the interface specification lists
       for acquisition within the bound, frames at zero offset on 2, 2
       and 0 of 4 seeds per pair, and the chapter made no change for it.
     - serious
     - Traced to the coarse symbol-phase pick: the fill is a
       first-harmonic alias of (−1, +3, +1, −3) a third of a symbol early,
       which no search score or timing detector separates (acquisition
       chapter, section 10.5). Not repaired; a step of the instant or the
       frequency when frame sync finds no pattern after TRACK was not
       built.
     - ``accept_cold_fill_bound_idx0`` to ``idx2`` (known issues),
       ``acq:fill_ambiguity``
   * - TC-2
     - In a framed constant payload the integrator absorbs the coasting
       mean's error, so the mean of section 4.8 that fills the LOST
       history carries a rate error of 5.4e-4 samples per symbol on pair
       {4/16,5/16} (3.1e-4 before), and a dropout followed by 2,000
       symbols of LOST drifts 0.27 symbol at one sigma.
     - moderate
     - Once the coasting mean's shift reaches 10, the LOST history copies
       the coasting mean (M) instead of the history mean (H), whose names
       are now distinct. A framed payload before that point is listed
       (``sync:history_early``).
     - ``unit_sync`` (``history_long``, fails on a planted copy with the
       old selection), ``make analysis`` (timing part)
   * - TC-3
     - Early in TRACK the mean averages an integrator that is still
       settling: a stretch 500 symbols after entry drifts 0.45 and 0.42
       symbol rms on two pairs, no better than the last integrator value,
       and the budget is missed until about 4,000 symbols, not 1,000.
     - moderate
     - Not repaired. The proposed copy of the integrator for the first
       256 strobes of TRACK dropped relock on pair {4/16,5/16} to 38 of
       40 and was taken out. The chapter gives the recomputed drift table
       and the known issue ``sync:coast_early`` its scope.
     - ``make analysis`` (timing part), ``make acq-trials`` (relock)
   * - TC-4
     - A 64-bit sync pattern opens 29 strobes a frame, so the five-bit
       closed-strobe count reaches zero and the mean takes 5 to 8
       sync-pattern strobes per frame.
     - minor
     - The count is six bits (0 to 63), and stops at 34 with the longest
       pattern, so the mean takes none of them.
     - ``make analysis`` (64-bit pattern row)
   * - TC-5
     - The interface specification still said the loop coasts on its
       integrator.
     - minor
     - Wording corrected in the interface specification, the frame
       synchronizer chapter, the verification plan and the README.
     - none (text)

1.27 Review of the loss statistic scale
---------------------------------------

Sections 4.5, 4.6, 4.9 and 5.6 of the loops chapter (the verify thresholds
and loss level scaled to an amplitude learnt in TRACK), section 4 and 10
of the acquisition chapter and section 12 of the interface specification
were reviewed from the requirements and the chapters alone.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - LS-1
     - A dropout at TRACK entry, while the amplitude mean's gear is still
       at 64 symbols, moves the mean 90% of the way to the noise
       magnitude before it is flagged. LOST held that mean, so its verify
       windows and those after the LOST timeout ran at about half their
       thresholds and could pass on noise (about 0.5 to 1% per entry
       against 2e-5).
     - serious
     - The mean is set back to the reference of the active pair in every
       clock outside TRACK, so every verify window runs at the register
       values and only the loss statistic of TRACK is scaled. The lowered
       level for a dropout early in TRACK is listed
       (``sync:amp_early_dropout``).
     - ``unit_sync`` (``amplitude_scale``), ``make acq-trials`` (relock)
   * - LS-2
     - At high input ratios a good lock's verify increments fall below the
       reference thresholds (pair {4/16,5/16} at 9.13 dB offers about
       0.43 of the needed mean at 640 input samples per symbol), so a
       cold start never passes VERIFY there, and the scale, learnt only
       in TRACK, never helps.
     - serious
     - Not repaired: a start scale per input ratio was not built. The
       verify windows keep their register values, as before the scale,
       and the limit is listed (``sync:verify_ratio``).
     - none
   * - LS-3
     - Section 12 claimed the default link's law at every input ratio,
       but the chapter's own figures miss the false-loss goal on single
       seeds of pair {4/16,5/16} at 7.9 and 16 input samples per symbol,
       and ratios above 16 were not run.
     - moderate
     - Section 12 gives the measured rates per ratio and names the ratios
       run, and the misses are listed (``sync:hold_false_loss``).
     - ``make hold-hw-ratios``
   * - LS-4
     - The clock in which an estimate lands when the state leaves TRACK
       was not specified.
     - minor
     - The mean is set to the reference in every clock outside TRACK, and
       an estimate in flight is dropped, which the chapter states.
     - ``unit_sync`` (``amplitude_scale``)
   * - LS-5
     - Numerical slips in the chapter (signal shares, the rate share at
       40, one seed said to miss that does not, and P, Q and k named where
       P', Q' and k' are meant).
     - minor
     - The shares (0.87 at 4, 0.78 at 7.9), the rate share at 40 (0.125)
       and the names in section 5.6 are corrected. The remarks on seed 1
       at 7.9 and on the model row at 5 were not rechecked.
     - none (text)

1.28 Review of the input ratio and the DC estimator shift
---------------------------------------------------------

Section 4.10 of the loops chapter (the weak locks at high input ratios
traced to the held DC estimate), the DC estimator shift of the rate plan
in the resampler chapter and the IN_DC, RATE and FARROW_STEP registers of
the interface specification were reviewed from the requirements and the
chapters alone, with a Monte Carlo of the held input mean and of the
resampler's noise density.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - IR-1
     - The shift stops at 15, so the span of the average falls to 328
       symbols at 100 input samples per symbol, 114 at 287.5 and 51 at
       640 (held error about 8.6% of the amplitude at 287.5), and the
       rule's claim of 820 symbols at every ratio was false above 40.
     - serious
     - Not repaired. The rule is stated up to 40 input samples per
       symbol, the spans above are given, and the limit is listed
       (``sync:dc_shift_ratio``). Keeping the span needs a change of the
       estimator's logic (a wider shift, or an update on decimated
       samples).
     - none (not run above 16)
   * - IR-2
     - A converter offset that has not settled at PLL entry is held with
       a larger residue under the rule (0.45 of the offset at 16 against
       0.04 with the shift of 12), above the held error that doubled the
       errors of seed 3 at 16.
     - serious
     - Measured on one seed and listed, not repaired. The rule holds the
       share that the default link already holds (about 0.37). At 16 the
       bad-input channel's DC offset reads 241 errors (1.28 times clean)
       with the rule and 218 (0.99 times) with the shift of 12, with held
       errors of 294 and 367 input LSBs. ``make ber-impair-mid`` reads
       1.48 and 2.14 times clean on pairs {4/16,5/16} and {5/16,6/16}
       with no loss of lock (1.21 and 3.76 with one loss before). A gear
       of the estimator, or a hold from TRACK only, belongs to the
       estimator's logic (``sync:dc_shift_ratio``).
     - BER run at 16, seed 1, ``+IMPAIR=dc``; ``make ber-impair-mid``
       (pairs {4/16,5/16} and {5/16,6/16})
   * - IR-3
     - The stated causes did not explain the rates at 7.9: seed 1 held a
       DC estimate close to that of the default link and kept its errors
       at a shift of 14, its 24,800-bit run lost lock where section 4.6
       saw none, seed 3 was not examined and the rule's shift of 13 was
       not run.
     - moderate
     - Seeds 1 to 3 were run at 7.9 with the shift of 13, and seeds 1
       and 3 with 12 on the same design. Seed 3 reads 458 errors and 0.79
       false losses per hour with 12 (the figures of section 4.6) and 356
       and 0.084 with 13. The loss of seed 1 comes from a walk of the
       NCO frequency to 1.1e-3 of Rs below the offset in the first 120
       symbols of the PLL's gear steps (``+TRACE_ACQ``), which appears
       with shifts 12 and 14 and not with 13, where VERIFY restarts. It
       is listed as a chance of the PLL (``sync:track_entry_freq``).
       Section 4.6 was measured on an earlier design, which section 4.10
       now says.
     - ``make hold-hw-ratios`` (7.9, pair {4/16,5/16}) and the BER runs
       with IN_DC by hand
   * - IR-4
     - The shift of 14 did not bring seed 3 at 16 within the goal on the
       chapter's own 24,800-bit figure (about 388 errors per 200,384
       bits).
     - moderate
     - Measured over 200,384 bits: 292 errors and 0.035 false losses per
       hour with 14, against 665 errors and 21 with 12 on the same
       design. The held estimate of every run is given beside its rate.
     - ``make hold-hw-ratios`` (16, pair {4/16,5/16})
   * - IR-5
     - A user who keeps the reset shift, or writes it after the
       acquisition has begun, holds the short average for the whole
       TRACK. The IN_DC row gave a different rule from the chapter, and
       the RATE and FARROW_STEP rows did not mention it.
     - moderate
     - The IN_DC row gives the exact formula and says to write it before
       the commit, the FARROW_STEP row points to it, and the rate plan
       table has a column for the shift. A shift derived in logic from the
       committed rate was not built (estimator logic).
     - none (text)
   * - IR-6
     - The rule does not carry over to a constant-modulus estimate,
       whose time constant and share of the signal's own content both
       change with the ratio.
     - moderate
     - Section 4.10 says that the rule is derived for the input mean and
       that another estimator needs its own.
     - none (text)
   * - IR-7
     - Section 3.6 said that the DC removal tracks the line in TRACK and
       proposed a hold from TRACK, while the estimate is held from PLL on.
     - minor
     - Section 3.6 now says that the line is learnt in SEARCH and FINE
       and held from PLL on, and the stale proposal is replaced.
     - none (text)
   * - IR-8
     - A spectral line at zero frequency is held at any shift (62% of
       the amplitude for alternating symbols at +Rs/64 from a cold
       estimate), which the shift does not bound.
     - moderate
     - Not repaired here. Section 4.10 names it as a limit of the rule,
       and the line belongs to ``in:dc_line``. The cold start on 0x99 at
       +Rs/64 followed by random data was not added.
     - none

1.29 Review of the timing step on the fill
------------------------------------------

Section 5.8 and 5.9 of the loops chapter (the state STEP), section 5.4 of
the frame sync chapter (the search length), section 10.6 of the
acquisition chapter and section 11.3 of the interface specification were
reviewed from the requirements and the chapters alone, on the design
whose first step was a third of a symbol over 85 symbols and whose second
was two thirds of a symbol the other way, with a window of two frames
counted from the start of frame search.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - FS-1
     - From the late false point the first step leaves the timing near
       the early point of the next symbol, whose index phase is the
       other one, so the round between the steps needs a hypothesis
       switch, and the second step, counted from where the loop settled,
       returns to the first symbol with the switched hypothesis.
     - serious
     - The controller sums the correction less the first step's base
       per tick, which measures the move of the timing. The second step
       ends when the timing lies 1.33 samples before the start of the
       first, and restores the hypothesis of the first step.
     - ``unit_sync`` (``timing_step``), model self-test
       (``sync_timing_step``)
   * - FS-2
     - A lock at the right instant (unframed data, or a step taken by
       mistake) came back from the first step and was then moved 2.67
       samples early, where the loop slips a whole symbol.
     - serious
     - The second step is skipped, and the steps of the round end, when
       the measured move lies within half a sample of the first step's
       start. The step is off while the PN tester is enabled, PN sync
       ends the steps of the round like a frame lock, and the interface
       specification tells unframed links to clear TIM_INFO ``[12]``.
     - ``accept_unframed_one_step``, ``accept_unframed_step_off``,
       ``accept_random_no_step_*``
   * - FS-3
     - The model's early ends on pair {5/16,6/16} reach −1.95 samples,
       which a step of 1.33 samples leaves outside the pull-in.
     - moderate
     - The first step is 96 symbols, 1.5 samples, which brings −1.32 to
       −1.95 to within 0.5 sample.
     - ``accept_cold_fill_bound_idx1`` with DC removal off
   * - FS-4
     - Whether VERIFY after a step has its own restart was not stated.
     - moderate
     - Every state change clears the restart, so it has. The loops
       chapter says so.
     - none
   * - FS-5
     - The hunt count ran across a dropout, so a relock could be stepped
       after patterns that were never tested.
     - moderate
     - Only symbols decoded in TRACK count, and any other state or a
       dropout clears the count.
     - ``unit_fs`` (search length)
   * - FS-6
     - A dropout in STEP, or in the PLL and VERIFY after it, is not
       flagged as a loss and ends in a cold start.
     - moderate
     - Not fixed (Known issues, ``sync:step_dropout``).
     - none
   * - FS-7
     - With a restart of VERIFY both patterns of the two-frame window
       could be decoded at the acquisition gains, so a good lock could be
       stepped.
     - moderate
     - The window is one frame of TRACK only.
     - ``accept_random_no_step_idx1_low``, ``_idx2_low``, ``make
       acq-trials`` (threshold)
   * - FS-8
     - A frame commit in service, or a lock that framed and later lost
       frame lock, could be stepped.
     - moderate
     - The first frame lock of a round ends its steps until the next
       entry to SEARCH.
     - ``unit_sync`` (``timing_step``)
   * - FS-9
     - Once both steps are spent a false lock (the frequency end) is held
       in TRACK for good.
     - moderate
     - Not fixed. A return to SEARCH would cycle unframed links, and the
       frequency end stays open (Known issues, ``acq:fill_ambiguity``).
     - none
   * - FS-10
     - The fill bound was given only for the default frame.
     - minor
     - Section 10.6 of the acquisition chapter gives the largest frame
       for each case.
     - none
   * - FS-11
     - A resolver report formed partly over STEP can switch the
       hypothesis in the PLL that follows.
     - minor
     - Not fixed. The switch is allowed and costs a restart of the
       decoded stream (Known issues, ``sync:step_report``).
     - none
   * - FS-12
     - A strobe in flight could overwrite the load of a step.
     - minor
     - No change: the load has priority over a strobe write, and the loop
       is stopped through STEP, so no strobe in flight reaches I, as for
       LOST. The loops chapter says so.
     - ``unit_sync`` (``timing_step``, the second step entered one clock
       after a tick)

1.30 Review of the constant-modulus DC estimate, second round
-------------------------------------------------------------

Section 4.1 of the input conditioning chapter and the IN_DC and DC_EST
rows of the interface specification were reviewed from the requirements
and those chapters alone, in the form that restored the constant-modulus
estimate of section 1.24 at half its time constant. The reviewer checked
the figures with an integer model of the section and a float transmitter
with noise, DC offset, clipping and bursts. That form failed the unit case
of an offset on a swinging phase (65 LSB off against 60), so before the
findings were answered it was replaced by a gear on the shift: the time
constant of section 1.24, halved for 2^(S−1) moving samples once the
modulus mean has had 256 samples to settle after reset. The answers give
the figures of the geared estimate, and the hold from PLL on is unchanged.
The test column names the runs made on the change.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DC-A
     - At 40 input samples per symbol the noise per sample is eight times
       that at 5, and the estimate follows 0.29 to 0.32 of the envelope
       of fill 0x2A at −Rs/64 at 30 dB by the start of PLL, and wanders
       0.08 to 0.15 on random data at each pair's threshold, which is
       then held for the lock.
     - serious
     - Not repaired. The geared estimate follows 0.17 and wanders 0.08
       to 0.09 at the reset shift. A shift of 15, which a change of the
       rate plan under way sets at 40 samples per symbol, gives 0.031
       and 0.013 to 0.030, but the shift field stops at 15, so above 40
       samples per symbol the span in symbols falls again (92 symbols at
       287.5). The sums over R input samples that the reviewer proposed,
       which would hold the span at every ratio, were not built. The
       figures are in the chapter and the limit is listed
       (``in:dc_line``).
     - ``make analysis`` (DC part at 40 samples per symbol)
   * - DC-B
     - A line followed before PLL is held for the whole lock: 0.45 of
       the envelope on 0x2A at the threshold of pair {4/16,5/16}, about
       6 dB below the operating point once the payload turns to data.
     - serious
     - Not repaired, because the hold from PLL on is required. The
       geared estimate holds up to 0.35 of the envelope there. The
       chapter and IN_DC state that a followed line stays for the lock,
       and the limit is listed (``in:dc_hold_line``).
     - ``make analysis`` (DC part)
   * - DC-C
     - While the AGC gain moves, M lags Q, and the step follows the input
       mean: a cold start on 0x2A at 30 dB leaves 0.026, 0.065 and 0.117
       of the envelope at 0.02, 0.01 and 0.005 of full scale, and a
       +20 dB level step 412 symbols before PLL leaves 0.10.
     - moderate
     - In part. Gear 2 keeps the register's shift while M settles from
       its reset value, which leaves 0.013 to 0.019 at 0.01 and 0.02 of
       full scale, 0.06 at 0.005 and 0.014 after the level step (model,
       seeds 1 and 2). The scaling of M by each gain change was not
       built. Stated in the chapter and listed (``in:dc_agc_bias``).
     - ``unit_in`` (weak tone), reference model by hand
   * - DC-D
     - A 20 dB burst under the blanker's level while the AGC still rises
       on a weak input lifts M about fifty-fold, and the step then works
       against the input mean: 0.13 to 0.18 of the envelope on 0x2A at
       0.02 of full scale.
     - moderate
     - Not repaired. The proposed gate (no step and no M update for Q
       above 8 M, M loaded after 64 such samples) brought the burst
       cases to 0.009 to 0.058 in the model but raised the level step
       case of DC-C from 0.014 to 0.061, so it was not built. Stated in
       the chapter and listed (``in:dc_burst_weak``).
     - reference model by hand
   * - DC-E
     - The AGC sets the total level, so M includes the noise power, and
       the loop was said to slow by A²/(A² + σ²) at the threshold
       (0.128 of an offset left at PLL against up to 0.09 stated).
     - minor
     - Not confirmed on the geared estimate. The restoring part of ε·y
       also takes the noise power, and the model leaves 0.11 and 0.16 of
       an offset at the float 1e-3 points of pairs {4/16,5/16} and
       {9/16,10/16} against 0.15 at 30 dB. The chapter states these
       figures and IN_DC the 0.16 of the reset shift.
     - reference model by hand (seeds 1 to 8)
   * - DC-F
     - The time constant was called half that of an input mean at the
       same shift, where the ratio is a quarter to a half.
     - minor
     - The sentence went with the halved time constant.
     - none (text)

The acquisition trials that the estimate of section 1.24 lost were traced
against the input mean on the same seeds. Each turned on a round that
passed or failed at the threshold, after the two estimates had wandered
apart by no more than both wander on random data (about 2% of the
envelope at 5 input samples per symbol and 8% at 40): a timing walk in
PLL that entered TRACK on a wound-up integrator and lost lock
(``wrong_hyp`` of pair {4/16,5/16}), a first verify that restarted and
ended 150 symbols later, so that the fourth round came too late
(``low_rate`` of pair {4/16,5/16}), and the outcome of the rounds on noise
alone relative to the end of the fade (``fail_first`` of pair
{9/16,10/16}). The geared estimate passes those trials and misses seed 3
of ``fail_first`` of pair {5/16,6/16} instead (``acq:fail_first:pair1``).

The bad-input ratio of pair {4/16,5/16} was split on the geared estimate:
2.56 times clean with every impairment on seeds 1 to 3, 1.13 with the DC
offset alone (1.18 on the input mean), 1.07 with the clip alone and 2.19
with the bursts alone, whose runs hold the same estimate as the clean
ones. Over seeds 1 to 24 at 40,000 bits the geared estimate reads 2.59
times clean with 15.6 errors added per burst and the input mean 2.61 with
17.9, with lower clean and bad-input BER on the geared estimate, so the
rise on three seeds is their draw and not the estimate (``in:dc_ber``).
Leaving the rail samples out of the update, the first idea against the
clip, leaves more of the offset in the model at every clip fraction from
10% to 40%, and was not built.

1.31 Review of the DC selection between the input mean and the constant-modulus estimate
----------------------------------------------------------------------------------------

Section 4.1 of the input conditioning chapter and the IN_DC, DC_EST and
STATUS rows of the interface specification were reviewed from the
requirements and those chapters alone, in the form that keeps the input
mean and removes the constant-modulus estimate of section 1.30 while the
two differ by more than 1/8 of √M. The reviewer checked the figures with a
float model of sections 4.1, 4.2 and 4.4 and a CPM transmitter written for the review,
which reproduced the largest ratio of the chapter at 16 samples per symbol
(0.121 against 0.117). The slot timing, the first samples after reset, the
freeze and DC enable were worked through without a fault. The findings
below were answered in the text only; the design was not changed for them
within the time given to the change. The test column names the runs made.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - SEL-1
     - The estimates converge on an offset at different rates, so the
       constant-modulus estimate is up to 0.30 of the offset ahead (0.21
       at the start of PLL at 5 samples per symbol). An offset above
       about 0.42 of the envelope changes the selection on random data,
       which a fixed offset in LSB does on a weak input or after a level
       fall (0.02 of full scale with an offset of (300, −200) LSB held
       u = 1 at PLL).
     - moderate
     - Not fixed. The chapter lists the case. A gear on the input mean
       would change its arithmetic from that of the main design, and
       gating the compare until after the gear leaves no compare before
       PLL at 5 samples per symbol. Listed (``in:dc_sel_offset``).
     - reviewer's model
   * - SEL-2
     - With no hysteresis the selection changes from sample to sample
       near the fraction (42 changes in 900 samples with an offset of
       0.61 of the envelope at 9.13 dB), each a DC step of about 0.15 of
       the envelope, and the estimate held is the last one selected.
     - moderate
     - Not fixed. The chapter states that there is no hysteresis and what
       follows. A set and clear pair (64 and 256 times the squared
       distance against M) with a dwell was proposed and not built.
       Listed (``in:dc_sel_chatter``).
     - reviewer's model
   * - SEL-3
     - The 30 dB margin at 16 samples per symbol is the largest of 8
       seeds. Over 400 seeds the input mean crosses 1/8 before PLL in
       11.3% of acquisitions of {4/16,5/16} (2.5% and 0.3% for the other
       pairs), and none at 8 samples per symbol.
     - moderate
     - Not fixed. The chapter gives the crossing rate. A fraction set from
       a tail quantile at every input ratio, or a slower input mean for
       the compare, was not built. Listed (``in:dc_sel_wander``).
     - reviewer's model (400 seeds)
   * - SEL-4
     - With S below 10 the input mean follows the payload, and the
       selection changes often on random data (39 changes at S = 8,
       u = 1 throughout at S of 2 or less), so the output is no longer
       the input mean at that shift.
     - moderate
     - Not fixed. The chapter states the behaviour for S below 10. Listed
       (``in:dc_sel_low_shift``).
     - reviewer's model
   * - SEL-5
     - The threshold is 1/8 of √M, and M holds the noise power, so it is
       0.14 to 0.31 of the envelope at the thresholds, not the 1/8 that
       IN_DC and the chapter gave.
     - minor
     - Fixed in the text. The chapter and IN_DC give the rule against the
       rms level after the gain, with the fractions of the envelope at
       the thresholds.
     - none (text)
   * - SEL-6
     - D is formed from the corrected samples after saturation, so a
       clipped sample shrinks D and can return the third sample after it
       to the input mean (38 single-sample returns with 24% of samples
       clipped on a selected line).
     - minor
     - Not fixed. Forming D from the estimates and the gain alone needs a
       multiply of its own. The chapter lists the case. Listed
       (``in:dc_sel_clip``).
     - reviewer's model
   * - SEL-7
     - At a pair's threshold the selected constant-modulus estimate still
       holds 0.35 of the envelope of 0x2A on {4/16,5/16}, and at 16 and
       40 samples per symbol nothing is selected while the input mean
       holds 0.55 or more. The held line costs about 4.8 dB of effective
       signal-to-noise ratio for the lock.
     - moderate
     - Not fixed. The hold from PLL on is required. A slower
       constant-modulus estimate kept running in lock was proposed and not
       built. Listed with the held line (``in:dc_hold_line``).
     - reviewer's model, chapter tables
   * - SEL-8
     - The length of gear 1 is not given when S changes during it.
     - minor
     - The chapter now states the design: the count is compared for
       equality, so a limit moved below the count lets gear 1 run until
       the 15-bit count wraps. Not changed and not tested. Listed
       (``in:dc_gear_shift_change``).
     - none (text)

1.32 Review of the input-ratio floor of the verify and lock thresholds
----------------------------------------------------------------------

Sections 2, 4.4, 4.9 and 5.6 of the loops chapter, the ACQ_VERIFY rows and
the loss-of-lock section of the interface specification and section 10 of
the acquisition chapter were reviewed from the requirements and those
chapters alone, with a model of the loss statistic early in TRACK written
for the review. The widths, the divider and root, the floor figures, the
clamp on noise alone and the per-clock logic at 1739 ps were checked
without a fault. SC-2, SC-5, SC-6 and SC-8 were fixed before the RTL was
merged, and the others were answered in the text and the known issues.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - SC-1
     - V follows whatever is locked, so a false lock at high Eb/N0 and a
       high ratio (pair {4/16,5/16} at 160 and 30 dB, on-time magnitude
       0.55 of the true lock's) sets A_c to about 0.60·A_n and passes
       verify windows that would reject it at 5 input samples per symbol.
       The lock thresholds and the resolver margin sit at f at every
       Eb/N0.
     - moderate
     - Not fixed. A lock-independent share, the power at the resampler
       output against the AGC reference, was proposed and not built
       within the time of the change. Listed (``sync:floor_high_ebn0``).
     - ``top_ratio288_30db_idx0`` (true lock only)
   * - SC-2
     - With register thresholds the timing flag cannot fall at high
       ratios, because every timing value shrinks with the signal share
       (pair {9/16,10/16} from 40 input samples per symbol on).
     - moderate
     - Fixed. The timing thresholds are scaled by s_a = A_c/A_n as it
       stood in the last clock outside TRACK.
     - ``unit_sync``, ``xcheck_sync``, ``top_ratio*`` rows
   * - SC-3
     - A dropout 16 to 48 ticks after the entry to TRACK is flagged late
       in 1.9e-3 to 2.8e-3 of cases at 4 and 5 input samples per symbol
       in the review model, against the goal of 1e-3.
     - moderate
     - Not fixed. Forming s from max(Ā_i, A_f) would move the loss
       statistic of the reference link. The chapter gives the review
       figures and corrects "about half". Listed
       (``sync:amp_early_dropout``).
     - reviewer's model
   * - SC-4
     - At 287.5 input samples per symbol the DC estimate spans 114
       symbols, and its held error (8.6% of the amplitude rms) exceeds
       that of the seed that tripled the BER at 16.
     - moderate
     - Not fixed. A 5-bit IN_DC shift changes the register map and the
       estimator. Listed (``sync:dc_shift_ratio``), with the BER run at
       288 below.
     - BER run at 288, loops chapter section 4.9
   * - SC-5
     - V is held at A_n through TRACK, so at 288 the first LOST verify
       windows run at up to 4.9 times the lock's amplitude and a relock
       waits two or three LOST pairs longer.
     - minor
     - Fixed. In TRACK V is set to the clamped TRACK mean.
     - ``unit_sync``, ``xcheck_sync`` (no dropout run at a high ratio)
   * - SC-6
     - The interface specification said that every scaled value equals
       its register at 5 input samples per symbol and below, but the loss
       statistic follows Ā at every ratio.
     - minor
     - Fixed in the text.
     - none (text)
   * - SC-7
     - The hold figures at 7.9 and 16 predate the change, and none is
       given at 160 or 288.
     - minor
     - Cold start and BER figures at 160 and 288 were added to section
       4.9. The 7.9 and 16 figures are marked as taken before the floor
       and were not run again (``sync:ratio_figures``). The input ratio
       of the acquisition chapter's runs was not added.
     - loops chapter section 4.9
   * - SC-8
     - The in-flight rule and latencies of V, h for half-band modes 2 and
       3, e_n of the reserved pair, the settling of the shared multiplier
       and the gear step order were not given.
     - minor
     - Fixed in the text of section 4.9.
     - none (text)

1.33 Review of the timing loop in LOST
--------------------------------------

Sections 3.3, 4.8, 5.1 and 5.7 of the loops chapter were reviewed from the
requirements and those sections alone, in the form in which the timing
loop ran in LOST on the carrier lock of the clock before. The reviewer
checked the figures with a linear model of the tracking loop and a walk
model of the detector on noise, and found the gains, margins, history age
and pipeline of the chapter correct. RL-1 was fixed in the design, RL-6 in
the text, and the others are listed. The test column names the runs made.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RL-1
     - A loss flagged by the loss statistic leaves TRACK with the carrier
       lock high on noise, so the loop runs from the first clock of LOST
       and walks I and the sampling instant on noise (176,000 LSB and
       0.25 sample rms in 256 symbols in the reviewer's model), replacing
       the history value that was kept to avoid such a walk.
     - blocker
     - Fixed. The loop runs in LOST only once the carrier lock has been
       low in an earlier clock of the same LOST, so a lock that stays
       high keeps the loop stopped as before. Seed 3 of the early set ran
       on noise in this way and walked 0.3 symbol.
     - ``relock_early`` pair 0: 46 of 48 (41 before the change), relock
       set 120 of 120, ``unit_sync``, ``xcheck_sync``
   * - RL-2
     - Seed 31 of the first early set: the restored I, taken before the
       acquisition error was removed, drifts the sampling instant 0.18
       symbol before the return, beyond the pull-in of the tracking
       shifts, and LOST times out.
     - blocker
     - Not fixed. The acquisition proportional shift with the tracking
       integral shift in the first window after the rise, or a new pick
       of the symbol phase after an entry-fill history, were not built
       within the time of the change. On the set as drawn now seeds 3
       and 27 miss (27 leaves TRACK before its dropout). Listed
       (``acq:relock_early:pair0``, ``top_relock_early_s27``).
     - ``relock_early`` pair 0
   * - RL-3
     - A LOST timeout keeps I for SEARCH, so an I moved by the LOST loop
       on noise reaches SEARCH and FINE as a rate.
     - moderate
     - Not fixed. With RL-1 the loop runs only after the carrier lock has
       fallen and risen. Loading or clearing I on the timeout was not
       built. Listed (``sync:lost_timeout_int``).
     - none
   * - RL-4
     - A relock by a LOST window 300 to 500 symbols after the return
       fills the history from H, which still follows the overshoot of I
       (91,000 to 169,000 LSB off in the reviewer's model), so a second
       loss soon after restores a poor I.
     - moderate
     - Not fixed. A slower mean for the fill was not built. Listed
       (``sync:lost_relock_fill``).
     - reviewer's model
   * - RL-5
     - On framed constant payload the gate closes most strobes, and the
       loop in LOST cannot hold a restored I error of 400,000 LSB.
     - moderate
     - Not fixed and not run. Listed (``sync:lost_loop_gated``).
     - none
   * - RL-6
     - The text did not say whether a closed strobe in LOST coasts on M,
       which the LOST load does not set.
     - minor
     - Fixed in the text: ``sync_gear`` is low in LOST, so B stays equal
       to I and M copies I, as the design does.
     - ``unit_sync``, ``xcheck_sync``
   * - RL-7
     - The clock of the LOST load is named in two ways, and the text does
       not list which per-strobe updates a stopped loop drops.
     - minor
     - Not changed in the text. The design and the reference model agree
       on every clock of the cross-check vectors. Listed
       (``sync:lost_load_text``).
     - ``xcheck_sync``
   * - RL-8
     - The frequency average A is not set on entry to LOST, so under a
       large Doppler ramp a quick pass loads a stale average on entry to
       TRACK, and the text gives both an FLL enable and a held frequency
       in LOST.
     - minor
     - Not fixed. The rule predates this change. Listed
       (``sync:lost_freq_avg``).
     - none

1.34 Review of the settling guard of the loss statistic
-------------------------------------------------------

Sections 4.5 and 4.7 of the loops chapter were reviewed from the
requirements and those sections alone, in the form with a guard of 32
increments floored at −T and cleared outside TRACK. The reviewer fitted
clipped Gaussian laws to the increment figures of section 4.6, reproduced
its late-flag and false-loss figures (5.0e-4 per dropout and 1.9e-11 per
span), and worked the widths, the flag timing and the timing budget
through without a fault. The findings and their answers are listed below.
The test column names the runs made.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - BG-1
     - The guard counts 32 increments from the first mark, so a long run
       leaves few guarded increments after it (10 after an RMAX run at 4
       samples per symbol in filter mode), and a settling stretch at −L
       beyond them can still drop the lock, in the model with 2e-2 per
       such burst.
     - blocker
     - Not fixed. A guard of 32 unmarked increments after the run, and
       one of 48 increments from the first mark, both skipping their
       increments, were built and brought two repeated-burst dropout
       flags (burst period 12, seeds 2 and 5) from 194 and 224 to 260
       symbols, past the 256 of the interface specification, and read a
       worse span sum after the traced burst (24,491 against 37,997). The
       chapter states the reach of the guard. Listed
       (``sync:guard_reach``).
     - ``+TEST=blank_dropout`` seeds 1 to 6, ``+TEST=ber +IMPAIR +TRACE_HOLD``
       seed 14
   * - BG-2
     - A guarded noise increment has a positive mean (+0.85 of P' + Q'),
       so a dropout that meets a guard is flagged late with about 7e-3 in
       the reviewer's model, above the 0.1% goal.
     - moderate
     - Not fixed. Skipping the guarded increments was tried only with the
       longer guards of BG-1. Measured with the floor: the flags of 12
       repeated-burst dropouts come at most 35 symbols later and at most
       229 symbols in. The rate was not computed. Listed
       (``sync:guard_late_flag``).
     - ``+TEST=blank_dropout`` periods 12 and 24, seeds 1 to 6
   * - BG-3
     - Runs closer than 513 increments after a guard's start get no guard,
       so bursts every 400 symbols are guarded only every other time.
     - moderate
     - The limit is stated in the chapter and in the interface
       specification. Not changed, because a shorter spacing gives
       repeated bursts in a dropout more guarded increments. Listed
       (``sync:guard_reach``).
     - none (text)
   * - BG-4
     - The guard was cleared outside TRACK, so a run that ends just before
       the entry to TRACK left its settling increments unguarded in the
       first span.
     - moderate
     - Fixed. The counts run in every state and are cleared by reset
       alone. Only the hold parts of TRACK use them.
     - ``unit_sync``, ``xcheck_sync``, ``top_badin_loss_idx1_seed14``
   * - BG-5
     - No false-loss rate is given for the bad-input channel. A guarded
       burst still makes a span negative with about 1e-9, which at a burst
       every 5,000 symbols at 28.75 Msym/s gives 0.1 to 0.2 false losses
       per hour, and a lock at twice the clean BER is weaker than the
       locks of section 4.6.
     - moderate
     - Not fixed. The chapter states that the rate was not computed.
       Listed (``sync:guard_false_rate``).
     - none
   * - BG-6
     - The consumer table gave the controller only the masked increment
       strobe, from which no guard can start.
     - minor
     - Fixed in the text. The design already took the marked strobe on a
       port of its own (``srch_inc_mark``).
     - ``top_badin_loss_idx1_seed14``
   * - BG-7
     - The guard length read as 32 or 33 increments, depending on which q
       is read.
     - minor
     - Fixed in the text: the unmarked increments among 1 to 32 after the
       first mark are guarded, and the next guard can start at increment
       513. The checker asserts the spacing.
     - ``unit_sync``
   * - BG-8
     - The loss-of-lock section of the interface specification did not
       describe marked or guarded increments.
     - minor
     - Fixed in the text.
     - none (text)

1.35 Review of the frequency step on the fill
---------------------------------------------

Section 5.10 of the loops chapter (the frequency step and the alias
measure), the port table and section 5.8 of the same chapter (the
resolver report dropped after a step), and section 10.6 of the
acquisition chapter (the alias table and the bound) were reviewed from
the requirements and the chapters alone, on the design that decided the
step from the run count in the clock of the decision. The reviewer
recomputed the survivor phase advance of each payload, the bound and the
run count across a sync pattern with models of its own. The rows named
below are the top-level rows ``accept_cold_fill_bound_*`` at testbench
seed 1.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - FQ-1
     - The run count is cleared by a sync pattern some 20 strobes before
       frame search gives up, so at the decision it is below 64 for 15
       to 17% of alias starts, the step becomes a timing step, and the
       skip then ends the round's steps with the alias held.
     - blocker
     - The alias is latched from the last full run of the TRACK and
       cleared outside it, and the decision reads the latch.
     - ``accept_cold_fill_bound_idx1_p1p9``, which took a timing step at
       the alias before the latch and now frames within the bound,
       ``unit_sync`` (``freq_step``)
   * - FQ-2
     - The skip of the second timing step and a frequency step could
       meet at one ``fs_hunt_long`` with no rule, and the skip ended a
       frequency step not yet taken.
     - blocker
     - The frequency step wins, the skip is tested only where none is
       taken, and only a frame lock or PN sync ends a frequency step not
       yet taken.
     - none (no row reaches the order)
   * - FQ-3
     - The scale 2^23 = Rs/128 holds only if the NCO advances at 4
       samples per symbol.
     - blocker
     - No change. The NCO runs after the resampler at 4 samples per
       symbol (carrier NCO chapter, section 1), and section 5.10 now says
       so.
     - none (text)
   * - FQ-4
     - A lock off in both frequency and timing frames by 6,090 to 7,116
       symbols, over 6,000.
     - blocker
     - Not fixed. The figures are given in section 10.6 and listed
       (``acq:fill_step_late``). A return from the frequency step through
       VERIFY alone (256 symbols less) was not built.
     - ``accept_cold_fill_bound_idx0_p1p9``, ``_idx1_n1p9`` (listed)
   * - FQ-5
     - The early point in a retry frames by 5,314 to 6,018 symbols,
       over 4,594, which the chapter claimed for every column.
     - moderate
     - The sentence is corrected and the retry figures are listed
       (``acq:fill_step_late``).
     - none (text)
   * - FQ-6
     - A frequency step between the timing steps inverts the hypothesis,
       and the second timing step restored the one fitted at the alias.
     - moderate
     - The saved hypothesis is inverted by a frequency step taken after
       the first timing step.
     - none (no row reaches the order)
   * - FQ-7
     - A payload of period four or eight with a turn of its own, for
       example (+3, +3, −1, −1), reads as an alias at the right frequency
       and is moved off a right lock on a link without sync patterns.
     - moderate
     - Not fixed. Reloading the word from before the step would undo the
       right frequency on the rows off in both frequency and timing.
       Sections 5.9 and 5.10 state the case, and it is listed
       (``sync:alias_period``).
     - none
   * - FQ-8
     - The late point of pair {5/16,6/16} at +1.89 samples is not shown
       to be brought within the pull-in by the two timing steps.
     - moderate
     - Not fixed, and not from this change. Listed
       (``sync:late_point_189``).
     - none
   * - FQ-9
     - An error of +8 Rs/128 reads as −8 and moves the NCO by 12.5% of
       Rs.
     - minor
     - The latch is set only for 1 to 6 in magnitude, and 7 and 8 take a
       timing step.
     - ``unit_sync`` (``freq_step``, an error of 7)
   * - FQ-10
     - The reference of S, the rule for A across a step, the clear of the
       step-taken flag, the decision clock of the dropped report, the
       STEP load in the port table and the clock of the count at the
       decision were not stated.
     - minor
     - Stated in sections 5.7, 5.8, 5.10 and the port table. The latch
       removes the last case.
     - none (text)
   * - FQ-11
     - The figure of 4,674 symbols with a 64-bit pattern, the frame
       limits of 1,454 and 1,427 bits, the symbol S for the pattern in
       section 10.6 and the conditions of the fill row in the interface
       specification.
     - minor
     - Not fixed, being figures of the earlier text. S is the pattern
       length throughout the acquisition chapter and is kept. Listed
       (``acq:fill_figures``).
     - none

The frequency step answers FS-9 of section 1.29 for a lock held at an
alias, and the resolver report dropped after every step answers FS-11.

1.36 Review of the loop scale
-----------------------------

Sections 3.1, 3.4, 4.9 and 4.10 of the loops chapter, sections 5.1 and 6
of the carrier NCO chapter and the ``TIM_TRK`` and ``PLL_TRK`` rows of the
interface specification (the timing and PLL errors scaled by the learnt
amplitude) were reviewed from the requirements and the changed sections
alone. The reviewer rebuilt the loop models of both chapters, reproduced
their margin tables and ran a time-domain model of the timing loop with
the detector flat beyond half a sample.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - LG-1
     - The scale was taken from A_c, which follows the slow means V and
       Ā. After a 500-symbol dropout at 288 input samples per symbol on
       pair {9/16,10/16} A_c sits at the floor, and a strong signal that
       returns meets a timing gain of about 20 and a PLL gain of about 4.5
       times the 30 dB value, beyond every gain margin, for tens of
       symbols. A fade in TRACK that is not flagged does the same for
       longer.
     - blocker
     - The loops take a loop amplitude A_l of their own, a mean of every
       unmarked estimate in every state with a time constant of 8
       symbols, clamped like A_c (loops chapter, section 4.9). The scale
       falls back near one within about 16 symbols of the signal's return.
       The reference link still reads a scale of exactly one. The
       dropout and fade rows at 288 and 30 dB that the reviewer asked
       for were not written (``sync:loop_scale_return``).
     - ``unit_sync`` (``a_loop_unity``), none at 288
   * - LG-2
     - The results table of section 4.9 was that of the design before
       the scale, with the rate-plan shifts and a reset-shift column, and
       missed use case 1 at 288 on every pair.
     - blocker
     - The rate-plan rule is gone and the table was rerun on this design
       with the reset shifts (section 4.9). What it still misses is
       listed there and in the known issues.
     - ``top_ratio288_idx0`` to ``_idx2``, ``top_ratio288_uc1_idx2`` (``make test-ratio``)
   * - LG-3
     - The correction is counted in Farrow input samples, so the timing
       gain per symbol goes as 5/F, 1.25 times the reference at F = 4 and
       0.625 at F = 8, which the amplitude scale does not touch.
     - moderate
     - Not fixed. The F dependence and the margins at F = 4 and 8 are
       stated in section 3.4 (``sync:farrow_gain``).
     - none
   * - LG-4
     - 1/f^2 at 288 on pair {9/16,10/16} was quoted as 22.7 from a
       rounded f. The exact value is 23.5.
     - minor
     - Quoted as 23.5 at 287.5 input samples per symbol.
     - none
   * - LG-5
     - The text did not say whether the lock values take the scaled
       errors, which would correct their thresholds twice.
     - minor
     - The lock values take the unscaled correlations (the timing value
       is ``|Re(Y_l) − Re(Y_e)|`` and the scaled PLL error stays inside
       ``pcpm_nco``), stated in section 3.4.
     - none

1.37 Review of the young-lock restore in LOST
---------------------------------------------

Sections 4.5, 4.8 and 5.7 of the loops chapter were reviewed from the
requirements and those sections alone, in the form that first stated the
young-lock restore, before its figures were added. The reviewer checked
the history ages, the load clocks and the widths with a model of its own.
No finding was fixed in the design. RE-1 and RE-2 were answered by the
figures added to section 5.7, and the others are listed.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RE-1
     - The early set misses relocks on pairs {4/16,5/16} and {5/16,6/16},
       the misses of pair {5/16,6/16} were not named, pair {9/16,10/16}
       was not run on the design, and the loop rows give no evidence for
       the wait for the carrier lock to fall.
     - blocker
     - Figures stated: 47 and 45 of 48 on the two pairs, both listed
       (``acq:relock_early:pair0``, ``pair1``). Pair {9/16,10/16} was not
       run on the early set. The wait rule answers RL-1 and is unchanged.
     - ``relock_early`` pairs 0 and 1, relock set 120 of 120
   * - RE-2
     - No row compared the oldest entry with the current mean on the same
       seeds, and seed 3 seemed to drift faster with the design.
     - moderate
     - Table of restore rules added to section 5.7. Seed 3 relocks 1,383
       symbols after the return with the design; the drift of 0.2 symbol
       was that of the design before.
     - ``relock_early`` pair 0, ``top_relock_early_s3``
   * - RE-3
     - Young is decided by the shift of M, so a lock on framed constant
       payload stays young for about 35,000 symbols and restores a mean
       walked on noise long after the acquisition error is gone, as does
       a random-data lock between about 900 and 1,100 symbols.
     - moderate
     - Not fixed. A tick count of TRACK for the select, and a dropout on
       framed constant payload, were not built. Listed
       (``sync:lost_young_rule``).
     - none
   * - RE-4
     - A is not set on entry to LOST, so a quick pass after a Doppler
       ramp in TRACK loads a frequency 1.35e−3 of Rs off, and a second
       loss restores it.
     - blocker
     - Not fixed, and not from this change (RL-8). Listed
       (``sync:lost_freq_avg``).
     - reviewer's model
   * - RE-5
     - A young lock restores the fill frequency of the acquisition PLL
       and holds it through LOST (seed 27, 3.4e−4 of Rs off).
     - moderate
     - Not fixed. Seed 27 is lost on a slipping sampling instant before
       the dropout (``+TRACE_ACQ``), which the frequency alone does not
       recover. Listed (``top_relock_early_s27``).
     - ``relock_early`` pair 0
   * - RE-6
     - For 256 to 320 ticks after k reaches 10 the oldest entry is still
       an H copy, which the text does not say.
     - minor
     - Not fixed. Listed (``sync:lost_young_rule``).
     - none
   * - RE-7
     - The text does not give the sign and width of A and of its
       difference.
     - minor
     - Not changed in the text. The design sign-extends the word and
       keeps A signed in 38 bits. Listed (``sync:lost_freq_avg``).
     - none

1.38 Review of the DC estimator shift above 40 input samples per symbol
-----------------------------------------------------------------------

The IN_DC row of the interface specification (section 4.4), sections 2
and 4.1 of the input conditioning chapter, section 3 of the resampler
chapter and section 4.10 of the loops chapter were reviewed from the
requirements and the chapters alone, on the 5-bit shift with estimates of
19 fraction bits. The reviewer modelled the input mean held at the start
of PLL over 120 seeds at 9.13 dB and the integer update of E\ :sub:`a`.
The rows named below ran at testbench seed 1 unless stated.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DS-1
     - The span of 580 to 1,160 symbols holds 0.25 to 0.50 of a step
       offset at the start of PLL, so on the bad-input channel at 7.9
       samples per symbol the rule holds 431 LSB rms against 370 with the
       reset shift, and 0.14 of the envelope at 16 on an input at 0.08 of
       full scale.
     - blocker
     - Not fixed. A rule of 12 + floor(log2(F\ :sub:`in`/5)) or a later
       hold was not built or run. The residue per ratio is now given in
       the loops chapter, section 4.10, and the case is listed
       (``sync:dc_shift_ratio``).
     - none
   * - DS-2
     - The loss at 7.9 samples per symbol is not shown to be under 0.4 dB,
       and pair {9/16,10/16} was not run with the rule.
     - moderate
     - Not fixed, and not from this change. Listed
       (``hold:ratio_ber_pair0``).
     - none
   * - DS-3
     - The selection and constant-modulus figures at 7.9, 16 and 40 in
       section 4.1.2 and 4.1.3 are for the reset shift.
     - minor
     - Not fixed. The DC and selection parts of ``make analysis`` were not
       rerun with the rule's shifts. Listed (``in:dc_figures_ratio``).
     - none
   * - DS-4
     - Fine bits left by a shift above 16 let a coarser step carry
       E\ :sub:`a` below −2^34 on the negative rail, where it wrapped, and
       the bit-for-bit claim held only without such a history.
     - minor
     - The input mean's sum is clamped like E\ :sub:`c`, and the claim is
       limited to a shift that has stayed at 16 or below since reset or
       since DC removal was off.
     - ``unit_in`` (model match of every sample), no row drives the rail
       at a shift above 16
   * - DS-5
     - A lower shift written during gear 1 ran it on until the 18-bit
       count wrapped, up to 52,800 symbols at a shift of 11.
     - minor
     - Gear 1 ends on a count at or past its last value, stated in
       section 4.1.2 and in IN_DC.
     - ``unit_in`` (model match), no row writes the shift in gear 1
   * - DS-6
     - Shift 19 and the row above 512 cover ratios the input port cannot
       carry at 0.5 Msym/s.
     - minor
     - No change. The rate plan of the resampler chapter covers
       F\ :sub:`in` up to 640, and the 19th fraction bit costs three
       flops per estimate.
     - none (text)

The span at 288 input samples per symbol is checked by ``unit_in_span``
against the time constant of 2^S samples, and ``top_ratio288_idx0`` runs
with the shift of 18.

1.39 Review of the alias hold and the frequency step on the fill
----------------------------------------------------------------

Sections 2, 5.1 and 5.8 to 5.10 of the loops chapter, sections 2, 5.3
and 5.4 of the frame sync chapter, section 11.2 of the interface
specification and section 10.6 of the acquisition plan were reviewed from
the requirements and the chapters alone, on the first form of the alias
hold (marks for 1 to 6 Rs/128, a sticky check-error flag and a frequency
step from a held LOCK). The reviewer fitted periodic payloads to the fill
with a waveform model of quaternary 3RC at 16 samples per symbol. The
rows named below ran at testbench seed 1 unless stated, and the fixes
are those of the chapters after the review.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - FA-1
     - 0xE4 at the channel's frequency with a pattern hit by a dropout
       sets the sticky error flag, the relock reads the mark, and the
       frequency step moves the right lock to −Rs/64, where it reads as
       the fill, shows no mark and is released with wrong bytes.
     - blocker
     - A payload that repeats every eight symbols is released only after
       an exact sync match since the judgement before, and every moved
       payload repeats. E reflects the last sync match only and is
       cleared by ``sync_lost`` (frame sync chapter, section 5.3). The
       dropout case itself was not run (``sync:alias_period``).
     - model case ``fs_repeat_needs_exact_sync``
   * - FA-2
     - The held alias lock ends the timing steps of the round, so after
       the frequency step a late false timing point hangs in TRACK.
     - blocker
     - A frame lock ends the steps only once it is released
       (``fs_frames_held`` low, loops chapter, section 5.8).
     - none directly, no traced run reached the late point after a
       frequency step
   * - FA-3
     - A wrong inversion of the hypothesis lets VERIFY walk back to the
       alias, and the held lock then has no exit.
     - blocker
     - PLL and VERIFY after a frequency step hold the word with the FLL
       off, and an alias read again after the step of the round starts
       a new round (section 5.10). Letting the first report switch was
       not built (``sync:alias_hyp``).
     - ``unit_sync`` case ``freq_step_held``
   * - FA-4
     - Frames with F − L < 160 get no mark and deliver the fill at an
       alias with wrong bytes.
     - blocker
     - The repeat test of FA-1 holds them, as it needs no mark. They take
       no frequency step (``fs:alias_short_frame``).
     - ``accept_cold_fill_alias_short_idx1_seed8`` (FRAME_LEN 184), which
       delivered 202 wrong frames on the design before
   * - FA-5
     - The step on a held lock waits for LOCK, which adds 672 symbols to
       the bound of a lock held only by the alias.
     - major
     - The step is taken from CHECK at the first judgement after the
       SEARCH match, whose match sets E. The bound is restated as 2,474
       symbols from the entry to TRACK, 144 over the W path
       (acquisition plan, section 10.6, ``acq:fill_alias_bound``).
     - frame_bound at −0.61% of Rs, pair {5/16,6/16}, 30 dB, seeds 5 and
       8, framed at 3,195 and 3,196 symbols (run by hand)
   * - FA-6
     - A lock up to 4.69% of Rs from the channel was seen, so an error of
       7 is reachable and raised no mark.
     - major
     - Every nonzero error marks, 7 and 8 included, and the claim of a 4%
       limit is withdrawn. Errors of 7 and 8 take no step
       (``sync:alias_far``).
     - none, no run reached an error of 7
   * - FA-7
     - It is not stated whether the acquisition hold of frame search
       clears M0, M1, A and E.
     - minor
     - The hold is a restart of frame search and clears them with the
       counts (frame sync chapter, section 5.3).
     - none (text)
   * - FA-8
     - Section 5.1 gives no frequency hold in PLL after a frequency step,
       and the need of ``reg_step_enable`` on the held path is not
       stated.
     - minor
     - Table and text of section 5.1 take the exception, and section 5.10
       states that the held path needs ``reg_step_enable`` and that the
       lock otherwise stays held.
     - ``unit_sync`` (freq_hold and fll_en checked on every symbol)
   * - FA-9
     - Which alias 0xE4 reads as depends on its alignment, and the fill
       at +Rs/64 also decodes as 0xB1.
     - minor
     - Stated in section 5.10 of the loops chapter and in the interface
       specification, section 11.2.
     - none (text)

A second round read sections 3.7, 5.1 and 5.8 to 5.10 of the loops
chapter, sections 5.1 to 5.4 of the frame sync chapter, sections 11.1 to
11.3 of the interface specification and section 10.6 of the acquisition
plan on the design with the exact-match release and the frequency step
from a held CHECK, without simulation. The findings and their fixes are
listed in the table below. The rows named ran at testbench seed 1, and
the unit and model cases fail on the design before the fix.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - FB-1
     - Short frames (FRAME_LEN 184) at an alias: no mark and no latch,
       the patterns match within the tolerance, and the held lock keeps
       TRACK with no step due.
     - blocker
     - None. A held lock delivers no wrong byte, and the case is listed as
       a miss of the acquisition bound on the fill
       (``fs:alias_short_frame``).
     - not run
   * - FB-2
     - Fill at the channel's frequency with the 16-bit pattern 0x2D2C at
       tolerance 2 (or 24-bit 0xB4B4B0): the search takes a fill copy,
       the true pattern in the span sets R, and every frame is released
       wrongly framed.
     - blocker
     - A window off the check position that matches with fewer errors
       than every match of the lock replaces the candidate, and a
       repeating payload needs an exact match with no copy as good (frame
       sync chapter, sections 5.2 and 5.3, interface specification,
       section 11.1).
     - ``accept_cold_fill_copy16_idx1``, ``accept_cold_fill_copy24_idx1``
       (35 and 34 wrongly framed frames before, 33 and 34 right frames
       after), unit case fill_copy, model case
       ``fs_better_match_replaces``
   * - FB-3
     - 0xE4 at the channel's frequency: a burst on one pattern sets E, the
       frequency step moves the right lock to −Rs/64, and the next bit
       error in a span sets R and releases the fill with every byte wrong.
     - blocker
     - R needs 16 differing compared bits and a quarter of them, and E
       needs two inexact matches in a row (frame sync chapter, section
       5.3). A lock moved at a BER of 1e-3 stays held for the round
       (``sync:alias_period``).
     - unit case fill_repeat, model cases ``fs_repeat_counts_differing``
       and ``fs_alias_needs_two_inexact``; the burst chain itself not run
   * - FB-4
     - A latch set on 0xE4 is kept after the payload turns random, so an
       errored check soon after moves a right lock.
     - major
     - The latch is cleared 256 strobes after the count last stood at 64
       (loops chapter, section 5.10). A step within those 256 strobes is
       still possible and is listed (``sync:alias_latch_age``).
     - ``unit_sync`` (freq_step, freq_step_held keep the latch); the
       ageing itself not run
   * - FB-5
     - An alias alone in a retry round with a switch after the step
       misses 6,000 symbols.
     - major
     - Figures restated with the switch column (acquisition plan, section
       10.6), and the miss is listed (``acq:fill_alias_bound``).
     - none (text, computed)
   * - FB-6
     - A held lock at an alias error of 7 or 8 marks and is held, but no
       step moves it.
     - major
     - Such a held lock goes to SEARCH (loops chapter, section 5.10). With
       its patterns missing it still takes the timing steps and keeps
       TRACK (``sync:alias_far``).
     - ``unit_sync`` freq_step_held (fails before the change)
   * - FB-7
     - The letter A names both the confirmation flag and the alias flag.
     - major
     - The alias flag is G (frame sync chapter, section 5.3).
     - none (text)
   * - FB-8
     - The interface specification does not give the frequency step.
     - major
     - Section 11.4 of the interface specification gives its entries, its
       16 symbols, the word, the hold in PLL and VERIFY, the inversion, the
       new round on a second alias and the counters.
     - none (text)
   * - FB-9
     - After the frequency step the timing sits at the alias fit, so a
       lock off in both misses 6,000 symbols.
     - major
     - Figures restated (table plus 1,258 symbols) and the fill row of the
       interface specification, section 11.2, is split by where the round
       ends. Moving the timing with the step was not built
       (``acq:fill_step_late``).
     - none (text, computed)
   * - FB-10
     - Section 10.6 of the acquisition plan gives two sets of figures for
       one bound.
     - minor
     - One derivation kept, with the step at P + 1,232.
     - none (text)
   * - FB-11
     - The outcome of a restart and a mark in one clock, and the word
       "blind", are not stated.
     - minor
     - A restart wins over the mark, and the clears name the rows of the
       table (frame sync chapter, section 5.3).
     - none (text)
   * - FB-12
     - With TIM_INFO ``[12]`` clear the fill at an alias stays held, which
       the fill row of section 11.2 does not say.
     - minor
     - The row names the condition (interface specification, section
       11.2), and the case is listed (``fs:alias_no_exit_clear``).
     - none (text)

1.40 Review of the loop in LOST at a high Eb/N0 and the timing check
--------------------------------------------------------------------

Sections 3.3, 5.1, 5.3, 5.6 and 5.7 of the loops chapter were reviewed
from the requirements and the chapter, in a form that ran the loop in
every young LOST, waited for the timing lock as well and reloaded the
restored value on the LOST timeout. The reviewer checked the figures with
a model of the coasting-mean schedule and with the scales of the traced
cases. LT-1, LT-2, LT-6, LT-9 and LT-12 were fixed in the design or the
text, and the others are listed. The test column names the runs made.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - LT-1
     - Young locks at 30 dB and the early set of pair {5/16,6/16} missed
       the relock bound, and the young loop met the raised AGC gain at
       the return although its restore was already close to the rate.
     - blocker
     - Fixed for the 30 dB case. A young LOST runs its loop only when its
       mean lies 2^16 or more from the oldest entry, and the wait for
       the timing lock was dropped. Seeds 4 and 15 of pair {5/16,6/16}
       still miss (``acq:relock_early:pair1``, ``top_relock_early_idx1_s4``).
     - ``relock30_early`` 120 of 120, ``relock_early`` 48, 46 and 48 of 48,
       ``top_relock_30db_young_pair0`` and ``pair2``
   * - LT-2
     - The timeout reload did nothing after a settled LOST and put a
       young restore, up to 620 ppm off, back after the loop had
       corrected it.
     - major
     - Fixed. The timeout clears the loop after a LOST that pulled and
       keeps I after one that did not, whose I is still the restore.
     - ``unit_sync`` (timeout case), ``xcheck_sync``, bound checker
       ``a_lost_timeout_clear``
   * - LT-3
     - A lock on framed constant payload stays young and restores an H
       that carries 38 to 101 times the rate error of M.
     - major
     - Not fixed. Restoring M for a gated young lock was not built, and
       no relock row on framed constant payload was added. Listed
       (``sync:lost_young_rule``, ``sync:lost_loop_gated``).
     - none
   * - LT-4
     - A second loss soon after a relock from a settled LOST is young and
       ran the young loop at the raised gain.
     - major
     - Partly answered. The fill of that TRACK is the restore, so a second
       loss pulls only if its mean has moved 2^16 since the oldest entry.
       No double-dropout row was run. Listed (``sync:lost_second_loss``).
     - none
   * - LT-5
     - A loss on a lock flag with the signal present never arms the loop,
       because the carrier lock does not fall.
     - major
     - Not fixed. Seed 4 of the early set of pair {5/16,6/16} is such a
       loss. Listed (``sync:lost_armed_flag``).
     - ``top_relock_early_idx1_s4`` (fails, listed)
   * - LT-6
     - The timeout load left H at its LOST value, which the timing check
       of the next VERIFY then reads.
     - minor
     - Fixed with LT-2. The clear after a LOST that pulled sets H to 0,
       and after one that did not H still equals the restore.
     - ``unit_sync``, ``xcheck_sync``
   * - LT-7
     - A settled decision can restore an oldest entry that is still a copy
       of H for 256 to 320 ticks after k reaches 10.
     - minor
     - Not fixed. Listed (``sync:lost_young_rule``, RE-6).
     - none
   * - LT-8
     - The young boundary was given on the dropout start, not on the
       decision.
     - minor
     - Fixed in the text of section 5.7, which decides youth and the gap
       in the clocks of the decision. The 30 dB set is described by its
       dropout start.
     - none (text)
   * - LT-9
     - Section 5.1 and the relock table did not describe the loop of the
       design.
     - minor
     - Fixed in the text. Section 5.1 reads "pulls on carrier lock", the
       table row names the loop of a LOST that pulls, and every set was
       run again on the design.
     - ``relock_early``, ``relock30_early``, ``relock``
   * - LT-10
     - H, M and D each name two or three quantities in the chapter.
     - minor
     - Partly fixed. The move of the timing check is S_t and its step is
       D of section 5.8. The other names were not changed. Listed
       (``sync:chapter_symbols``).
     - none (text)
   * - LT-11
     - A commit in LOST, or a commit on the timeout tick, was not defined
       for the restored value.
     - minor
     - Fixed in the text of section 5.3. No value is held for the
       timeout any more, and a restart or commit clears the loop in any
       state, the timeout clock included.
     - ``unit_sync``
   * - LT-12
     - The traced figures of the 30 dB settled case did not match the
       case of the report.
     - minor
     - Fixed in the text. Section 5.7 quotes the traced restore −97,615
       and +1,307,079 of one run of ``top_relock30_idx2_report_s4``.
     - ``top_relock30_idx2_report_s4``

1.41 Review of the quiet flag and the long span of the loss statistic
---------------------------------------------------------------------

Sections 4.5 to 4.7 of the loops chapter and section 12 of the interface
specification were reviewed from the requirements and the chapters alone,
on the first version of the rule (a quiet mean over 32 symbols against
3/4 of the floor amplitude). The reviewer modelled the quiet mean after a
burst, burst-filled and guarded dropouts with a part law calibrated to
section 4.6, and the noise tail of the quiet mean. The findings and their
outcome are listed below. The rows named ran at testbench seed 1 unless
stated.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - LS-1
     - A single 50-sample burst on a held lock took the quiet mean below
       its level for about 13 symbols, so an episode of poor decisions that
       met a burst was still flagged, about one long episode in 29.
     - major
     - Fixed. The quiet mean skips the marks of a lone run, counted like
       the settling guard (32 strobes from the first mark, a new run at
       most every 513), and counts the other marks as zero.
     - ``top_blank_dropout_p10`` to ``_p48``, ``unit_sync``,
       ``xcheck_sync``, model test ``sync_loss_quiet``, the bad-input
       sweep of seeds 1 to 150
   * - LS-2
     - A dropout with every decided symbol marked adds nothing to any
       part, so neither span goes negative and the dropout is never
       flagged, and with few unmarked symbols the flag is often late.
     - major
     - Not fixed. The rule predates the quiet flag, which is set in such
       a dropout. A marked increment adding −T to the hold parts was not
       built. Listed (``sync:marked_dropout``).
     - ``top_blank_dropout_p10`` to ``_p48``, periods 12 and 24 on seeds
       1 to 6 (at most 229 symbols)
   * - LS-3
     - A dropout that meets a settling guard is flagged late with about
       1.2e-3 over all dropouts at a burst every 5,000 symbols.
     - major
     - Not fixed, and not from this change. Listed with the reviewer's
       figures (``sync:guard_late_flag``).
     - none
   * - LS-4
     - At 4 input samples per symbol the noise margin of the quiet mean
       is 3.4 rms on pair {9/16,10/16} at the level of 3/4.
     - major
     - Fixed. The level is 13/16 of the floor amplitude and the time
       constant 64 symbols. Section 4.6 gives the make hold-hw figures of
       every pair and the noise at 4 input samples per symbol (4.5 rms,
       3.9e-5 per dropout on that pair). The skewed tail was not computed
       (``sync:quiet_tail``).
     - ``make hold-hw``, ``+TEST=acq_noise +SPS=4 +CPS=20`` on each pair
   * - LS-5
     - One traced episode took half of the long span, so two close
       episodes drop the lock through it with every flag set.
     - major
     - Not fixed. The long span against T/2 was not built, and the
       episode rate on the bad-input channel was not measured. Listed
       (``sync:long_span_episodes``).
     - the bad-input sweep of seeds 1 to 150 and the four 60,000-symbol
       rows of the verifier
   * - LS-6
     - A fade that leaves part of the signal keeps q clear, and the text
       gives no depth at which the 256-symbol flag holds.
     - minor
     - Not fixed. Use case 2 defines a dropout as the signal gone. Listed
       (``sync:quiet_fade_depth``).
     - none
   * - LS-7
     - The bad-input figures at 7.87 dB and the rates at 8.00 dB use two
       design points.
     - minor
     - No change. The rates are those of the float 1e-3 point, and 7.87 dB
       is the Eb/N0 of the bad-input channel of the filed cases.
     - none (text)
   * - LS-8
     - The interface described the settling guard unlike section 4.7.
     - minor
     - Fixed in the interface specification, section 12.
     - none (text)
   * - LS-9
     - The clock of the first counted increment and of the part count were
       unclear.
     - minor
     - Fixed in section 4.5.
     - ``unit_sync`` (``track_hold_loss``, ``track_hold_quiet``)
   * - LS-10
     - q, H, T and L have other meanings in neighbouring sections.
     - minor
     - Not changed. Each section defines its symbols where it uses them.
     - none (text)
   * - LS-11
     - The relock figures predated the change.
     - minor
     - Run again. The relock set of ``make acq-trials`` relocks 120 of 120
       on the final rule, loss flagged within 183, 190 and 202 symbols,
       frame-synced data within 2,180, 2,288 and 2,137 symbols of the
       return. The ``relock_early`` set was not run again.
     - ``make acq-trials`` (relock set)
   * - LS-12
     - Three parts of −0.8 do not take the short span below zero.
     - minor
     - Fixed in section 4.6.
     - none (text)

1.42 Second review of the loop in LOST
--------------------------------------

Sections 3.3, 5.1, 5.3, 5.6 and 5.7 of the loops chapter were reviewed
again after the changes of section 1.40, against the first-round findings
and the requirements, with a model of the pull-out of the acquisition
error, of the AGC rise through a dropout and of the spread of S_t. The
table below gives one row for each new finding and for each first-round
finding whose status changed. The test column names the runs made on the
design after the change.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - LU-1
     - A dropout in the first 130 to 165 ticks of TRACK gives a gap below
       2^16, so the loop stays stopped, the restore keeps the acquisition
       error and the timeout kept it into SEARCH.
     - blocker
     - Partly fixed. The timeout of every young LOST now clears the
       timing loop, so the next search starts within the ±100 ppm of the
       cold starts. Arming the loop in every LOST that leaves TRACK
       within 320 ticks was tried and relocked the same count on the new
       set, so it was not taken. The misses are listed
       (``acq:relock_very_early:pair0`` to ``pair2`` and their rows).
     - ``relock_very_early`` 46, 48 and 47 of 48,
       ``relock30_very_early`` 48 of 48 each, ``top_relock_very_early_*``
       (s42, s46 and p2_s44 fail, listed)
   * - LU-2
     - At 30 dB and low input ratios the AGC rise was modelled at 22
       times, and the loop of a LOST that pulls would run at many times
       its gain.
     - major
     - Not fixed in the design. Section 5.7 gives the input ratio of the
       sets (5 samples per symbol) and the measured rise (5.8 times at
       30 dB over 500 symbols, still rising at the return). The AGC moves
       once per sample, so the rise is smaller at 4 samples per symbol
       and larger at middle ratios (9.3 times at 12). 20 dB and 288
       samples per symbol were not run. Listed
       (``sync:lost_pull_high_snr``).
     - ``relock30_early`` and ``relock30_very_early`` at ``+SPS=4``, 24
       per pair: 72 of 72 each. ``relock30_early`` at ``+SPS=12``, 8
       per pair: 24 of 24, with an AGC rise of 9.3 times
   * - LU-3
     - After a restart neither check applied, and seed 4 of pair
       {5/16,6/16} entered TRACK on a slipping instant.
     - major
     - Fixed for the frequency move. A window after a restart fails the
       round to SEARCH when ΔA lies outside ±2^21, four times the limit.
       Seed 4 (8.2 times) now fails its first round and relocks 2,859
       symbols after the return. No timing bound was added after a
       restart, because the last 64 ticks of seed 4 moved only 20.5·D.
     - ``top_relock_early_idx1_s4``, ``unit_sync`` (``verify_drift``),
       ``threshold``, ``relock_early``
   * - LU-4
     - The timing limit of 24·D passes a slip of 0.07 symbol and lies
       close to the 21.4·D of good locks.
     - major
     - Not fixed. A direct measure of the instant offset was not built.
       Listed (``sync:verify_timing_margin``).
     - none
   * - LU-5
     - False restarts were not bounded, and "the checks never reject a
       lock" was false.
     - minor
     - Text fixed in section 5.6, which now says that the checks can
       fail a round and gives the default window of 256 ticks. The rate
       of false restarts was not counted. Listed
       (``sync:verify_timing_margin``).
     - ``threshold`` 40, 40 and 40 of 40
   * - LU-6
     - "A LOST that pulled" named both the class and a LOST whose loop
       ran, and the timeout clear differed between the two.
     - minor
     - Fixed. The timeout clear follows the class of the lock (young or
       settled), stated once in section 5.3, and section 5.7 says that
       pulling is a class fixed at the decision.
     - ``unit_sync``, bound checker ``a_lost_timeout_clear``
   * - LU-7
     - The gap bound is a fixed 2^16 step LSBs, while D follows the input
       ratio.
     - minor
     - Not fixed. The bound is 48.8 ppm of clock error at 5 samples per
       symbol and 61 ppm at 4. Listed (``sync:lost_gap_scale``).
     - none
   * - LU-8
     - Section 5.6 did not say whether the LOST windows use the checks,
       and gave the span as 64 and as 63 ticks.
     - minor
     - Fixed in the text. The LOST windows use neither check and never
       restart, and the span is ticks N − 63 to N − 1.
     - none (text)
   * - LT-1
     - The early set of pair {5/16,6/16} missed seeds 4 and 15.
     - blocker
     - Partly fixed. Seed 4 relocks with the fix of LU-3. Seed 15 still
       misses on frame search (``acq:relock_early:pair1``).
     - ``relock_early`` 48, 47 and 48 of 48, ``top_relock_early_idx1_s4``
   * - LT-2
     - A young LOST that did not pull kept its restore into SEARCH.
     - major
     - Fixed with LU-1.
     - ``unit_sync``, ``xcheck_sync``
   * - LT-5
     - A loss with the carrier lock high never arms the loop.
     - major
     - Not fixed. Seed 4 no longer depends on it, and seed 44 of pair
       {9/16,10/16} of the new set is such a loss. Listed
       (``sync:lost_armed_flag``).
     - ``top_relock_very_early_p2_s44`` (fails, listed)
   * - LT-7
     - The oldest entry stays an H copy for 256 to 320 ticks after k
       reaches 10.
     - minor
     - Fixed in the text of section 5.7. The rule is unchanged
       (``sync:lost_young_rule``).
     - none (text)
   * - LT-10
     - D and M named the frequency move and mark of section 5.6 next to
       the step D and the coasting mean M, and section 5.3 used k for a
       clock.
     - minor
     - Fixed in section 5.6 (A_m and ΔA) and 5.3 (clock n). H and the
       detector D keep two meanings (``sync:chapter_symbols``).
     - none (text)
   * - LT-11
     - A commit of the input ratio might reach SEARCH with I kept in step
       LSBs of the old D.
     - minor
     - Fixed in the text of section 5.3. A change of the CIC factor, the
       half-band mode, the Farrow step or the index pair raises
       ``reg_commit_acq``, which clears the loop.
     - none (text)
   * - LT-12
     - The walk quoted for ``top_relock30_idx2_report_s4`` differed from the
       case of the change.
     - minor
     - Fixed in the text. Section 5.7 no longer quotes the walk and gives
       the relock of the row on the design.
     - ``top_relock30_idx2_report_s4``

1.43 Third review of the loop in LOST
-------------------------------------

Sections 3.3, 4.8, 5.1, 5.3, 5.6 and 5.7 of the loops chapter and the state
table of the acquisition plan were reviewed a third time after the changes
of section 1.42, against the second-round findings and the requirements.
The reviewer checked the figures with a model of the frequency limits
against the input ratio, of the AGC rise under two per-sample laws fitted
to the measured 5.8 times, of the removal of the acquisition error by a
critically damped loop and of the budget of the timeout path. No design
change follows from the review in this version. Each row names the place
in the final text that answers the finding, or the known issue that lists
it, and no case of the review was run on the design.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - LV-1
     - Pair {4/16,5/16} at 9.13 dB, +100 ppm, TRACK entered with I about
       450,000 step LSBs off and a dropout 60 ticks later: the gap stays
       below 2^16, the restore is about 324 ppm off and no LOST window
       passes. The timeout path needs 1,320 ticks before frame search,
       so it meets 3,000 symbols only for a timeout of at most 1,118 to
       1,175 ticks and a median round, and never with the worst cold
       starts of 3,193 to 4,729 symbols.
     - blocker
     - Not fixed in this version. Replacing a young restore larger than
       100 ppm (2.56e−2·D step LSBs) by zero, and arming the loop on the
       first LOST verify window whose peak sum is zero or more, were
       proposed and not built. Listed (``acq:relock_very_early:pair0``,
       ``sync:lost_armed_flag``).
     - ``relock_very_early`` 46, 48 and 47 of 48 (section 5.7), the
       timeout budget is the reviewer's model, not run
   * - LV-2
     - Seed 15 of pair {5/16,6/16} needed more than 2,924 symbols of frame
       search with the loops locked, and the worst relock of the others
       (2,859 symbols) leaves 141 symbols, less than one 512-symbol frame.
       The sync length, tolerance and frame length of the sets are not
       stated.
     - blocker
     - Not fixed in this version. Seed 15 was not traced, and the set was
       not run at 16 and 64 bits or at a traceback depth of 96. Listed
       (``acq:relock_early:pair1``).
     - ``relock_early`` 47 of 48 on pair {5/16,6/16}
       (``top_relock_early_idx1_s15`` fails, listed)
   * - LV-3
     - The limits 2^19 and 2^21 are fixed NCO LSBs per input sample, so
       they are 0.125 and 0.500% of Rs at 10.25 samples per symbol and
       3.52 and 14.1% at 288, where the whole ±2% range (298,262 LSBs)
       lies inside 2^19. At 4 samples per symbol they are 20% tighter
       than at the 5 of the sets.
     - major
     - Not fixed in this version. Scaling both limits at commit
       (N_cic·N_hb·D/2^3 and four times that) was proposed and not
       built. Listed (``sync:verify_freq_scale``).
     - none (reviewer's model, not run)
   * - LV-4
     - A good lock of pair {5/16,6/16} that fails the narrow frequency
       limit in window 1 and then slips as seeds 16 and 27 did (S_t of
       −33.2·D and −30.2·D) passes window 2 and enters TRACK on the slip,
       because the timing check is skipped after a restart. A round that
       switches in window 1 takes the same path.
     - major
     - Not fixed in this version. The 24·D limit in the window after a
       restart was proposed and not built. Listed
       (``sync:verify_restart_timing``).
     - none (reviewer's model, not run)
   * - LV-5
     - Pair {9/16,10/16} at 30 dB, young loss with a gap of 2^16 or more,
       8 to 16 input samples per symbol: the AGC rise exceeds the tested
       5.8 times from just above 5 to 61 samples per symbol, 8.2 to 15.8
       times for a constant slew and 6.7 to 9.7 times for a first-order
       AGC at 6 to 16.
     - major
     - Not fixed in this version. Listed with the reviewer's figures
       (``sync:lost_pull_high_snr``).
     - ``relock30_early`` at ``+SPS=12``, 24 of 24 (section 5.7), the
       other ratios are the reviewer's model, not run
   * - LV-6
     - A commit of the symbol rate or the index pair enters SEARCH with a
       clear, and the threshold cold starts frame at worst at 4,220,
       4,729 and 3,193 symbols, over the 3,000 symbols that use case 4
       takes from use case 2. The use of the timing step of STEP is then
       not shown.
     - major
     - Not fixed in this version. Which commits go through STEP and which
       through SEARCH is not stated, and the reconfiguration relock was
       not run at the threshold. Listed (``acq:commit_relock``).
     - none (reviewer's reading of the text)
   * - LV-7
     - Four result placeholders stood in sections 5.6 and 5.7, among them
       the very-early set and the 30 dB cold starts.
     - major
     - Answered by the final text. Section 5.7 gives the counts, flag
       times and worst relocks of ``relock_very_early`` and
       ``relock30_very_early``, the 4 and 12 samples per symbol runs and
       the ``relock_early`` result, and section 5.6 gives the 30 dB cold
       starts (40 of 40 on each pair). The spread of S_t in the 30 dB
       rounds is not given, which is listed
       (``sync:verify_timing_margin``).
     - the sets named in sections 5.6 and 5.7
   * - LV-8
     - The acquisition plan keeps the timing integrator after every LOST
       timeout, names only the frequency check in the VERIFY exit and
       fails a round only on a second report, against sections 5.3 and
       5.6 of the loops chapter.
     - minor
     - Not fixed in this version. Listed (``acq:plan_verify_rules``).
     - none (text)
   * - LV-9
     - "A young lock at 30 dB has a small acquisition error" stands next
       to 30 dB gaps of up to 527,667.
     - minor
     - Not fixed in this version. The spread of I at TRACK entry at 30 dB
       was not measured. Listed (``sync:lost_pull_high_snr``).
     - none (text)
   * - LV-10
     - The 4 times gross bound has no ΔA of good locks that moved in both
       windows, and the order of a strong report and a pass on the same
       last tick after a restart is not given.
     - minor
     - Not fixed in this version. Listed (``sync:verify_gross_bound``).
     - none (text)
   * - LV-11
     - Section 5.3 called every settled restore a copy of M, although the
       oldest entry is still an H copy for 256 to 320 ticks after k
       reaches 10.
     - minor
     - Answered by the final text. Section 5.3 calls the kept I the oldest
       history entry, and section 5.7 says that this entry is still a copy
       of H for those ticks.
     - none (text)
   * - LV-12
     - The AGC paragraph cited a section 1.43 of the design review that did
       not exist.
     - minor
     - Answered by the final text. Section 5.7 cites section 1.42, where
       the model of the AGC equilibrium stands. The 2.8 times at 288
       samples per symbol is a model figure, and section 5.7 says that
       288 samples per symbol was not run.
     - none (text)

1.44 Third review of the alias hold and the frame candidate
-----------------------------------------------------------

Sections 2 and 5 of the frame sync chapter, section 5.10 of the loops
chapter, section 11 of the interface specification and section 10.6 of the
acquisition plan were reviewed a third time after the changes of section
1.39, on the better-match replacement of the candidate, the counted repeat
test, the tie flag and the aging alias latch. The reviewer had no
simulation of the design and checked the figures with binomial sums and
with a bit-level model of the rules of sections 5.2 and 5.3 of the frame
sync chapter on an ideal decided stream at the channel's frequency. No
design change follows from the review in this version, so every row is
listed as a known issue, and no case of the review was run on the design.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - FC-1
     - Pair {5/16,6/16}, fill at e = +2, 30 dB, L = 32, t = 2, F = 184:
       no mark and no latch, the patterns match with 2 errors, G stays
       clear because no judgement fails on marks, and every lock flag
       stays high, so TRACK is kept without frames and without an exit.
       This holds for every L with F − L below about 146 to 160 bits.
     - blocker
     - Not fixed in this version. Setting G at a judgement that fails the
       repeat test while E = 2, or refusing F − L < 160 with TIM_INFO
       ``[12]`` set, was proposed and not built. Listed
       (``fs:alias_short_frame``).
     - none (reviewer's model, not run)
   * - FC-2
     - Fill at the channel's frequency, 30 dB, L = 16, t = 0, pattern
       0x2D2D (the fill 0xB4 read from bit 2), F = 104: a fill copy is
       taken with B = 0, the true pattern only sets Y and sets R against
       the fill at the copy, the judgement passes and every later frame
       is delivered wrongly framed. The model finds the same for
       F = 72 to 128 (0x2D2D), 72 to 160 (0x6969) and at L = 32, t = 4,
       F = 112 and 144.
     - blocker
     - Not fixed in this version. Refusing a candidate within t of the
       bits 8 or 16 earlier, or leaving windows near a match out of the
       repeat test, was proposed and not built. Listed
       (``fs:copy_tie``).
     - none (reviewer's model, not run)
   * - FC-3
     - Fill, L = 16, t = 2, pattern 0x2D2C, BER 1e-2: a lucky exact check
       takes B of the fill copy to 0 before the true pattern replaces it
       (1.5e-3 per cold start, 1.6e-5 at 1e-3), T is set while the fill
       lasts, and when random data follows the copy flywheels up to 15
       wrongly framed frames as accepted.
     - major
     - Not fixed in this version. Keeping the larger error count of the
       last two matches in B, and clearing A on a better window off the
       check position, were proposed and not built. Listed
       (``fs:copy_lock_in``).
     - none (reviewer's model, not run)
   * - FC-4
     - Random payload, L = 16, F − L = 40, 30 dB: C = 0, so the first
       judgement needs Y clear, and Y is set with 9.7e-3, about 500 times
       the 2e-5 of section 11.2. Other lengths reach 3.8e-5 to 3.9e-3.
     - major
     - Not fixed in this version. A frame-to-frame repeat test for spans
       under 128 bits was proposed and not built. Listed
       (``fs:release_short_span``).
     - none (reviewer's model, not run)
   * - FC-5
     - Pair {5/16,6/16}, 0xE4 at the channel's frequency, L = 32, t = 2,
       marks present: two errored checks in a row move the right lock
       after about 1,000 frames at BER 1e-3, 17 frames at 1e-2 and 6
       frames at L = 64 and 1e-2, and the moved lock has no way back in
       the round.
     - major
     - Not fixed in this version. Counting in E only matches with the
       same nonzero error vector was proposed and not built. Listed
       (``sync:alias_period``, ``sync:alias_latch_age``).
     - none (reviewer's model, not run)
   * - FC-6
     - Section 11.4 of the interface specification conditions the step on
       STATUS.FRM_HELD, which is clear in CHECK, while the step is taken
       in CHECK at P + 1,232. A model built from section 11.4 steps 512
       symbols later.
     - major
     - Not fixed in this version. Listed (``fs:alias_held_status``).
     - none (text)
   * - FC-7
     - Pair {5/16,6/16}, fill, NCO at channel + 7·Rs/128, L = 32, t = 2,
       alias patterns beyond t: E stays 0, the two timing steps run and
       TRACK is then kept with no frame and no LOST.
     - major
     - Not fixed in this version. Clamping the frequency integrator below
       3.47% of Rs plus the Doppler margin was proposed and not built.
       Listed (``sync:alias_far``).
     - none (reviewer's model, not run)
   * - FC-8
     - The step time P + 1,232 holds for L = 32 only. It is P + 192 + F +
       L/2, so at L = 64 every alias figure of section 10.6 is 16 symbols
       later (5,932 instead of 5,916 at T = 96 with a switch).
     - minor
     - Not fixed in this version. Listed (``acq:fill_alias_bound``).
     - none (text)
   * - FC-9
     - The alias-held retry round with a VERIFY restart and a switch after
       the step frames by 6,108 symbols at T = 64 and 6,172 at T = 96,
       over 6,000, and is missing from section 10.6.
     - minor
     - Not fixed in this version. Listed with the figures
       (``acq:fill_alias_bound``).
     - none (text)
   * - FC-10
     - A replacement in LOCK leaves unstated whether the open frame is cut
       or completed, whether ``fs_ev_frame_lock`` pulses on LOCK to LOCK
       with checks of 0, and whether a miss breaks the row of E.
     - minor
     - Not fixed in this version. Listed (``fs:replace_outcomes``).
     - none (text)

2. Status
=========

The status column gives the result of ``make test`` on the current design.
A known issue is a test listed in ``dv/known_issues.txt``. The acquisition
statistics are measured by ``make acq-trials`` at 30 dB and at the
threshold Eb/N0.
