Unit interfaces
---------------

The receiver's symbol interval n starts T/2 after the transmitter's symbol
start nT, because the truncated phase pulse takes the central 2T of the 3RC
phase pulse. Sample k of the four in a symbol lies nominally at
(k + 1/2)T/4 within that interval.

Every stream between units is a one-cycle valid strobe with its data and
tags, with no ready, delivered in order. Widths are the localparams of
``pcpm_defs.vh``. Signed values are two's complement. A unit drives its
outputs from flops unless a row says otherwise. Each unit takes ``clk`` and
``rst_n``, the datapath reset (asserted by either the chip reset or the
soft reset). ``pcpm_fs`` also takes ``chip_rst_n`` for its output side, and
``pcpm_reg`` takes ``chip_rst_n`` as its own ``rst_n``.

The symbol index U (0 to 3) names the symbol alpha = 2U - 3. A symbol pair
index is ``{U(n-1), U(n)}``. A trellis state index is ``{label[1:0],
U(n-1)}``, and a branch index is ``{state[3:0], U(n)}``. Hypothesis A
(index 0) uses waveform bank ``parity`` for a symbol of parity ``parity``,
and hypothesis B (index 1) the other bank. Bank b holds the waveforms of
index h_b, where h_0 and h_1 are the first and second index of the pair.

The stream signals are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Signal
     - Width
     - Meaning
   * - ``in_valid``, ``in_i``, ``in_q``
     - 1, 16, 16
     - Conditioned sample after DC removal, AGC and blanking. At most one
       strobe in any 4 clocks.
   * - ``in_blank``
     - 1
     - The sample was blanked (it is zero).
   * - ``rsmp_valid``, ``rsmp_i``, ``rsmp_q``
     - 1, 16, 16
     - Farrow output at 4 samples per symbol. At most two strobes per input
       sample and at least one idle clock between strobes.
   * - ``rsmp_sym_phase``, ``rsmp_parity``
     - 2, 1
     - Sample position in its symbol (0 opens the symbol) and the symbol's
       parity. The parity toggles when the phase wraps from 3 to 0.
   * - ``rsmp_sym_start``
     - 1
     - ``rsmp_valid`` with phase 0. It marks the symbol boundary used by
       the commit.
   * - ``rsmp_blank``
     - 1
     - A blanked input sample lies in the span of this output (resampler
       chapter, section 8.2). Low without ``rsmp_valid``.
   * - ``nco_valid``, ``nco_i``, ``nco_q``, ``nco_sym_phase``, ``nco_parity``
     - 1, 16, 16, 2, 1
     - Derotated sample with the tags of the resampler output, after a fixed
       latency.
   * - ``nco_blank``
     - 1
     - ``rsmp_blank`` of the sample, with the same latency as its tags.
   * - ``mf_valid``, ``mf_hyp``, ``mf_prev_sym``, ``mf_corr_re``,
       ``mf_corr_im``
     - 1, 1, 2, 4x18, 4x18
     - One beat carries the four correlations Z(U(n-1) = ``mf_prev_sym``,
       U(n) = 0..3) of hypothesis ``mf_hyp``, element U(n) in bits
       ``[18*U(n) +: 18]``. A symbol produces eight beats, the four of
       the selected hypothesis in ``mf_prev_sym`` order and then those of
       the other. The selection is ``sync_hyp_sel`` as it is two clocks
       before the first beat. ``mf_last`` marks the eighth beat.
   * - ``mf_sym_id``
     - 8
     - Symbol tag, counting matched-filter symbols modulo 256. Bit 0
       always equals the symbol's parity, so a number is skipped when a
       dropped symbol has put the count out of step. It goes with the symbol
       through ``pcpm_ssp`` and ``pcpm_vit``, which take the parity from it,
       and comes back with the tentative decision. A commit does not
       restart the count.
   * - ``mf_sym_blank``
     - 1
     - The symbol has a flagged sample among its four (matched filter
       chapter, section 4.4). Held on all eight beats.
   * - ``vit_tent_valid``, ``vit_tent_sym_id``, ``vit_tent_pair``,
       ``vit_tent_phase``, ``vit_tent_hyp``
     - 1, 8, 4, 4, 1
     - Tentative decision at depth D for symbol ``vit_tent_sym_id``: the
       decided pair index, the survivor phase of its predecessor state
       (the phase used in that branch's metric) and the hypothesis.
   * - ``mf_dec_*``
     - 18 per part
     - On-time, early and late correlations of the decided pair with the
       decision's tag and phase passed through. Early pairs each reference
       sample with the received sample one step before, late with one
       step after.
   * - ``mf_dec_blank``
     - 1
     - With ``mf_dec_valid``: a sample from base − 1 to base + 4 of the
       decided symbol is flagged.
   * - ``ssp_bm_valid``, ``ssp_bm_hyp``, ``ssp_bm_sym_id``, ``ssp_bm``
     - 1, 1, 8, 64x18
     - All 64 branch metrics of one hypothesis for one symbol, branch b in
       bits ``[18*b +: 18]``, signed.
   * - ``vit_surv_phase_a``, ``vit_surv_phase_b``
     - 16x4 each
     - Survivor phase of each state of each hypothesis, state s in bits
       ``[4*s +: 4]``. The two low bits of each equal the state's label.
   * - ``vit_acs_done``, ``vit_acs_hyp``
     - 1, 1
     - Strobe when the survivor phases of hypothesis ``vit_acs_hyp`` have
       been updated for the last symbol given to the ACS.
   * - ``ssp_dec_valid``, ``ssp_yon_*``, ``ssp_ye_*``, ``ssp_yl_*``
     - 1, 18 per part
     - Y_on, Y_e and Y_l: the decided correlations rotated by
       exp(-j 2 pi phase / 16), with Y_e also rotated by exp(-j dR) and Y_l
       by exp(+j dR), where dR is the tilt ramp step of one sample.
   * - ``ssp_dec_blank``
     - 1
     - ``mf_dec_blank`` of the result, with ``ssp_dec_valid``. The loops and
       the Eb/N0 moments skip a symbol with this mark (loops chapter,
       section 4.7).
   * - ``ssp_srch_valid``
     - 1
     - Symbol tick, once per symbol.
   * - ``ssp_rot_valid``, ``ssp_rot_sym_id``, ``ssp_rot_re``,
       ``ssp_rot_im``
     - 1, 8, 64x18 each
     - Both rotation banks of one symbol are complete. The re and im buses
       show bank ``srch_rot_bank``, entry 16l + 4a + U in bits
       ``[18*e +: 18]``, straight from the bank registers.
   * - ``ssp_rot_blank``
     - 1
     - ``mf_sym_blank`` of the symbol on ``ssp_rot_sym_id``.
   * - ``srch_rot_bank``
     - 1
     - Bank that ``pcpm_srch`` reads, 0 for hypothesis A.
   * - ``srch_done``, ``srch_index``, ``srch_hyp``, ``srch_contrast``
     - 1, 4, 1, 36
     - End of a search dwell: the best trellis, its hypothesis and its
       score less the mean of the scores.
   * - ``srch_inc_valid``, ``srch_peak_inc``, ``srch_res_inc``
     - 1, 20, 20
     - Verify increments of the search unit, once per symbol, signed, used
       by the controller's verify and hold statistics.
   * - ``srch_inc_blank``
     - 1
     - With ``srch_inc_valid``: the symbol of the increments came with
       ``ssp_rot_blank``.
   * - ``vit_res_valid``, ``vit_res_winner``, ``vit_res_margin``
     - 1, 1, 24
     - At the end of each resolver window, the winning hypothesis and the
       accumulated difference of the best-metric increments, signed,
       positive when hypothesis B is ahead.
   * - ``vit_metric_valid``, ``vit_metric_inc``
     - 1, 20
     - Once per symbol, the growth of the selected hypothesis's best metric.
   * - ``vit_metric_sym_id``
     - 8
     - With ``vit_metric_valid``: the tag of the symbol whose growth it is.
   * - ``vit_sym_valid``, ``vit_sym``
     - 1, 2
     - Decoded symbol index, in time order.
   * - ``vit_sym_restart``
     - 1
     - The decoded stream restarts. The next symbol does not follow the last
       one, so frame search starts again.

The control signals from the acquisition controller are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Signal
     - Width
     - Meaning
   * - ``sync_state``
     - 3
     - Acquisition state, encoded as in ``pcpm_defs.vh``.
   * - ``sync_dc_freeze``
     - 1
     - Hold the DC estimate (PLL state onward).
   * - ``sync_pll_en``
     - 1
     - Close the phase loop.
   * - ``sync_srch_mode``, ``sync_srch_start``
     - 2, 1
     - Grid of the next search dwell (0 off, 1 coarse, 2 fine) and the
       strobe that starts it.
   * - ``sync_freq_load``, ``sync_freq_word``
     - 1, 32
     - Strobe that loads the NCO frequency integrator with the word.
   * - ``sync_gear``
     - 1
     - 0 selects the acquisition gains, 1 the tracking gains.
   * - ``sync_freq_hold``
     - 1
     - Hold the NCO frequency integrator (LOST).
   * - ``sync_loop_clear``
     - 1
     - Strobe that clears the carrier loop integrators and the NCO phase.
   * - ``sync_timing_corr``
     - 26
     - Signed correction added to the Farrow step, in step LSBs. It is
       positive when the samples are early, so the step grows.
   * - ``sync_slip``
     - 1
     - Strobe that slips the symbol phase by one sample.
   * - ``sync_hyp_sel``
     - 1
     - Selected hypothesis.
   * - ``sync_out_en``, ``sync_lost``
     - 1, 1
     - Output enabled (TRACK), loss of lock declared (LOST).
   * - ``fs_hunt_long``
     - 1
     - From ``pcpm_fs`` to ``pcpm_sync``: frame search has tested a frame
       of decoded symbols in TRACK without a match. It starts the timing
       step of the acquisition (STEP). ``pcpm_sync`` also reads
       ``fs_state`` bit 1 (LOCK or FLYWHEEL) and ``qm_pn_sync``, either of
       which ends the steps of the round.

The commit strobes from ``pcpm_reg`` all last one cycle. ``reg_commit``
comes with every commit. ``reg_commit_acq`` comes with it when the rate or
index pair changed, ``reg_commit_frame`` when the bit map, sync pattern,
sync settings or frame length changed, and ``reg_commit_trellis`` when the
traceback or tentative depth changed.

The quality monitor and the capture memory take their inputs from the
streams above and from the acquisition and frame state. Their own signals
are listed below. Register fields reach them as ``reg_`` wires named after
the field, and the one-clock pulses ``reg_qm_cfg_wr``, ``reg_pn_cfg_wr``,
``reg_pn_clear``, ``reg_pn_resync``, ``reg_cap_arm``, ``reg_cap_trigger``
and ``reg_cap_stop`` come in cycle A+1 of the write that causes them.
``reg_pn_cfg_wr`` comes with a write to PN_CFG, PN_TAPS or PN_LOSS.

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Signal
     - Width
     - Meaning
   * - ``qm_ebn0``, ``qm_ebn0_valid``, ``qm_ev_ebn0``
     - 16, 1, 1
     - Eb/N0 estimate in signed Q8.8 dB, its valid flag and the update
       strobe.
   * - ``qm_pn_sync``, ``qm_ev_pn_sync``, ``qm_ev_pn_loss``
     - 1, 1, 1
     - PN tester in sync, and the strobes of entering and losing sync.
   * - ``reg_pn_snapshot``
     - 1
     - From ``pcpm_reg``: the setup cycle of a PN_BITS_LO read.
       ``pcpm_qm`` copies its live counters into the snapshot at the end
       of that cycle.
   * - ``qm_pn_bits_live``
     - 32
     - Low word of the live bit counter, read by PN_BITS_LO.
   * - ``qm_pn_bits_snap``, ``qm_pn_errs_snap``, ``qm_pn_loss_snap``
     - 48, 48, 32
     - The PN snapshot.
   * - ``reg_cap_rd_req``, ``reg_cap_rd_addr``
     - 1, 12
     - From ``pcpm_reg``: read of the capture memory, one pulse in the
       first cycle of the access phase of an accepted CAP_DATA read. It is
       accepted only while ``cap_state`` shows IDLE or DONE in that cycle.
   * - ``cap_rd_valid``, ``cap_rd_data``
     - 1, 32
     - The word read, exactly one cycle after ``reg_cap_rd_req``.
       ``cap_rd_data`` comes from the memory macro through a multiplexer,
       not from a flop, and is zero while ``cap_rd_valid`` is low.
   * - ``cap_state``, ``cap_wrapped``, ``cap_oldest``, ``cap_trig_addr``
     - 2, 1, 12, 12
     - Capture state and the fields of CAP_STATUS and CAP_TRIG_ADDR.
       ``cap_wrapped`` and ``cap_oldest`` are formed from flops through an
       incrementer, not driven by flops.
   * - ``cap_ev_done``
     - 1
     - Strobe on entering DONE.
