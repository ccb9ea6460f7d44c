==============================================
pcpm_sync timing loop, lock and acquisition
==============================================

1. Design
=========

``pcpm_sync`` closes the symbol timing loop, judges carrier, timing and
trellis lock, and runs the acquisition controller that steers the carrier
loops, the symbol phase and the hypothesis. Everything in it runs on symbol
strobes from ``pcpm_ssp`` and ``pcpm_vit``. It has four parts:

* ``pcpm_sync``: carrier lock value, trellis lock gating and the wiring.
* ``pcpm_sync_tloop``: early-late timing detector and proportional-integral
  loop filter.
* ``pcpm_sync_lock``: windowed mean with hysteresis, used three times.
* ``pcpm_sync_ctrl``: acquisition state machine, sequencing of the
  frequency search, frequency loads and resolver handling.

All values are two's complement. ⌊x⌋ is the floor, so an arithmetic right
shift of a negative value rounds toward −∞. sat_n() limits to the range of
an n-bit signed value.

2. Ports
========

The ports are listed below. The streams and controls are those of the unit
interfaces document.

.. list-table::
   :header-rows: 1
   :widths: 30 6 8 56

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``, ``rst_n``
     - in
     - 1, 1
     - Clock and datapath reset, active low
   * - ``reg_enable``, ``reg_acq_restart``, ``reg_commit_acq``
     - in
     - 1, 1, 1
     - Enable, restart strobes (section 5.2)
   * - ``reg_tim_kp_acq``, ``reg_tim_ki_acq``, ``reg_tim_kp_trk``,
       ``reg_tim_ki_trk``
     - in
     - 5 each
     - Timing loop shifts
   * - ``reg_coarse_step``, ``reg_fine_step``
     - in
     - 16, 16
     - Grid steps of ``pcpm_srch`` in 2^−16 cycle per symbol
   * - ``reg_pll_dwell``, ``reg_verify_win``, ``reg_lost_timeout``,
       ``reg_lost_win``, ``reg_fll_settle``
     - in
     - 16 each
     - Dwell lengths and the FLL settle time in symbols
   * - ``reg_verify_peak``, ``reg_verify_res``
     - in
     - 16, 16
     - Verify thresholds of the committed index pair, unsigned
   * - ``reg_car_win``, ``reg_tim_win``, ``reg_trl_win``
     - in
     - 4 each
     - Lock windows, log2 symbols
   * - ``reg_car_on``, ``reg_car_off``, ``reg_tim_on``, ``reg_tim_off``,
       ``reg_trl_on``, ``reg_trl_off``
     - in
     - 16 each
     - Lock and unlock thresholds, unsigned
   * - ``reg_res_switch``
     - in
     - 16
     - Resolver margin that switches the hypothesis
   * - ``reg_hold_enable``, ``reg_hold_level``
     - in
     - 1, 4
     - Hold test enable and level in sixteenths (section 4.5)
   * - ``ssp_dec_valid``, ``ssp_yon_*``, ``ssp_ye_*``, ``ssp_yl_*``
     - in
     - 1, 18 per part
     - Decided correlations. The imaginary parts of Y_e and Y_l are unused.
   * - ``ssp_dec_blank``
     - in
     - 1
     - Blank mark of the decided correlations (section 4.7)
   * - ``ssp_rot_valid``, ``ssp_rot_sym_id``, ``ssp_rot_blank``
     - in
     - 1, 8, 1
     - Tag and blank mark of each symbol of the branch metrics
   * - ``ssp_srch_valid``
     - in
     - 1
     - Symbol tick
   * - ``srch_done``, ``srch_index``, ``srch_hyp``, ``srch_contrast``
     - in
     - 1, 4, 1, 36
     - Dwell result of ``pcpm_srch``
   * - ``srch_inc_valid``, ``srch_peak_inc``, ``srch_res_inc``,
       ``srch_inc_blank``
     - in
     - 1, 20, 20, 1
     - Verify increments of ``pcpm_srch``, signed, and their blank mark
   * - ``nco_freq``
     - in
     - 32
     - NCO frequency integrator, copied in TRACK
   * - ``vit_res_valid``, ``vit_res_winner``, ``vit_res_margin``
     - in
     - 1, 1, 24
     - Resolver report
   * - ``vit_metric_valid``, ``vit_metric_inc``, ``vit_metric_sym_id``
     - in
     - 1, 20, 8
     - Best-metric growth, signed, and its symbol tag
   * - ``sync_state``
     - out
     - 3
     - Acquisition state
   * - ``sync_dc_freeze``, ``sync_pll_en``, ``sync_gear``,
       ``sync_freq_hold``, ``sync_out_en``, ``sync_lost``
     - out
     - 1 each
     - Controls decoded from the state (section 5.1)
   * - ``sync_loop_clear``, ``sync_slip``
     - out
     - 1, 1
     - One-clock strobes
   * - ``sync_hyp_sel``
     - out
     - 1
     - Selected hypothesis, also read by ``pcpm_srch``
   * - ``sync_srch_mode``, ``sync_srch_start``
     - out
     - 2, 1
     - Grid of the next search dwell (0 off, 1 coarse, 2 fine, 3 verify)
       and its start
   * - ``sync_fll_en``
     - out
     - 1
     - Lets the FLL of ``pcpm_nco`` steer the frequency
   * - ``sync_freq_load``, ``sync_freq_word``
     - out
     - 1, 32
     - Loads the NCO frequency integrator after a search and on entry to
       TRACK and LOST
   * - ``sync_timing_corr``, ``sync_timing_int``
     - out
     - 26, 32
     - Step correction and timing integrator, signed
   * - ``sync_carrier_lock``, ``sync_timing_lock``, ``sync_trellis_lock``
     - out
     - 1 each
     - Lock flags
   * - ``sync_ev_lock``, ``sync_ev_lost``
     - out
     - 1, 1
     - Entry to TRACK, entry to LOST

Every output is driven from a flop.

3. Timing loop
==============

3.1 Detector
------------

On each ``ssp_dec_valid`` the detector forms the 19-bit difference
d = Re(Y_l) − Re(Y_e) and the loop error e = max(min(d, 32767), −32767).
A positive d means the late correlation is the larger one, so the samples
are early, and the loop raises the step to sample later. The correction
therefore has the sign of d.

3.2 Loop filter
---------------

The loop runs while the state is FINE, PLL, VERIFY or TRACK. For a strobe in clock
c the shifts are taken in clock c, the tracking pair when ``sync_gear`` is
high. With w = e·2^14,

.. math::

   p \leftarrow \lfloor w / 2^{kp} \rfloor, \qquad
   I \leftarrow \mathrm{sat}_{26}\left(I + \lfloor w / 2^{ki} \rfloor\right), \qquad
   \texttt{sync\_timing\_corr} = \mathrm{sat}_{26}(I + p).

I never wraps, which the bound checker asserts. The proportional term p is
kept until the next strobe, because the correction is a rate. I and p change
in clock c + 5, ``sync_timing_int`` (I sign-extended) with them, and
``sync_timing_corr`` in clock c + 6.

In any other state the loop is stopped. p is zero from the clock after the
state leaves FINE, PLL, VERIFY and TRACK, and I is held. In SEARCH and LOST
the Farrow step therefore carries I alone. A timing clear (section 5.3) sets
I and p to zero, and a strobe in a clear clock is dropped. A load on entry
to LOST (section 5.7) sets I to the copy and p to zero in the clock after
the entry, and a strobe in flight is dropped.

3.3 Gains
---------

A correction held for one symbol moves the sampling instant by 4·corr·2^−30
samples. With a detector slope of K_e LSB per sample of timing error, the
loop gains per symbol are K_p = K_e·2^(−14−kp) and K_i = K_e·2^(−14−ki).
Near lock K_e is about 9,000 (0.39 \|Y_on\| at the AGC level), and beyond
half a sample the detector flattens near ±3,500. The defaults are listed
below for K_e = 9,000.

.. list-table::
   :header-rows: 1
   :widths: 25 10 10 20 20 15

   * - Register
     - kp
     - ki
     - K_p
     - K_i
     - Damping
   * - ``TIM_ACQ``
     - 3
     - 11
     - 0.069
     - 2.7e−4
     - 2.1
   * - ``TIM_TRK``
     - 5
     - 13
     - 0.017
     - 6.7e−5
     - 1.05

The acquisition pair is overdamped on purpose. Its wide proportional path
pulls in a symbol phase up to half a symbol off within the PLL dwell,
because the coarse search resolves the phase only to a quarter of a symbol and can leave
one. The tracking pair must hold the integrator left by acquisition, which
can be several times its final value, without the error leaving the
linear part of the detector. A 100 ppm clock error at 5 samples
per symbol needs I near 1.3e5, well inside the range of ±2^25.

4. Lock detectors
=================

4.1 Values
----------

Each detector takes one value per strobe, as listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 25 35 20

   * - Detector
     - Strobe
     - Value
     - Good when
   * - Carrier
     - ``ssp_dec_valid``
     - Re(Y_on) − \|Im(Y_on)\|
     - high
   * - Timing
     - ``ssp_dec_valid``
     - \|Re(Y_l) − Re(Y_e)\|
     - low
   * - Trellis
     - ``vit_metric_valid``
     - ``vit_metric_inc``
     - high

4.2 Windows and hysteresis
--------------------------

A detector sums its values from its last clear. The value that brings the
count to 2^W closes the window, W being the window register. Its mean is
M = ⌊S / 2^W⌋, where S is the exact sum of the window, and the sum restarts
at zero. Windows run back to back in every state except IDLE. W is read with
each value, so a change in the middle of a window ends that window early or
late. Window registers should therefore be changed in IDLE.

At each closed window the flag is updated from M and the unsigned
thresholds. The carrier and trellis flags are set when M ≥ on and cleared
when M < off. The timing flag is set when M ≤ on and cleared when M > off.
A flag otherwise keeps its value. Counted from the strobe of the closing
value, ``sync_carrier_lock`` changes 5 clocks later, ``sync_timing_lock`` 6
and ``sync_trellis_lock`` 5. A clear acts sooner (section 5.3).

4.3 Resolver gate
-----------------

``sync_trellis_lock`` is the trellis flag AND a resolver flag. For a report
in clock r, the lead of the other hypothesis is L = ``vit_res_margin`` when
``sync_hyp_sel`` is 0 and −``vit_res_margin`` when it is 1, both taken in
clock r. The report is against the selection when ``vit_res_winner`` ≠
``sync_hyp_sel``, and strong when it is also L ≥ ``reg_res_switch``. A
strong report clears the resolver flag unless it switches the hypothesis
(in PLL and VERIFY, section 5.5), and then it sets the flag. Any other
report sets the flag. The controller sees the report in clock r + 2, and
``sync_trellis_lock`` follows in clock r + 4. A clear also sets the
resolver flag. The gate adds no delay to a clear.

In TRACK a strong report leaves the flag set when the report before it was
firm. A report is firm when ``vit_res_winner`` = ``sync_hyp_sel`` and
−L ≥ ``reg_res_switch``. Only reports seen in TRACK count as the report
before, so the first report after entry to TRACK, or a strong report that
follows a weak one or another strong one, clears the flag as in the other
states. A good lock at the threshold Eb/N0 gives firm reports in nearly
every window, but noise can still turn one window against it by more than
the switch margin. Without this rule the pair {5/16,6/16} at 8 dB lost a
good lock one to two times in 100,000 symbols. On noise alone the reports
are seldom firm, so a dropout is still flagged by its first strong report
in nearly every case.

4.4 Defaults and scale
----------------------

The thresholds assume \|Y_on\| near 4A = 25,600 on the true branch, the
matched-filter output at the AGC reference, and a best-metric growth of the
same order. They are listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 15 15 45

   * - Register
     - on
     - off
     - Reasoning
   * - ``LOCK_CAR``
     - 0x2000
     - 0x1000
     - 0.32 and 0.16 of \|Y_on\|. Noise alone or an unlocked carrier gives a
       negative mean.
   * - ``LOCK_TIM``
     - 0x3000
     - 0x4000
     - 0.48 and 0.64 of \|Y_on\|
   * - ``LOCK_TRL``
     - 0x2000
     - 0x1000
     - 0.32 and 0.16 of the growth on the right hypothesis
   * - ``RESOLVER`` margin
     - 0x4000
     -
     - Lead that switches the hypothesis. A true lock leads by about 60,000
       over 64 symbols at 30 dB and 40,000 at 10 dB Eb/N0, and a false lock
       rarely passes 25,000.

The windows keep their default of 2^6 symbols, so a dropout is flagged within
two windows (128 symbols) when the values fall. The AGC brings noise alone
up to its reference level, and on that noise the carrier and trellis values
stay above their unlock thresholds and the timing value below its own, so
the hold test of section 4.5 flags a dropout instead.

4.5 Hold test
-------------

In TRACK the controller also judges the lock from the verify increments of
``pcpm_srch``, which measure how far the centre trellis outgrows its
neighbours and the other hypothesis and so do not follow the AGC level.
With P = ``reg_verify_peak``, Q = ``reg_verify_res`` and k =
``reg_hold_level``, the hold level is T = ⌊k·(P + Q)/16⌋. For an increment
whose ``srch_inc_valid`` comes in clock c, T is formed from P and Q of
clock c − 2 and k of clock c − 1, and the increment adds ``srch_peak_inc``
+ ``srch_res_inc`` − T to the open part sum. Every increment keeps the T it
was taken with, so a write to ACQ_HOLD or to the active ACQ_VERIFYn
register in TRACK changes only the increments that follow it.

The ticks of TRACK are counted from its entry, and every 32nd tick ends a
part. Let the tick that ends a part have its ``ssp_srch_valid`` in clock s,
so that it is decided in clock s + 1. An increment whose
``srch_inc_valid`` comes in clock s − 1 or earlier is counted in the part
that ends, and one in clock s or later in the next part. The first part of
TRACK counts the increments from the clock of the decision that enters
TRACK. A part sum holds 1,024 increments without wrapping. The span sum H
is the sum of the last six parts (192 ticks), so a negative H means that
the mean of ``srch_peak_inc`` + ``srch_res_inc`` over the span is below T.

H includes the part ended in clock s + 1 from clock s + 3 on. The count
of ended parts rises in the same clock, so the sixth part is in H from
the first clock in which the count reads six. The hold
test fails in every clock of TRACK in which ``reg_hold_enable`` is high,
six parts have ended since the entry to TRACK and H is negative, and TRACK
goes to LOST in the next clock (section 5.7). A span found negative at the
end of a part therefore enters LOST in clock s + 4. In that clock
``sync_state`` reads LOST, ``sync_ev_lost`` pulses and ``sync_freq_load``
pulses with the restored frequency. ``sync_timing_int`` reads the restored
integrator from clock s + 5. Raising ``reg_hold_enable`` in TRACK while H
is negative after six parts enters LOST one clock later. The parts run
whatever the enable. They, H and the tick count are cleared in every clock
outside TRACK, so each entry to TRACK starts them afresh and the test
cannot fail in the first 192 ticks of TRACK. With the test enabled, a
verify window of more than 64 ticks also checks the last 64 ticks before
the entry (section 5.6).

4.6 Hold level
--------------

The default level comes from the statistic r = mean(``srch_peak_inc`` +
``srch_res_inc``)/(P + Q) over a span, which the test compares with k/16.
Its values at the threshold Eb/N0 of each pair are listed below. The
signal columns are spans in TRACK of three 100,000-symbol BER runs per
pair, the noise columns are spans that lie wholly inside the 500-symbol
dropouts of the 40 relock trials per pair, and the last column is the
latest point at which the rule would have flagged a dropout, counted from
its start, taking the lock detectors into account. All were taken from
top-level runs in which only the lock detectors could leave TRACK.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - Pair
     - Signal mean
     - Signal std
     - Signal min
     - Noise mean
     - Noise max
     - Latest flag
   * - {4/16,5/16}
     - 2.57
     - 0.28
     - 1.41
     - (1)
     - (1)
     - 136
   * - {5/16,6/16}
     - 2.95
     - 0.32
     - 0.61
     - 0.03
     - 0.48
     - 198
   * - {9/16,10/16}
     - 3.49
     - 0.32
     - 1.49
     - −0.03
     - 0.59
     - 207

(1) The lock detectors of pair {4/16,5/16} flag every dropout within 136
symbols, before a span lies wholly in the noise.

The noise spans spread 0.22 around zero, so a level well above zero is
needed to flag within 256 symbols. The lowest signal span of pair
{5/16,6/16} (0.61) comes from a dip of both increments, about 128 symbols
long, that the BER run rides through without a loss. The default k = 7
(0.44) does not separate the two sets. It lies 0.17 below that signal
span and below the highest noise spans (0.48 and 0.59), and a noise span
above the level delays the flag by one part or more. In those runs it
would have flagged no BER span, and five of the 120 relock trials would
have gone to LOST before the dropout, three on locks that the lock
detectors dropped later and two within 400 ticks of the entry to TRACK.
At the same level, spans of 160 and 128 ticks would have flagged BER spans
of pair {5/16,6/16} (lowest 0.27 and −0.18), and 192-tick spans ending
every 64 ticks would have flagged dropouts as late as 241 symbols.

The hold analysis of the reference model, with 32 trials of 4,096 symbols
per pair and an ideal AGC, finds the same signal means (2.56, 2.89 and
3.58) with no signal span below 0.93, but noise spans about twice as wide
(spread 0.45, 0.41 and 0.25). At k = 7 it flags 11%, 8% and 1% of its
dropouts later than 256 symbols. The cause of the difference has not been
found, so the default rests on the top-level figures. With the hold test
at k = 7 the relock trials flagged every dropout within 136, 200 and 217
symbols and relocked 40 of 40 per pair.

A flag later than 256 symbols needs the first span that lies wholly in the
noise and the span after it, which shares five of its six parts, both to
stay above the level. With independent normal parts, the noise means of
the table and a span spread of 0.22, this happens in about 1.6% of the
dropouts of pair {5/16,6/16} and 0.8% of pair {9/16,10/16}, against 3.2%
and 1.7% for the first span alone. 40 of 40 relock trials then pass with
a chance of only 52% and 73%. With the spread of the model (0.41 for pair
{5/16,6/16}) the same estimate gives 10%.

4.7 Marked symbols
------------------

A symbol whose matched-filter span holds a blanked sample reaches the loops
with a blank mark (matched filter chapter, section 4.4). Such a symbol
gives no update to any loop or statistic listed below, so each loop holds
its state over the symbol and takes the next unmarked symbol as usual. The
masking is done on the strobes, except for the timing loop. Its
proportional term p is held between strobes as a step rate, so a dropped
strobe would repeat the p of the last unmarked symbol on every sample of a
marked run and move the sampling instant. The timing loop therefore takes
a zero error from a marked symbol, which clears p and leaves I as it is.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Consumer
     - Strobe it receives
   * - Timing loop
     - ``ssp_dec_valid`` unchanged, with Re(Y_e) and Re(Y_l) forced to zero
       while ``ssp_dec_blank`` is high, so the error e is zero. I takes no
       increment and p becomes zero in the clock in which it would have
       taken the symbol's value (section 3.2)
   * - Timing lock detector
     - ``tloop_err_valid`` ∧ ¬m\ :sub:`t`, where m\ :sub:`t` is
       ``ssp_dec_valid`` ∧ ``ssp_dec_blank`` delayed by the two clocks from
       ``ssp_dec_valid`` to ``tloop_err_valid`` and dropped by a detector
       clear like the strobe itself
   * - Carrier lock detector
     - ``ssp_dec_valid`` ∧ ¬``ssp_dec_blank``
   * - Carrier PLL of ``pcpm_nco``
     - ``ssp_dec_valid`` ∧ ¬``ssp_dec_blank``, formed in ``pcpm_top`` on the NCO's
       ``ssp_dec_valid`` port, so the phase offset and the frequency
       integrator take no increment
   * - FLL of ``pcpm_nco``
     - ``srch_inc_valid`` ∧ ¬``srch_inc_blank``, formed in ``pcpm_top``
   * - Verify window sums, verify tail and hold test parts of the
       controller
     - ``srch_inc_valid`` ∧ ¬``srch_inc_blank`` on the controller's
       increment port
   * - Trellis lock detector
     - ``vit_metric_valid`` ∧ ¬m, with m the mark of the symbol
       ``vit_metric_sym_id``
   * - Eb/N0 moments of ``pcpm_qm``
     - ``ssp_dec_blank`` low is one condition of a taken symbol (quality
       monitor chapter, section 3.2)

The mark m of the trellis detector is read from a table of 16 bits in
``pcpm_sync``. Entry ``ssp_rot_sym_id[3:0]`` is written with
``ssp_rot_blank`` in the clock of ``ssp_rot_valid``, and entry
``vit_metric_sym_id[3:0]`` is read in the clock of ``vit_metric_valid``.
The growth of a symbol leaves the trellis within two symbols of its
banks, long before its entry is written again 16 symbols later, and the
checker asserts that the entry read was last written by the same tag.
Reset clears the table. A commit does not, because the symbol tags go on
across it.

A skipped increment adds nothing to a verify sum, tail or hold part, while
the ticks that set the length of a window or part still count every
symbol. A sum against zero then judges the mean of the unmarked symbols
alone. A window or part whose symbols are all marked sums to zero and
passes. With the reset value of RMAX the blanker ends a run at 64 input
samples. At 4 samples per symbol such a run flags 67 resampler outputs
with the half-band in bypass and 81 in filter mode, and marks at most 18
and 22 decided results, fewer than the 64 ticks of the shortest span
judged (a verify tail or the LOST window). Only a run that reaches RMAX is
followed by the lockout of LOCK samples. A run ended by the hold can be
followed at once by another, so the marks within one span are not bounded
by one run, and a stretch of repeated bursts can pass a span on marked
symbols alone.

Branch metrics, the trellis, the tentative decisions, the search dwells of
SEARCH and FINE, the hypothesis resolver and the symbol ticks take every
symbol, marked or not. The lock detectors' windows count values, not
ticks, so a window takes 2^W unmarked values.

4.8 Timing integrator mean
--------------------------

The loop history of the controller (section 5.7) takes a mean M of the
timing integrator instead of I itself, and the I that a load on entry to
LOST restores is therefore a mean. At the threshold Eb/N0 the tracking I
swings by about ±150,000 step LSBs around its mean, so a single copy of I
could leave the sampling instant drifting through LOST, where the timing
loop is stopped, until no LOST verify window passed after the signal's
return. ``make acq-trials`` lost one dropout of 40 in this way on pairs
{5/16,6/16} and {9/16,10/16}, and relocked all 120 with the mean.

M is a signed value with 6 fraction bits over the 26 bits of I, formed in
``pcpm_sync`` by the rules below.

* Reset and every timing clear set M to 0. The load on entry to LOST sets
  M to 2^6 times the loaded value.
* A tick whose ``ssp_srch_valid`` comes in clock t forms d = 2^6·I − M
  from the I and M of clock t, and M takes M + ⌊d/2^6⌋ at the end of
  clock t + 1, a time constant of 64 ticks. A tick in a clock with a clear
  or load is dropped, and so is its update when the clear or load comes
  in clock t + 1.
* The controller reads ⌊M/2^6⌋ as I. A copy, or the fill on entry to
  TRACK, decided one clock after a tick therefore takes M before that
  tick's update.

``sync_timing_int`` and the correction are not affected.

5. Acquisition controller
=========================

5.1 States
----------

The controller counts symbols (ticks) on ``ssp_srch_valid``. A dwell of N
symbols ends on the tick that brings the ticks counted in it to max(N, 1).
The tick on which a state is entered belongs to the state before. A decision
on a tick is made one clock after its ``ssp_srch_valid``, a decision on a
resolver report two clocks after ``vit_res_valid``, and any other decision
in the clock of its cause. ``sync_state`` and every decoded output change
one clock after the decision. The outputs of each state are listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 12 12 12 12 12 12 16

   * - State
     - search grid
     - pll_en, dc_freeze
     - gear
     - freq_hold, lost
     - out_en
     - timing loop
     - Leaves
   * - IDLE
     - off
     - 0
     - 0
     - 0
     - 0
     - cleared
     - enable
   * - SEARCH
     - coarse
     - 0
     - 0
     - 0
     - 0
     - stopped
     - 5.4
   * - FINE
     - fine
     - 0
     - 0
     - 0
     - 0
     - runs
     - 5.5
   * - PLL
     - verify
     - 1
     - 0
     - 0
     - 0
     - runs
     - 5.5
   * - VERIFY
     - verify
     - 1
     - 0
     - 0
     - 0
     - runs
     - 5.6
   * - TRACK
     - verify
     - 1
     - 1
     - 0
     - 1
     - runs
     - 5.7
   * - LOST
     - verify
     - 1
     - 0
     - 1
     - 0
     - stopped
     - 5.7

``sync_fll_en`` is high in PLL from tick max(``reg_fll_settle``, 1) of the
dwell, in VERIFY and in LOST, and low elsewhere. It changes one clock after
the decision like the other outputs.

5.2 Enable and restart
----------------------

While ``reg_enable`` is low the next state is IDLE, from any state. With it
high, ``reg_acq_restart`` or ``reg_commit_acq`` makes the next state SEARCH
from any state, SEARCH included, which then starts afresh. Otherwise IDLE
goes to SEARCH in the first clock of ``reg_enable``.

5.3 Clear
---------

``sync_loop_clear`` is a one-clock strobe in the first clock of IDLE after
another state and in the first clock of each entry to SEARCH. The lock
detectors are cleared in those clocks and in every clock of IDLE. The
timing loop is cleared in every clock of IDLE and on every entry to SEARCH
except one caused by the LOST timeout. A failed verify may leave I walked
by a wrong lock, while I in LOST was loaded from TRACK (section 5.7) and
holds the clock error, so the search that follows a LOST timeout starts
with it. A clear discards every value presented in its clock or before,
resets the detector flags and sets the resolver flag to 1. For a clear in
clock k, ``sync_carrier_lock``, ``sync_timing_lock`` and
``sync_trellis_lock`` all read 0 in clock k + 1. Reset leaves the controller
in IDLE without a strobe.

5.4 Coarse search
-----------------

SEARCH runs one coarse dwell of ``pcpm_srch`` at each of the four symbol
phases. The controller raises ``sync_srch_start`` with ``sync_srch_mode`` =
1 in the first clock of SEARCH and after each slip, and the unit's own guard
of 8 symbols lets the matched filter settle. For dwell d = 0 to 3 it keeps
``srch_index``, ``srch_hyp`` and ``srch_contrast`` from ``srch_done``. The
result of dwell d becomes the best if d = 0 or its contrast, compared as a
signed number, exceeds the best so far, so a tie keeps the earlier phase.

After dwells 0, 1 and 2 the controller slips the symbol phase once and
starts the next dwell in the same clock, 4 clocks after ``srch_done``. After
dwell 3 it issues (b + 1) mod 4 further slips, one on each tick, 2 clocks
after its ``ssp_srch_valid``, where b is the best dwell, which brings the
phase back to that of dwell b. The pick takes until the fourth clock after
the ``srch_done`` of dwell 3, and a tick decided earlier is not counted. On
the next tick it goes to FINE and
``sync_hyp_sel`` takes the best hypothesis, inverted when b < 3. For b < 3
the phase is reached four slips (one whole symbol) after dwell b, which
swaps the parity of every later symbol and so the bank each hypothesis uses.
SEARCH thus issues 3 + (b + 1) mod 4 slips and lasts 4 (8 + N) + (b + 1) mod
4 + 1 ticks, N being the search dwell.

5.5 Fine search and PLL
-----------------------

In the first clock of FINE the controller loads the NCO frequency integrator
with W_c = (2i − 7)·S_c·2^13, i being ``srch_index`` of the best dwell and
S_c ``reg_coarse_step``, and starts a fine dwell (``sync_srch_mode`` = 2) on
the new ``sync_hyp_sel``. Four clocks after its ``srch_done`` it goes to
PLL and loads W_c + (j − 7)·S_f·2^14, j being the fine ``srch_index`` and S_f
``reg_fine_step``. FINE thus lasts 8 + N ticks, N being the fine dwell, or
8 + N + 1 when symbols are less than about 35 clocks apart, because the bank
of the tick that enters FINE then arrives with the fine start and is not
used. Both words are taken modulo 2^32. The frequency is then left to the
PLL.

A strong report (section 4.3) in FINE only clears the resolver flag,
because the fine dwell runs on one hypothesis. On entry to PLL the
controller raises ``sync_srch_start`` with ``sync_srch_mode`` = 3, which
starts the verify grid on ``sync_hyp_sel``. PLL ends on ``reg_pll_dwell``.
A strong report in PLL switches ``sync_hyp_sel``, sets the resolver flag
and starts the verify grid again on the new hypothesis, and the dwell goes
on. Entry to IDLE raises ``sync_srch_start`` with ``sync_srch_mode`` = 0,
which stops the search unit.

5.6 Verify
----------

A verify window keeps two 38-bit sums, cleared at its start, which hold
any window of up to 65,535 increments without wrapping. Each
``srch_inc_valid`` adds ``srch_peak_inc`` − ``reg_verify_peak`` to the peak
sum and ``srch_res_inc`` − ``reg_verify_res`` to the resolver sum, which
equals comparing the window means with the thresholds. An increment reaches
the sums two clocks after its ``srch_inc_valid``. The window passes on its
last tick when both sums, with every increment seen up to that clock, are
zero or more and all three lock outputs are high. For an increment whose
``srch_inc_valid`` comes in clock c, the sums subtract ``reg_verify_peak``
and ``reg_verify_res`` of clock c.

A window also keeps a tail sum, which adds ``srch_peak_inc`` +
``srch_res_inc`` − T for every increment, T being the hold level of
section 4.5 with P, Q and k taken in the same clocks as there. With
``reg_hold_enable`` high in the clock of the decision on the last tick,
the window passes only if the tail sum is zero or more as well. The tail
sum runs whatever the enable, so raising it during a window applies the
tail to that window. The sum is 29 bits wide and holds 128 increments
without wrapping. It is cleared with the window sums, and in a window of
N > 64 ticks it restarts on tick N − 64 the way a hold part restarts on
its last tick.

Let tick x of the window have its ``ssp_srch_valid`` in clock s(x). The
decision on the last tick, in clock s(N) + 1, sees every increment whose
``srch_inc_valid`` comes in clock s(N) − 1 or earlier, and the tail holds
those from clock s(N − 64) on. The first part of TRACK starts in clock
s(N) + 1, so an increment in clock s(N) is counted by neither. The
``srch_inc_valid`` of a symbol comes 16 clocks after its
``ssp_srch_valid`` when no symbol waits (2 clocks to ``ssp_rot_valid`` and
14 in the search unit). With ticks more than 16 clocks apart, such as the
20 clocks at 28.75 Msym/s, the tail therefore holds the increments of
ticks N − 64 to N − 1, the increment of tick N falls in the first part of
TRACK after a pass, and no increment comes in clock s(N).

A dropout that covers the end of a window pulls the tail down, while the
window sums, spread over all N ticks, can still pass, and the hold test
would not see it before the first span of TRACK is complete. By a normal
estimate that was not run, a tail wholly in the noise still passes in
about 12.5% of cases with the top-level noise spread (Design review,
section 1.7). In a window of 64 ticks or fewer the tail is the whole
window, and because T is below P + Q it passes whenever both window sums
do. The LOST verify window at its reset length of 64 ticks therefore gains
nothing from it.

VERIFY is one window of ``reg_verify_win`` ticks. A pass goes to TRACK and a
failure to SEARCH. A strong resolver report seen in VERIFY switches
``sync_hyp_sel``, sets the resolver flag, starts the verify grid on the new
hypothesis and starts the window again from tick 0, and this takes priority
over the end of the window. The window sums and the tail sum are cleared
in the clock of the switch, a tick decided in that clock is not counted,
and the next tick is tick 1 of the new window, whose tail restarts on its
own tick N − 64. Only one such switch is allowed in a round. A
strong report seen in VERIFY after it fails the round to SEARCH at once, so
VERIFY never lasts more than two windows.

5.7 Track and lost
------------------

TRACK goes to LOST in the clock after any lock output is low or the hold
test fails (section 4.5). LOST repeats pairs of windows of
``reg_lost_win`` ticks, a PLL window and then a verify window under the
rules of section 5.6 without switching. A pass goes to TRACK.

The acquisition PLL leaves the frequency integrator jittering by several
hundredths of a percent of the symbol rate at the threshold Eb/N0, and the
tracking gains take thousands of symbols to remove an error of that size.
The controller therefore keeps an average A of ``nco_freq`` with 6
fraction bits. A is set to the fine word on entry to PLL, and each tick in
PLL, VERIFY and LOST adds ⌊(2^6·``nco_freq`` − A)/2^6⌋ to it, a time
constant of 64 symbols. Every entry to TRACK raises ``sync_freq_load`` with
⌊A/2^6⌋.

While in TRACK the controller copies I and the frequency into a five-deep
history on every 64th tick, and fills all five entries on entry to TRACK
with I and ⌊A/2^6⌋. In the first clock of LOST it loads I from the oldest
entry and raises ``sync_freq_load`` with the oldest frequency. After 256
or more ticks of TRACK the oldest entry was taken 256 to 320 ticks before
the last tick of TRACK, and so ahead of a dropout that the hold test
flags within 256 symbols of its start. The age is 320 ticks when TRACK is
left in the clock of the decision on a 64th tick, because no copy is
taken in that clock. After a shorter TRACK the oldest entry still holds
the values of the entry. The tracking timing loop keeps integrating on
noise, so an entry taken inside the dropout can hold a walked I, and the
symbol timing then drifts through LOST, where the loop is stopped. With a
three-deep history (128 to 192 ticks) 5 of the 40 dropouts of pair
{9/16,10/16} were flagged in time but not relocked within 3,000 symbols,
and with five entries all 40 relocked.

The LOST timeout counts ticks from entry and goes to SEARCH on tick
max(``reg_lost_timeout``, 1) unless a pass falls on the same tick.
``sync_ev_lock`` and ``sync_ev_lost`` pulse in the first clock of each
entry to TRACK and to LOST.

6. Reset
========

``rst_n`` clears every register. The state is IDLE, the flags and strobes
are low, the detectors are held clear and the timing outputs are zero.

7. Verification
===============

The unit testbench is the ``unit_sync`` row of ``dv/tests.list``, run by
``make test``. It drives
synthetic symbol streams, answers each search dwell from a stub of
``pcpm_srch``, and models the lock detectors and the timing loop from this
document, comparing them with the outputs on every symbol. The
cases are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Check
   * - ``walk_phase*_hyp*``
     - IDLE to TRACK with the dwell length of every state, the two frequency
       loads, the number of slips, the hypothesis, the events and the clears,
       for three phase and hypothesis pairs, then IDLE on disable
   * - ``hypothesis_switch_fine``, ``hypothesis_switch_pll``,
       ``hypothesis_switch_verify``
     - Search picks the wrong hypothesis. A strong report in FINE leaves it,
       and the first strong report switches it in PLL (keeping the dwell) or
       in VERIFY (window restarted), each with a verify grid start
   * - ``track_resolver_firm``
     - In TRACK a strong report after a firm one keeps the lock, also with
       the firm lead exactly at the switch margin. After a report one LSB
       short of firm, or after another strong report, it drops
       ``sync_trellis_lock`` and TRACK goes to LOST within two report
       periods
   * - ``hypothesis_alternating``
     - Every report from VERIFY on is strong against the selection. The
       first switches it and restarts the window, the second fails the
       round to SEARCH within two windows, and the next round locks
   * - ``verify_statistics``
     - A window fails on a peak or a resolver mean one LSB below its
       threshold and passes at the threshold
   * - ``verify_hold_tail``
     - A 128-tick window whose sums pass fails on a tail one LSB below
       the hold level and passes at it, and the tail is ignored with the
       hold test disabled. With ticks 20 clocks apart, an increment 1,000
       below the level whose ``srch_inc_valid`` comes 4 clocks before the
       ``ssp_srch_valid`` of tick 64 leaves the window passing, and an
       increment one LSB below the level 16 clocks after that tick fails
       the window
   * - ``verify_tail_switch``
     - In a 192-tick window on the wrong hypothesis, whose increments lie
       well below the level, the switch comes after tick 128. The
       restarted window lasts exactly 192 further ticks and passes to
       TRACK
   * - ``track_lost_track``, ``lost_timeout_search``,
       ``verify_timeout_search``
     - Entry to LOST loads I and the NCO frequency from the copy of 256 to
       320 ticks before, entry to TRACK loads the averaged frequency, a
       LOST timeout keeps I and a failed verify clears it. The timing model
       checks I and the correction on every symbol of every case
   * - ``track_lost_track``
     - Signal loss, LOST controls, one frequency load on entry to LOST,
       relock at the end of a verify window
   * - ``blank_hold``
     - In TRACK, 300 symbols of dropout in which every decided result,
       increment and branch-metric symbol carries a blank mark: TRACK is
       kept, the timing integrator does not move, the correction equals
       the integrator (p cleared by the first marked symbol) and no lock
       flag falls.
       The same dropout without marks is flagged and goes to LOST. The
       models of the lock detectors and the timing loop skip marked
       values as section 4.7 gives
   * - ``lost_timeout_search``, ``verify_timeout_search``
     - LOST timeout and a failed verify return to SEARCH
   * - ``track_hold_loss``
     - With the lock flags high, a span at the hold level stays in TRACK,
       one LSB below goes to LOST at the end of the part and never before
       six parts, nothing is flagged with the test disabled, and enabling
       it on a negative span enters LOST one clock later. Increments in
       the clock of the part-ending tick and one clock before it, each
       leading the level by 31, fix the part boundary, and the loss
       enters LOST four clocks after the tick with both loop copies
       restored. A level raised by ACQ_HOLD in the first part and a
       verify threshold raised mid-span apply from the write on
   * - ``restart_by_register``, ``restart_by_commit``
     - Restart from TRACK clears the loops and searches again
   * - ``timing_loop_sign_and_limits``
     - Correction sign, and both integrator limits without wrap
   * - ``carrier_lock_hysteresis``
     - Carrier flag across both thresholds in both directions
   * - ``reset_mid_track``
     - Reset in TRACK, then a full walk
