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
     - unit passes, top known issue
   * - DR-03
     - An impulse blanker tied to a frozen AGC can blank every sample for
       good after a level step.
     - serious
     - Detection on the gained sample, and a blanking run longer than the
       programmed maximum ends blanking and locks detection out while the
       AGC follows.
     - ``unit_in`` (level-step cases), ``top_e2e_level``
     - unit passes, top known issue
   * - DR-04
     - Legal input bursts after a gap in ``s_axis_tvalid`` deliver symbols
       every 16 clocks, which a 17-clock matched filter cannot follow.
     - serious
     - 128 on-time products on 8 multipliers in 16 clocks, early and late
       on a ninth, an elastic buffer with an asserted bound.
     - ``unit_mf``, ``unit_det`` (16-clock symbols), ``top_e2e_gaps``
     - units pass, top known issue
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
     - unit passes, top known issue
   * - DR-07
     - Frames cut by overflow, loss of lock, a commit or the soft reset
       lacked ``tlast``, and the soft reset withdrew ``tvalid``.
     - serious
     - One byte held back, a frame admitted with two entries free, truncated
       frames counted, FIFO read side and output stage outside the soft
       reset.
     - ``unit_fs`` (overflow and cut cases), ``top_e2e_stall``,
       ``top_e2e_resets``
     - unit passes, top known issues
   * - DR-08
     - A committed change of traceback depth dropped or repeated up to 64
       symbols.
     - serious
     - Depth latched per block, a change restarts traceback and frame
       search and suppresses output until TB+32 columns are written.
     - ``unit_det`` (depth commits), ``unit_fs`` (restart case),
       ``top_e2e_trellis``
     - units pass, top known issue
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
       for the coarse and fine search. Its verify statistics are not used
       yet.
     - ``analysis_fll.py`` and ``analysis_acq.py`` in the model,
       ``unit_srch``, ``make acq-trials``
     - confirmed, 1.0 to 2.2% rms (``make analysis``); with the search,
       120 of 120 cold starts at 30 dB (``make acq-trials``); verify
       statistics not used yet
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
     - not built yet (rule in the interface specification)
     - open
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

2. Status
=========

The status column gives the result of ``make test`` on the current design.
A known issue is a test listed in ``dv/known_issues.txt``. The acquisition
statistics are measured by ``make acq-trials`` at 30 dB Eb/N0 only.
