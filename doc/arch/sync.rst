==============================================
pcpm_sync timing loop, lock and acquisition
==============================================

1. Design
=========

``pcpm_sync`` closes the symbol timing loop, judges carrier, timing and
trellis lock, and runs the acquisition controller that steers the carrier
loops, the symbol phase and the hypothesis. Everything in it runs on symbol
strobes from ``pcpm_ssp`` and ``pcpm_vit``. It has six parts:

* ``pcpm_sync``: carrier lock value, trellis lock gating and the wiring.
* ``pcpm_sync_tloop``: early-late timing detector and proportional-integral
  loop filter.
* ``pcpm_sync_lock``: windowed mean with hysteresis, used three times.
* ``pcpm_sync_ctrl``: acquisition state machine, sequencing of the
  frequency search, frequency loads and resolver handling.
* ``pcpm_sync_stat``: verify window sums and the loss statistic, placed
  inside ``pcpm_sync_ctrl``.
* ``pcpm_sync_freq``: frequency average, frequency check and loop history,
  placed inside ``pcpm_sync_ctrl``.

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
   * - ``reg_tim_info_en``, ``reg_tim_info_run``,
       ``reg_tim_info_shift``
     - in
     - 1, 3, 3
     - Information gate enable and run setting, and the reference shift k,
       TIM_INFO ``[0]``, ``[6:4]`` and ``[10:8]`` (sections 3.1 and 3.2)
   * - ``reg_index_pair``
     - in
     - 2
     - Committed index pair, selects the error scale (section 3.1)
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
     - Loss statistic enable and level in sixteenths (section 4.5)
   * - ``reg_cic_factor``, ``reg_hb_mode``
     - in
     - 7, 2
     - Committed CIC factor and half-band mode, which with
       ``reg_farrow_step_hi`` give the input ratio of the threshold floor
       (section 4.9)
   * - ``reg_step_enable``, ``reg_farrow_step_hi``
     - in
     - 1, 24
     - Timing step enable, TIM_INFO ``[12]`` with the PN tester off, and
       bits ``[31:8]`` of the committed nominal Farrow step, which scale
       the step (section 5.8)
   * - ``fs_hunt_long``, ``fs_frame_locked``, ``qm_pn_sync``
     - in
     - 1, 1, 1
     - Frame search has found no sync pattern over its search length, the
       frame state is LOCK or FLYWHEEL, and the PN tester is in sync
       (section 5.8)
   * - ``fs_alias_held``, ``fs_frames_held``
     - in
     - 1, 1
     - Frame sync holds a lock back because its payload reads as a carrier
       alias and its last two sync matches carried bit errors, and frame
       sync holds a frame lock back for any cause (sections 5.8 and 5.10)
   * - ``ssp_dec_valid``, ``ssp_yon_*``, ``ssp_ye_*``, ``ssp_yl_*``
     - in
     - 1, 18 per part
     - Decided correlations
   * - ``ssp_dec_pair``
     - in
     - 4
     - Decided pair {U(n−1), U(n)} of the strobe, U(n) in bits [1:0]
   * - ``ssp_dec_blank``
     - in
     - 1
     - Blank mark of the decided correlations (section 4.7)
   * - ``mf_dec_valid``, ``mf_dec_phase``
     - in
     - 1, 4
     - Survivor phase of the decided pair in 1/16 cycle (section 5.10)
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
   * - ``sync_alias_mark``
     - out
     - 1
     - The decided stream of PLL, VERIFY or TRACK reads as a carrier alias
       (section 5.10)
   * - ``sync_scale_mant``, ``sync_scale_exp``
     - out
     - 9, 2
     - Mantissa and exponent of the loop scale A_n/A_l (section 4.9)
   * - ``sync_freq_load``, ``sync_freq_word``
     - out
     - 1, 32
     - Loads the NCO frequency integrator after a search, on entry to
       TRACK and LOST and in the first clock of a frequency step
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

The detector takes the early and late correlations of the decided branch
against a reference phase R, a running mean of the on-time correlations of
the earlier strobes. For a strobe ``ssp_dec_valid`` in clock c with Y_on,
Y_e and Y_l, and R = (R_re, R_im) as it stands before the strobe,

.. math::

   D = Y_l - Y_e, \qquad
   P = \mathrm{Re}(D)\,T_{re} + \mathrm{Im}(D)\,T_{im}, \qquad
   e_r = \max(\min(\lfloor P / 2^{s} \rfloor, 32767), -32767).

T is R scaled by the square of the loop scale A_n/A_l of section 4.9, formed
between strobes, so the error keeps its slope at every input ratio. The
parts of D are 19 bits wide, T has 24-bit parts and P is exact. The
scale s is 14 for the index pair {4/16,5/16} (and the reserved value 3),
15 for {5/16,6/16} and 16 for {9/16,10/16}, taken from ``reg_index_pair``
with the strobe, because the detector slope grows with the modulation
index (section 3.4). The loop takes e = e_r, or e = 0 when the information
gate of section 3.2 closes for the strobe or the strobe carries a blank
mark (``ssp_dec_blank``, section 4.7). A marked strobe is otherwise taken
like any other: it moves R and the run count of the gate, and it reaches
the loop filter, so p is cleared and I takes no increment. After the
product the reference moves towards the strobe's own on-time correlation,
each part by itself,

.. math::

   R \leftarrow R + \lfloor (Y_{on} - R) / 2^{k} \rfloor,

k being TIM_INFO ``[10:8]`` of clock c, so R stays within the range of
Y_on. R is
updated on every ``ssp_dec_valid`` in every state, is not touched by a
timing clear or load, and is set to zero by reset. A positive P means the
late correlation is the larger one along R, so the samples are early, and
the loop raises the step to sample later. The correction therefore has the
sign of P.

A timing offset turns the decided correlation of each symbol by an angle
that follows the mean instantaneous frequency of its decided symbols, and
most of the detector slope comes from that turn. Against the carrier
reference of the PLL alone, that is with the error Re(Y_l) − Re(Y_e), a
carrier phase error ψ adds −Im(D)·sin ψ, which is a bias wherever the
decided symbols stop varying or a burst of wrong decisions
turns the decided branch faster than the PLL follows. Against the phase of
the strobe's own Y_on the turn cancels together with ψ and only the change
of magnitude is left. R follows the carrier phase with a time constant of
2^k symbols, several times faster than the PLL, and keeps most of the turn
of the strobe itself. The candidates at the threshold Eb/N0 of each pair,
with decisions from the float trellis and the PLL locked, are listed below
(``make analysis``, timing detector part, 32 trials of 300 symbols). The
slope is in units of Re(Y_l − Y_e) per sample at 4 samples per symbol, the
referenced forms are scaled by 1/\|Y_on\| of a noise-free signal, and
std/slope is the spread of one strobe in samples.

.. list-table::
   :header-rows: 1
   :widths: 16 10 32 14 14 14

   * - Pair
     - Eb/N0
     - Detector
     - Slope
     - Std
     - Std/slope
   * - {4/16,5/16}
     - 9.13
     - Re(Y_l − Y_e)
     - 0.807
     - 0.779
     - 0.97
   * -
     -
     - Re{(Y_l − Y_e)·conj(Y_on)}
     - 0.076
     - 0.728
     - 9.6
   * -
     -
     - \|Y_l\|^2 − \|Y_e\|^2
     - 0.070
     - 0.719
     - 10.3
   * -
     -
     - Re{(Y_l − Y_e)·conj(R)}, k = 3
     - 0.738
     - 0.791
     - 1.07
   * - {5/16,6/16}
     - 8.00
     - Re(Y_l − Y_e)
     - 1.282
     - 0.920
     - 0.72
   * -
     -
     - Re{(Y_l − Y_e)·conj(Y_on)}
     - 0.161
     - 0.840
     - 5.2
   * -
     -
     - \|Y_l\|^2 − \|Y_e\|^2
     - 0.160
     - 0.821
     - 5.1
   * -
     -
     - Re{(Y_l − Y_e)·conj(R)}, k = 3
     - 1.184
     - 0.938
     - 0.79
   * - {9/16,10/16}
     - 5.78
     - Re(Y_l − Y_e)
     - 3.443
     - 1.412
     - 0.41
   * -
     -
     - Re{(Y_l − Y_e)·conj(Y_on)}
     - 0.390
     - 1.137
     - 2.9
   * -
     -
     - \|Y_l\|^2 − \|Y_e\|^2
     - 0.419
     - 1.064
     - 2.5
   * -
     -
     - Re{(Y_l − Y_e)·conj(R)}, k = 3
     - 3.171
     - 1.434
     - 0.45

The two forms that reference the strobe's own phase would raise the timing
jitter by a factor of 6 to 10 at the same loop bandwidth, so neither is
built. The running reference with k = 3 keeps 91 to 93% of the slope of
the PLL-referenced error and raises std/slope by 10 to 11%. With k = 4 the
rise is 5 to 6%, and with k = 2 it is 21 to 23%. A static carrier phase
error has no effect, because R turns with it. Over random data at 30 dB the S-curve of Re(Y_l − Y_e) scales with the
cosine of the phase error (for pair {4/16,5/16} its peak of 0.46 at half
a sample falls to 0.36 at 45 degrees), while that of the chosen detector
is the same at every phase error from −45 to +45 degrees. Over a burst of
wrong decisions that turns the decided branch by ψ for five symbols, the
decay of R leaves 78% of the coupling of the PLL-referenced error at
k = 3 and 61% at k = 2 (estimate, not run).

3.2 Information gate
--------------------

Over a payload that repeats every one or two symbols a timing offset turns
every decided correlation alike, the PLL follows it, and the error carries
noise and carrier coupling but no timing. The gate therefore drops the
error of a strobe that lies inside a stretch of period one or two, and the
loop coasts until the data varies again, in the tracking gear on a long
mean of its integrator (section 3.5).

Each strobe carries the decided pair ``ssp_dec_pair`` = {U(n−1), U(n)},
U(n) in bits [1:0]. The detector keeps the earlier symbol of the pair of
the previous strobe, which is U(n−2), and a run count N_run of 3 bits.
On every ``ssp_dec_valid``, in every state and whatever the clears,

* the strobe repeats when U(n) of this strobe equals the kept U(n−2),
* N_run becomes min(N_run + 1, 7) when the strobe repeats and 0 otherwise,
* the kept symbol becomes U(n−1) of this strobe.

The gate closes for the strobe when TIM_INFO ``[0]`` is 1 and the new
N_run is TIM_INFO ``[6:4]`` or more. A run setting of 0 closes the gate for
every strobe. Reset sets N_run and the kept symbol to 0. The symbol of the
previous strobe is used even where a dropped decision request or a commit left a
gap between the two symbols. The gate acts on the loop error, and the
lock detectors and the resolver gate hold on it (sections 4.2 and 4.3).

The outcomes at the reset run setting of 2 are listed below for the
payloads of the acceptance tests, counted once a stretch has begun.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Decided symbols
     - Period
     - Gate
   * - Constant (0x00, 0xFF, 0x55 under the default map)
     - 1
     - Closed from the fourth symbol of the stretch
   * - Alternating symbols (0x33, 0x99)
     - 2
     - Closed from the fourth symbol of the stretch
   * - Fill (a, b, −a, −b)
     - 4
     - Open
   * - Random data
     - none
     - Closed for 1/16 of the strobes, where U(n) = U(n−2) and
       U(n−1) = U(n−3)
   * - Sync pattern 0xFE6B2840
     - none
     - Open from its fourth symbol. The first three can close after a
       periodic payload

With varying data the gate closes for 1/16 of the strobes. Per strobe, the
model gives the slope over random data between 0.03 and 3.2 times the mean
according to the decided symbols U(n−2), U(n−1) and U(n), largest for two
equal outer symbols, and 0.63 to 0.68 times the mean where U(n) = U(n−2)
(``make analysis``, timing detector part). The gate therefore lowers the
mean slope by about 4%. A weight taken from that table would favour
exactly the symbols whose turn the PLL absorbs in a long run, so the gate
is a yes or no on the run and no weights are applied.

3.3 Loop filter
---------------

The loop runs while the state is FINE, PLL, VERIFY or TRACK. In a LOST
that pulls (section 5.7) it also runs in every clock after one in which
``sync_carrier_lock`` is high, once the carrier lock has been low in an
earlier clock of the same LOST. For a strobe in clock c the shifts are
taken in clock c, the
tracking pair when ``sync_gear`` is high or the state is LOST, and the
gate of section 3.2 is decided from the pair, the blank mark and TIM_INFO
of clock c. With w = e·2^14,

.. math::

   p \leftarrow \lfloor w / 2^{kp} \rfloor, \qquad
   I \leftarrow \mathrm{sat}_{26}\left(I + \lfloor w / 2^{ki} \rfloor\right), \qquad
   \texttt{sync\_timing\_corr} = \mathrm{sat}_{26}(B + p).

A strobe with the gate closed or with a blank mark enters the filter as
e = 0, so p becomes 0 and I keeps its value. B is a register written with
I, from the same cases: I, except after a strobe of the tracking gear that
entered as e = 0, where it is ⌊M/2^6⌋, the coasting mean of section 3.5,
until the next strobe. A timing clear sets it to 0, a load to the loaded
value, and a stopped loop to I. I and M never wrap, which the bound checker
asserts and the formal proof of the timing integrator proves. The
proportional term p and B are kept until the next strobe, because the
correction is a rate.

One multiplier of 19 by 18 bits, pipelined in two stages, forms both
products of P on consecutive clocks. The pipeline is listed below. I and p
change in clock c + 9, ``sync_timing_int`` (I sign-extended) with them, and
``sync_timing_corr`` in clock c + 10. Strobes come at least 15 clocks apart,
so the multiplier and the integrator are free when the next strobe
arrives.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Clock
     - Work
   * - c
     - Strobe. D, R, the gate, the index pair, the shifts, Re(D) for the
       lock value and Y_on − R into flops, N_run updated
   * - c + 1
     - Re(D)·R_re into the multiplier. \|Re(D)\| for the lock detector.
       R updated
   * - c + 2
     - Im(D)·R_im into the multiplier
   * - c + 3
     - First product held
   * - c + 4
     - Sum of the two products into P
   * - c + 5
     - ⌊P/2^s⌋ saturated and gated into e
   * - c + 6
     - Gain shifts of w
   * - c + 7
     - I + ⌊w/2^ki⌋ into a 33-bit flop
   * - c + 8
     - Saturation into I, B, p and the take of M (section 3.5), and the
       closed-strobe count moved
   * - c + 9
     - I, B and p valid, sum B + p. For a taken strobe the
       difference 2^6·I − M
   * - c + 10
     - ``sync_timing_corr``. For a taken strobe ⌊d/2^k⌋
   * - c + 11
     - For a taken strobe M updated

The added clocks stay within one symbol at every rate, so the loop delay
counted in symbols is unchanged. In any other state, and in the other
clocks of LOST, the loop is stopped. p is zero
from the first clock in which the loop is stopped, I is held, and a strobe
in flight in that clock is dropped. In SEARCH, and in LOST while the loop
is stopped, the Farrow step therefore carries I alone. A timing clear
(section 5.3) sets I and p to zero, and a strobe in the clear clock or in
flight is dropped. A load on entry to LOST
(section 5.7) sets I to the copy and p to zero in the clock after the
entry, and a strobe in flight is dropped. A strobe is in flight from its
clock c to clock c + 8.

3.4 Gains
---------

A correction held for one symbol moves the sampling instant by
4·corr·2^−30 samples. With a detector slope of K_e LSB per sample of
timing error, the loop gains per symbol are K_p = K_e·2^(−14−kp) and
K_i = K_e·2^(−14−ki). \|R\| follows \|Y_on\|, which is 25,600·g at the AGC
reference, g being the signal share of the AGC level at 5 input samples
per symbol. K_e therefore grows with g^2 and with the modulation index,
and the error scale of section 3.1 halves it from pair to pair. The
reset shifts are kept (``TIM_ACQ`` kp = 3, ki = 11 and ``TIM_TRK`` kp = 5,
ki = 13). K_e, the gains and the phase margins at tentative depth 4 are
listed below for each pair at its threshold Eb/N0 and at 30 dB
(``make analysis``, timing detector part). The margins are those of a
discrete loop with D + 5 symbols from an instant to the step that corrects
it, the instant integrating the step. At depth 1 and 2 they are 3 to 11
degrees higher. The gate lowers K_e by a further 4% on random data, which
the figures leave out.

.. list-table::
   :header-rows: 1
   :widths: 14 8 7 9 9 10 9 9 10 9

   * - Pair
     - Eb/N0
     - g
     - K_e
     - ACQ K_p
     - ACQ K_i
     - ACQ margin
     - TRK K_p
     - TRK K_i
     - TRK margin
   * - {4/16,5/16}
     - 9.13
     - 0.875
     - 5,650
     - 0.043
     - 1.7e−4
     - 63.7
     - 0.011
     - 4.2e−5
     - 65.6
   * -
     - 30
     - 1.0
     - 8,410
     - 0.064
     - 2.5e−4
     - 55.2
     - 0.016
     - 6.3e−5
     - 68.7
   * - {5/16,6/16}
     - 8.00
     - 0.846
     - 4,240
     - 0.032
     - 1.3e−4
     - 67.3
     - 0.0081
     - 3.2e−5
     - 61.9
   * -
     - 30
     - 1.0
     - 6,180
     - 0.047
     - 1.8e−4
     - 62.2
     - 0.012
     - 4.6e−5
     - 66.5
   * - {9/16,10/16}
     - 5.78
     - 0.776
     - 4,770
     - 0.036
     - 1.4e−4
     - 66.1
     - 0.0091
     - 3.6e−5
     - 63.6
   * -
     - 30
     - 1.0
     - 7,980
     - 0.061
     - 2.4e−4
     - 56.6
     - 0.015
     - 5.9e−5
     - 68.4

With the error of the earlier design, Re(Y_l) − Re(Y_e) at one scale for
every pair, K_e at 30 dB ran from about 5,800 to 22,300, and pair
{9/16,10/16} kept only about 6 degrees of phase margin at depth 4 (35 at
depth 1) with the acquisition shifts, by the same loop model. Beyond half
a sample the detector flattens.

The acquisition pair is overdamped on purpose. Its wide proportional path
pulls in a symbol phase up to half a symbol off within the PLL dwell,
because the coarse search resolves the phase only to a quarter of a symbol
and can leave one. The tracking pair must hold the integrator left by
acquisition, which can be several times its final value, without the error
leaving the linear part of the detector. A 100 ppm clock error at 5
samples per symbol needs I near 1.3e5, well inside the range of ±2^25.

The gate adds no delay, because it uses only the decided symbols of the
strobe and its predecessor. In FINE the PLL is off and the carrier turns
by up to 0.3% of a cycle per symbol. R follows that turn, so the detector
keeps its slope through the fine dwell, where the PLL-referenced error was
scaled by the cosine of an unlocked phase.

The decisions of FINE are still poor, because the carrier is not steered,
and at the acquisition pair the proportional path turns their errors into
steps of up to an eighth of a sample per symbol, the limit of the
correction. The tracking pair in FINE and a loop stopped in FINE were
therefore compared with the design, which keeps the acquisition pair from
FINE on. The clock-error analysis of the reference model (``make
analysis`` with its options for the shifts of FINE, first acquisition
round at the threshold Eb/N0 with the referenced error and its gate) ran
the three settings on the same seeds, with the acquisition pair from PLL
on in each. Its first-round locks, out of 80 rounds at each of +100, 0 and
−100 ppm per pair, are listed below.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Pair
     - ``TIM_ACQ`` in FINE (the design)
     - ``TIM_TRK`` in FINE
     - Loop stopped in FINE
   * - {4/16,5/16}
     - 176 of 240
     - 185 of 240
     - 166 of 240
   * - {5/16,6/16}
     - 213 of 240
     - 220 of 240
     - 198 of 240
   * - {9/16,10/16}
     - 227 of 240
     - 229 of 240
     - 225 of 240

Over the nine rows of pair and clock error the rms timing error at the
start of PLL lies between 0.09 and 0.60 samples with the acquisition pair
in FINE, between 0.04 and 0.49 with the tracking pair, and between 0.28
and 0.59 with the loop stopped, which leaves the instant where the coarse
pick and the drift put it. The gain of the tracking pair is about one
standard deviation of a count of 240. A copy of the design with the
tracking pair in FINE framed 36, 38 and 40 of 40 threshold cold starts in
``make acq-trials``, where the design frames 38, 39 and 40 in the same
set (acquisition chapter, section 10), and lost
seeds 14 and 20 of pair {4/16,5/16}, which the design frames. In seed 14
the instant left FINE closer than in the design, and then walked by 0.4
symbol in PLL while the carrier was pulled in from 0.3% of Rs. Seed 20
failed its first round in both, and with the tracking pair a verify
restart delayed its retry, which then locked to a wrong frequency. The same
copy framed one more trial in each of the fail_first sets of pairs
{4/16,5/16} and {5/16,6/16} and the depth1 set of pair {4/16,5/16}. The
acquisition pair therefore stays in FINE.

The share g falls as the input ratio rises, because the AGC levels the
whole input band (section 4.9). Relative to the reference link the
detector slope falls with g^2 and the PLL slope with g (carrier NCO
chapter, section 6). At a pair's float 1e-3 point g is 0.23, 0.21 and
0.16 at 288 input samples per symbol, which would leave the timing gain at
0.04 to 0.07 of its design value. The detector therefore takes the
reference T = R·(A_n/A_l)^2 and the PLL the error e·A_n/A_l, A_l being the
loop amplitude of section 4.9, a short mean of the on-time magnitude. The
loop gains are then those of the table above at every input ratio and
Eb/N0, for the acquisition and the tracking pairs alike, and software
writes the reset ``TIM_TRK`` and ``PLL_TRK`` at every rate. At the
reference link A_l = A_n, the scale is exactly one and every value of the
loops is as before. The lock values (the timing value of section 4.1 and
the carrier and trellis values) take the unscaled correlations, so their
thresholds keep the scale of section 4.9 and are not corrected twice.

The step correction is counted in Farrow input samples, so the timing gain
per symbol also goes as 5/F, F being the Farrow input rate of 4 to 8
samples per symbol, which the amplitude scale leaves alone. At F = 4 (160
and 288 input samples per symbol with the half-band decimating) the gain
is 1.25 times that of the reference link, and at F = 8 (16 input samples
per symbol) 0.625 times. The acquisition pair of {4/16,5/16} at 30 dB and
depth 4 then keeps 48 degrees of margin at F = 4 and 65 at F = 8 against
55 at F = 5 (Known issues, ``sync:farrow_gain``).

A_l follows the signal within a few symbols, so a signal that returns
after a dropout or a fade meets a scale near one within about 16 symbols.
A_l never falls below the floor A_f, so the timing scale is at most 1/f^2
and the PLL scale 1/f (23.5 and 4.8 at 287.5 input samples per symbol on
pair {9/16,10/16}). On noise alone A_l sits at the floor, and the noise at
the matched filter falls as sqrt(5/r) relative to the reference link while
f stays above sqrt(5/r). The scaled noise error of the PLL is therefore at
most sqrt(5/r)/f and that of the detector at most 5/(r·f^2) of the noise
error of the reference link, so in LOST and in a dropout before the loss
flag the loops walk no faster than they do at the reference link. The
frequency average, the drift check of VERIFY and the alias unit take
frequency words and decided phases, which do not depend on the signal
level, and need no scale. The FLL discriminator is a difference of search
metrics, whose slope also falls with the share, and is not scaled (Known
issues, ``sync:ratio_fll_gain``).

3.5 Coasting
------------

Through a gated stretch p is zero, so the instant drifts by the error of
the rate that the step carries. The design keeps a drift budget of 0.15
symbol over 8,000 gated symbols at the threshold Eb/N0 of each pair, a
stretch that the sync patterns, with 13 open strobes in a frame of a 32-bit
pattern and 29 of a 64-bit one, cannot be relied on to hold. The last I,
which the step carried in the design before, misses it by a wide margin:
its rate jitter at the threshold of pair {4/16,5/16} is 3.2e−4 samples per
symbol (table below), so one sample, a quarter of a symbol, takes about
3,000 gated symbols at one sigma. ``make ber-coast`` lost lock on that pair
1, 3 and 5 times on seeds 1 to 3 in that way, the instant 0.25 to 0.44
symbol away from its value at TRACK entry at the first loss.

The error of I is the loop's answer to the noise of the recent strobes and
averages out over a few hundred symbols, whereas the true rate changes
only with the clock error and the Doppler of the symbol clock. In the
tracking gear the loop therefore keeps a coasting mean M of I, with 6
fraction bits over the 26 bits of I, and a closed strobe steps on M instead
of I. M is distinct from the history mean H of section 4.8.

* While ``sync_gear`` is low, M takes 2^6·I in every clock, its shift k is
  6, its step count is 0 and the closed-strobe count C is 63 (6 bits). A
  clear or load of the loop therefore reaches M a clock after I.
* Every strobe of the tracking gear (``sync_gear`` in its clock c) that
  reaches the filter moves C in clock c + 8: to min(C + 4, 63) when it
  enters as e = 0 (gate closed or blank mark), and to max(C − 1, 0)
  otherwise.
* Such an open strobe is taken by M when C is below 8 before its move. In
  clock c + 9 the 33-bit difference d = 2^6·I − M is formed from the new
  I, in clock c + 10 the step ⌊d/2^k⌋, and M takes M + ⌊d/2^k⌋ at the end
  of clock c + 11. After 2^k taken strobes k grows by one, up to 12, which
  it reaches after 4,032 taken strobes, so M is about the mean of I over
  every taken strobe since TRACK began and then a mean with a time
  constant of 4,096 strobes. From k = 10, after 960 taken strobes, the
  loop history takes M (section 4.8).
* A strobe of the tracking gear that enters as e = 0 sets the base B of
  section 3.3 to ⌊M/2^6⌋ in clock c + 8, so the correction from clock
  c + 10 on is the mean (p is zero). M does not move while the loop
  coasts, because only an open strobe is taken. The next strobe that
  reaches the filter writes B again, and a timing clear, a load and a
  stopped loop set it as section 3.3 gives.

M lies between its old value and 2^6·I of its take, so it stays within
2^6 times the limits of I. The difference, the shift and the sum take one
clock each, and the next strobe comes long after them.

The count C keeps M off the sync patterns of a constant payload. Random
data closes 1/16 of the strobes and keeps C near zero, so M takes nearly
every open strobe. A constant or alternating payload in frames closes every
strobe but those of each sync pattern, 13 of the default 32-bit pattern and
29 of a 64-bit one, the longest that SYNC_LEN sets, which bring C from 63
down to 50 or 34 and no further, so M takes none of them. After a periodic
stretch random data takes 56 open strobes to bring C below 8. Were M to
take them, the sync strobes would pull I and M after it, and the closed
strobes, which step on M, would integrate I a second time: the linear model
below ran away on that loop (instant rms of 45 samples over 360,000
symbols, pair {4/16,5/16}). With M held, the sync strobes steer the instant
through I and p alone, a second-order loop with K_p and K_i scaled by the
open share of the frame, whose steady state absorbs a constant error of M
in I. A released payload of period four keeps the gate open and tracks as
random data does (section 3.6).

The figures below come from a linear model of the loop with the tracking
shifts at the threshold Eb/N0 and tentative depth 2, driven by the spread
per strobe of section 3.1 and a 100 ppm clock error (``make analysis``,
timing detector part, which computes M and C as above). The first table
runs 360,000 symbols of random data, which the model leaves ungated, and
of constant payload in default frames of 512 symbols with 13 open strobes
each, after 40,000 symbols of random data, the instant in samples at 4 per
symbol.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - Pair
     - Rate jitter of I, samples per symbol
     - Rate jitter of M, samples per symbol
     - Instant rms, random data
     - Largest, random data
     - Instant rms, framed constant payload
     - Largest, framed constant payload
   * - {4/16,5/16}
     - 3.2e−4
     - 1.1e−5
     - 0.095
     - 0.43
     - 0.10
     - 0.34
   * - {5/16,6/16}
     - 2.1e−4
     - 8.3e−6
     - 0.063
     - 0.30
     - 0.065
     - 0.24
   * - {9/16,10/16}
     - 1.2e−4
     - 4.7e−6
     - 0.037
     - 0.16
     - 0.036
     - 0.13

With the last I the framed constant payload gave an instant rms of 0.32,
0.25 and 0.12 samples and a largest error of 1.01, 0.81 and 0.38 samples,
because every closed strobe carried the noise that the sync strobes put
into I. With a 64-bit sync pattern, 29 open strobes a frame, the framed
constant payload gives 0.090, 0.059 and 0.036 samples rms and 0.33, 0.24
and 0.13 samples at most, and M takes none of its strobes.

The second table gives the drift over a stretch of 8,000 gated symbols
that starts n symbols after TRACK entry, in symbols, over 1,000 trials
that enter TRACK with I off by up to twice the clock error, random data
closing 1/16 of the strobes before the stretch. It lists the rms and the
99th percentile of the drift with the step on the last I and on M, and
the median and 99th percentile of the largest excursion over the same
stretch of framed constant payload, where the sync strobes steer.

.. list-table::
   :header-rows: 1
   :widths: 16 8 19 19 19

   * - Pair
     - n
     - Last I, rms and 99%
     - M, rms and 99%
     - M, framed, median and 99%
   * - {4/16,5/16}
     - 500
     - 0.62, 1.60
     - 0.45, 1.02
     - 0.12, 0.30
   * -
     - 1,000
     - 0.64, 1.58
     - 0.19, 0.48
     - 0.059, 0.15
   * -
     - 2,000
     - 0.66, 1.63
     - 0.090, 0.23
     - 0.045, 0.10
   * -
     - 4,000
     - 0.66, 1.69
     - 0.048, 0.13
     - 0.042, 0.087
   * -
     - 12,000
     - 0.65, 1.69
     - 0.023, 0.057
     - 0.041, 0.092
   * - {5/16,6/16}
     - 500
     - 0.40, 1.02
     - 0.42, 0.92
     - 0.13, 0.33
   * -
     - 1,000
     - 0.40, 1.00
     - 0.16, 0.38
     - 0.049, 0.14
   * -
     - 4,000
     - 0.42, 1.06
     - 0.037, 0.10
     - 0.025, 0.057
   * - {9/16,10/16}
     - 500
     - 0.25, 0.67
     - 0.39, 0.79
     - 0.11, 0.27
   * -
     - 1,000
     - 0.24, 0.63
     - 0.14, 0.30
     - 0.042, 0.11
   * -
     - 4,000
     - 0.25, 0.66
     - 0.024, 0.057
     - 0.016, 0.034

From 1,000 symbols of TRACK on, a framed stretch stays within the budget
at the 99th percentile on pairs {5/16,6/16} and {9/16,10/16} and reaches
0.15 symbol on pair {4/16,5/16}, from 2,000 on it stays within on every
pair, and from about 4,000 symbols on so does a stretch without any open
strobe. Earlier, M still carries the settling of I after the gear step,
and at n = 500 it is no better than the last I on pairs {5/16,6/16} and
{9/16,10/16} (0.42 and 0.39 symbol rms, against 0.40 and 0.25): a stretch
that begins within about 2,000 symbols of TRACK entry is outside the
budget (Known issues, ``sync:coast_early``). M follows a change of the
symbol rate with a time constant of up to 4,096 taken strobes, so a rate
that changes during the link is followed with that lag; the carrier
Doppler ramps of the acceptance rows do not move the symbol rate.

At the top level, ``make ber-coast`` on pair {4/16,5/16}, seeds 1 to 3,
holds lock through every stretch (no loss in any run, against 1, 3 and 5
with the last I) with the bit error rate of every payload class under its
line; the fill stretches read 1.39e−3, 6.7e−4 and 1.91e−3. Pair {5/16,6/16}
loses lock in none of its three runs (against 0, 1 and 4), and every class
is under its line but fill 0x55 of seed 2 (Known issues,
``coast:pair1:seed2``). Pair {9/16,10/16} loses it once on each seed
(against 0, 0 and 2 with the last I), at symbols 82,054, 100,674 and 15,114
in stretches of 0x00, 0x55 and 0x55. With the history still on H these
losses came within 50 symbols of the same points, with the instant within
0.02 symbol of its lock point (``+TRACE_ACQ``), flagged by the loss
statistic on seeds 1 and 2 and with the trellis flag low on seed 3, so they
do not come from the coasting drift (Known issues,
``sync:coast_threshold``). Over that run of pair {9/16,10/16} seed 1 the
sampling instant in TRACK spans 0.80 to 0.85 symbol (standard deviation
0.007), against 0.76 to 0.88 (0.016) with the last I. On the design of
commit 12b5c00 every run reads as above but seed 3 of pair {5/16,6/16},
which loses lock once at symbol 64,068 in a stretch of 0x55 with every
lock flag set (Known issues, ``coast:pair1:seed3``, not traced).

3.6 Released periodic payloads
------------------------------

Frame sync releases a payload of period four when a quarter of its bits
differ from the bit two symbols earlier and an eighth of its bits lie on
symbols that step by two or more indices from the symbol two earlier
(pcpm_fs frame synchronizer and byte stream output, section 5.3). No payload of
period one or two passes, and on a released payload of period four the
gate of section 3.2 stays open on every strobe. The loop therefore tracks
on the referenced error of such a payload alone, and its lock point is
where the mean error of that payload crosses zero.

The S-curves of the gated detector were taken on all 39 released payloads
of period four (one per rotation class), each at both alignments to the
index phase, with the carrier locked by the PLL, the timing held at offsets
from −1 to +1 sample in steps of 0.25 sample, decisions from the float
trellis, 30 dB, no carrier offset, two trials of 300 symbols per payload
and 16 random-data trials (``make ted-periodic``, first part). The zero of
each curve is taken from the sign change nearest the lock point and is
given against the zero of random data. The results per index pair are
summarized below.

.. list-table::
   :header-rows: 1
   :widths: 16 14 18 26 26

   * - Pair
     - Random zero
     - Random slope
     - Largest zero offset
     - Slope against random
   * - {4/16,5/16}
     - +0.005
     - 0.852
     - 0.017 (0x29, alignment 0)
     - 0.348 (0x19) to 1.884
   * - {5/16,6/16}
     - +0.003
     - 1.224
     - 0.012 (0x6F, alignment 1)
     - 0.354 (0x7F) to 1.888
   * - {9/16,10/16}
     - +0.002
     - 3.131
     - 0.007 (0x7F, alignment 1)
     - 0.314 (0x7F) to 1.802

Zeros and offsets are in samples at 4 samples per symbol, and the slope is
in the units of section 3.1 per sample. The fill byte 0x02 (symbols −3,
−3, −3, +1) is listed below for both alignments.

.. list-table::
   :header-rows: 1
   :widths: 20 16 22 22

   * - Pair
     - Alignment
     - Zero offset
     - Slope against random
   * - {4/16,5/16}
     - 0
     - −0.000
     - 0.534
   * -
     - 1
     - +0.015
     - 0.353
   * - {5/16,6/16}
     - 0
     - −0.011
     - 0.498
   * -
     - 1
     - −0.002
     - 0.370
   * - {9/16,10/16}
     - 0
     - +0.002
     - 0.396
   * -
     - 1
     - −0.006
     - 0.320

Every zero lies within 0.017 sample (0.0043 symbol) of the random-data
lock point. The model therefore does not support a detector bias on these
payloads. The sampling phase cycle of ``accept_cold_fill02_idx0_seed2``
spans about 0.17 symbol (0.67 sample) around the lock point, forty times
the largest offset found. The curves hold their sign out to ±0.75 sample
on most payloads, and some turn over at ±1 sample where the trellis
decides another periodic sequence.

A gate that also closes on period four was tried in the model. It counts
the strobes whose U(n) equals U(n−4) in a run of its own and closes the
gate from a run of 4, so it closes on every released payload of period
four and on about 0.4% of random strobes. The closed loop was run from the
lock point over 8,192 symbols of framed payload (1,024-bit frames with the
sync pattern, carrier offset Rs/64, PLL locked, 8 trials) with the model
gains of the acquisition gear and with those gains divided by 4 for the
tracking gear (``make ted-periodic``, second part). The sampling error of
pair {4/16,5/16} after the first 1,024 symbols is listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 10 16 14 12 12 24

   * - Payload
     - Eb/N0
     - Gains
     - Gate
     - Mean
     - Rms
     - Range
   * - Random
     - 30
     - Tracking
     - Present
     - +0.002
     - 0.009
     - −0.029 to +0.034
   * - 0x02
     - 30
     - Tracking
     - Present
     - −0.000
     - 0.015
     - −0.066 to +0.051
   * - 0x02
     - 30
     - Tracking
     - Period four
     - −0.005
     - 0.019
     - −0.069 to +0.050
   * - 0x02
     - 30
     - Acquisition
     - Present
     - −0.004
     - 0.025
     - −0.113 to +0.095
   * - 0x02
     - 30
     - Acquisition
     - Period four
     - −13.2
     - 33.7
     - −150.5 to +2.4
   * - Random
     - 9.13
     - Tracking
     - Present
     - +0.005
     - 0.094
     - −0.344 to +0.357
   * - 0x02
     - 9.13
     - Tracking
     - Present
     - +0.007
     - 0.189
     - −0.620 to +0.682
   * - 0x02
     - 9.13
     - Tracking
     - Period four
     - −2.21
     - 7.55
     - −38.2 to +0.96

The present gate holds the lock point on 0x02 within 0.07 sample at 30 dB,
and no cycle like that of the top level appears. At the tracking gains the
same run of pair {5/16,6/16} stays within 0.051 sample at 30 dB and 0.49
sample at 8.00 dB, and that of pair {9/16,10/16} within 0.037 and 0.48
sample at 30 and 5.78 dB. At the acquisition gains pair {9/16,10/16}
wanders over −0.86 to +0.93 sample on 0x02 at 30 dB against −0.28 to +0.19
on random data. The period-four gate
leaves the loop to the 13 open strobes of each sync pattern, and in the
model it loses the timing on 0x02 at the acquisition gains at 30 dB and at
the tracking gains at the threshold on every pair, and at the tracking
gains at 30 dB on pair {9/16,10/16}. It is not built. At the threshold the
acquisition gains of the model also lose the timing on random data on
every pair, and the tracking gains lose it in one trial of pair
{9/16,10/16} with either gate, so those rows are not a test of the gate.

The top-level cycle comes from the DC removal of the input conditioning,
which the closed loop of the model leaves out. A payload of period P symbols turns the carrier phase by
Φ = Σ h_i a_i / 2 cycles per period, so at a carrier offset of f cycles
per symbol the received signal is periodic and carries a spectral line at
zero frequency whenever P·f + Φ is a whole number. For 0x02 on pair
{4/16,5/16}, Φ = −17/16 and the line falls at zero at f = +1/64, which is
the offset of the failing row. The DC removal then learns part of the
line in SEARCH and FINE and holds it from PLL on, so part of the wanted
signal is cancelled, and the timing and carrier loops follow the residue. On a payload of period two or
four the two symbols under each index add to an even number, so Φ is a
multiple of 1/16 on every pair and the condition can only hold at
multiples of Rs/64. Within the acquisition range of ±0.02 Rs these are
exactly zero and ±Rs/64. Once a lock is released every payload is
delivered, so the exposure covers every payload of period one, two or
four, released or not. Of these 136 payload and alignment cases, 22, 26
and 12 carry a line of 0.3 of the unit envelope or more at one of the
three offsets for the three pairs (18, 22 and 8 of them released). The
strongest are alternating symbols (0x99) at ±Rs/64 with 0.99 to 0.998 and
(−1, −1, +1, +1) (0x5A) at zero offset with 0.69 to 0.93, against 0.375
for 0x02 on pair {4/16,5/16}. These counts and amplitudes were computed
from the modulator of the model and are not part of a make target, and
payloads of longer period were not counted.

The cycle was measured at the top level with ``+TRACE_SYMBOLS`` on the
row ``accept_cold_fill02_idx0_seed2`` and on variants of it, pair
{4/16,5/16} and testbench seed 2 unless noted. The IN_DC rows were run on a
probe copy of the testbench that writes IN_DC after the link is set up,
which is not part of the test list. The swings are taken from 2,048
symbols after TRACK to the end of the run and are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 12 24 18 18 18

   * - Fill
     - Offset
     - Input conditioning
     - TIMING_INT peak to peak
     - NCO_FREQ peak to peak (Rs)
     - Frames right
   * - 0x02
     - +Rs/64
     - DC shift 12 (reset)
     - 669,942
     - 1.7e−4
     - 30 of 32
   * - 0x02 (seed 1)
     - +Rs/64
     - DC shift 12 (reset)
     - 663,310
     - 1.7e−4
     - 32 of 32
   * - 0xFD
     - −Rs/64
     - DC shift 12 (reset)
     - 636,894
     - 1.6e−4
     - 32 of 32
   * - 0x02
     - +Rs/64
     - DC shift 9
     - 2,043,824
     - 4.8e−4
     - none delivered
   * - 0x02
     - +Rs/64
     - DC shift 15
     - 79,692
     - 1.9e−5
     - 32 of 32
   * - 0x02
     - +Rs/64
     - DC removal off
     - 50,776
     - 2.6e−6
     - 32 of 32
   * - 0x02 (seed 1)
     - +Rs/64
     - DC removal off
     - 59,538
     - 2.5e−6
     - 32 of 32
   * - 0x02
     - −Rs/64
     - DC shift 12 (reset)
     - 58,560
     - 3.0e−6
     - 32 of 32
   * - 0x02
     - 0
     - DC shift 12 (reset)
     - 45,646
     - 1.5e−5
     - 32 of 32
   * - 0xFD
     - +Rs/64
     - DC shift 12 (reset)
     - 50,990
     - 2.8e−6
     - 32 of 32
   * - 0x7F
     - +Rs/64
     - DC shift 12 (reset)
     - 53,236
     - 3.0e−6
     - 32 of 32
   * - 0x2A
     - +Rs/64
     - DC shift 12 (reset)
     - 43,578
     - 2.7e−6
     - 32 of 32
   * - 0x2A
     - −Rs/64
     - DC shift 12 (reset)
     - 209,784
     - 1.6e−4
     - 23 of 31
   * - 0x2A
     - −Rs/64
     - DC removal off
     - 45,900
     - 2.7e−6
     - 32 of 32
   * - 0x2A (pair {5/16,6/16})
     - −Rs/64
     - DC shift 12 (reset)
     - 75,640
     - 1.4e−4
     - 21 of 28
   * - 0x2A (pair {5/16,6/16})
     - −Rs/64
     - DC removal off
     - 24,918
     - 2.5e−6
     - 32 of 32
   * - 0x1B (pair {9/16,10/16})
     - ±Rs/64
     - DC shift 12 (reset)
     - 23,930 and 22,230
     - 3.3e−6 and 2.7e−6
     - 32 of 32

Where a strong line sits at zero, the loops are disturbed and frames are
lost or delivered wrong, and with the DC removal off the same runs deliver
every frame right. The table was taken before the loop changes merged
at the end of this round. On the merged design the reset DC removal gives
8 of 34 wrong frames for 0x02, 14 of 30 for 0x2A on pair {4/16,5/16} and
7 of 26 for 0x2A on pair {5/16,6/16} (seed 1 for the last), and every one
of these runs delivers 34 right frames with the DC removal off. For 0x02 the disturbance is a cycle of about 1,960 symbols
and TIMING_INT and NCO_FREQ move against each other (correlation −0.98 on
seed 2). The decisions of the trellis on the payload are right throughout.
In the failing run the only wrong decisions are four symbols of the sync
pattern in two frames at the late end of the cycle, so the wrong bytes are
the pattern bytes of frames accepted in FLYWHEEL. The cycle is already
present between TRACK and frame LOCK, before the release.

The wrong bytes of 0x2A at −Rs/64 lie in the payload as well as in the
pattern. Fill 0x0F at zero offset, which also meets the condition, reaches
no frame LOCK on pair {4/16,5/16} with the DC removal on or off, so that
run does not separate the two causes.

The timing detector is therefore not the cause, and no change of it or of
its gate is proposed. The fix belongs to the DC removal of the input
conditioning (for example holding the DC estimate once the controller
reaches TRACK, or a slower estimator), with its own analysis of the DC
offsets that the input must follow (Known issues, ``in:dc_line``). The
constant-modulus DC estimate of the input conditioning chapter (section
4.1) does not follow the line at 30 dB and is removed in place of the
input mean when the two differ, and the row passes with it.

3.7 Fill stable points
----------------------

On the fill (+1, +3, −1, −3), a payload of the form (a, b, −a, −b), the
timing loop has stable points about a third of a symbol on either side of
the right one. The reference model (``make analysis``, timing detector
part, fill at 30 dB, carrier locked, timing held at offsets from −2 to +2
samples in steps of 0.25, 32 trials of 300 symbols) gives the stable
points below for each detector form of section 3.1, in samples at 4 per
symbol, together with the period that the trellis decides there.

.. list-table::
   :header-rows: 1
   :widths: 16 24 24 36

   * - Pair
     - Early point, decided
     - Late point, decided
     - Detector forms
   * - {4/16,5/16}
     - −1.32, (+1, −3, −1, +3)
     - +1.07, (−3, −3, +3, +3)
     - all four within 0.05 sample
   * - {5/16,6/16}
     - −1.38, (+1, −3, −1, +3)
     - +1.10 and +1.89, (−3, −3, +3, +3) and (−3, −1, +3, +1)
     - all four within 0.05 sample
   * - {9/16,10/16}
     - −1.48, (+1, −3, −1, +3)
     - +1.13, mixed
     - all four within 0.05 sample

From about 0.6 sample off the trellis decides another payload of period
four that fits the shifted signal almost as well, and every detector of
section 3.1, the non-coherent \|Y_l\|^2 − \|Y_e\|^2 included, takes its
correlations along that decided branch and crosses zero again. The false
points therefore belong to the decisions on this payload, not to the form
of the detector, and no change of the detector or its gate removes them:
the right point pulls in only from within about 0.6 sample, the sign
changes lying between ±0.5 and ±0.75 sample on every pair. A cold start on
the fill frames only when the instant leaves the fine search within that
range, which rests on the coarse phase pick and on the acquisition gear in
FINE, where the carrier is not yet steered. No change is made here (Known
issues, ``sync:fill_stable_points``).

The cold-start rows of the fill at zero offset and 30 dB
(``accept_cold_fill_bound_idx0`` to ``_idx2``) were run with ``+TRACE_ACQ``
on a probe copy of the testbench that clears IN_DC ``[8]`` after the link
is set up, which is not part of the test list, on seeds 1 to 4, with the
lock point near 0.82 symbol of the trace's sampling phase. Pairs
{4/16,5/16} and {5/16,6/16} framed within the bound on two seeds each. In
three of their four misses (pair {4/16,5/16} seed 4, pair {5/16,6/16}
seeds 3 and 4) the instant entered FINE at 0.40 to 0.44 symbol, that is
0.38 to 0.43 symbol early and beyond the pull-in of the right point, and
TRACK held it at 0.48 to 0.50, the early false point; in the fourth (pair
{4/16,5/16} seed 1) TRACK held 0.77 and frame sync found no lock. Pair
{9/16,10/16} framed on none of the four within the bound: seed 2 reached
TRACK on the right point at symbol 5,735, and seeds 1, 3 and 4 failed
VERIFY, their retries settling at 0.37 to 0.46. Where the instant enters
FINE decides these runs, which is the coarse phase pick.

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

Over a payload of period one or two the detector values carry no lock
information, so every detector holds while the information gate of
section 3.2 is closed. The hold flag h of a strobe is the gate's decision
for it, TIM_INFO ``[0]`` set and the new N_run at or above the run
setting. A value is skipped as listed below, in addition to the marked
symbols of section 4.7.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Detector
     - Value skipped
   * - Carrier
     - The value of a strobe with h set
   * - Timing
     - The value of a strobe with h set, two clocks later with its
       ``tloop_err_valid``
   * - Trellis
     - Every ``vit_metric_valid`` while H is set. H is the h of the last
       ``ssp_dec_valid``, taken two clocks after that strobe, and is set to
       zero by reset only

A skipped value neither adds to the sum nor counts toward the window, so
a flag neither sets nor clears through a gated stretch and the window in
progress resumes where it stopped. With varying data the gate closes for
about 1/16 of the strobes, which lengthens a window by the same share.
On noise alone the decided pairs are not periodic, so the windows keep
running. A run setting of 0 closes the gate for every strobe and holds
every detector at its cleared value, so the link cannot lock with it.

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

On a payload of period one or two both index phases read the signal
alike, and a report goes against the selection by chance. A count D of
17 bits therefore tracks the share of gated strobes since the last
report. One clock after each ``ssp_dec_valid`` D moves up by one when
the strobe's h (section 4.2) is set and down by one otherwise, saturating
at +65,535 and −65,535, so the rule holds for every window that the
RESOLVER register allows. A report in clock r is dropped when D ≥ 0 in clock r,
that is when at least half the strobes since the report before were
gated. A dropped report does not reach the controller. It neither sets
nor clears the resolver flag, switches no hypothesis, starts no verify
window and does not count as the report before in TRACK. Every report,
kept or dropped, restarts D from zero together with the step of its own
clock. Reset sets D to zero and the clears leave it alone.

With the default frame a stretch of fill keeps at most 16 open strobes in
every 512 symbols (section 3.2), so every report whose window lies in it
is dropped, and a report that straddles the start or end of a stretch is
judged by the majority of its strobes. With varying data or noise alone
the gate closes for about 1/16 of the strobes and a report is dropped
only when the decisions repeat for half its window. A dropout is
therefore still flagged by its first strong report. In ``make ber-coast``
before this rule, strong reports against the selection with leads of
17,866 to 74,083 inside fill stretches cleared the resolver flag and took
the link from TRACK to LOST while the trellis detector's own flag stayed
set (pair {4/16,5/16} seed 1, and pair {9/16,10/16} seed 3 with the loss
statistic off).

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

Above 5 input samples per symbol every threshold of this table is scaled
to the signal's share of the AGC level (section 4.9), because the values
fall with it.

The windows keep their default of 2^6 symbols, so a dropout is flagged within
two windows (128 symbols) when the values fall. The AGC brings noise alone
up to its reference level, and on that noise the carrier and trellis values
stay above their unlock thresholds and the timing value below its own, so
the loss statistic of section 4.5 flags a dropout instead.

4.5 Loss statistic
------------------

In TRACK the controller also judges the lock from the verify increments of
``pcpm_srch``, which measure how far the centre trellis outgrows its
neighbours and the other hypothesis. They grow with the signal amplitude
at the matched filter, so they are judged against thresholds scaled to its
measured mean (section 4.9). With P' and Q' the scaled peak and resolver
thresholds and k' the delayed ``reg_hold_level`` of section 4.9, each
increment x = ``srch_peak_inc`` + ``srch_res_inc`` is clipped to ±L,
L = 4·(P' + Q'), and the level T = ⌊k'·(P' + Q')/16⌋ is taken off, so the
loss increment is min(max(x, −L), L) − T. A value of x exactly at a limit
gives the same increment clipped or not. In the settling guard after a
blank run (section 4.7) the lower limit is 0 instead of −L, so a guarded
increment is min(max(x, 0), L) − T and never falls below −T. The verify
windows and the verify tail always take the unguarded increment. For an increment whose
``srch_inc_valid`` comes in clock c, L and T are formed from P', Q' and k'
of clock c − 2, and so from ``reg_verify_peak``, ``reg_verify_res``,
``reg_hold_level`` and the scale s of clock c − 5. Every increment keeps
the L and T it was taken with, so a write to ACQ_HOLD or to the active
ACQ_VERIFYn register in TRACK changes only the increments whose
``srch_inc_valid`` comes five or more clocks after the register changes.

The ticks of TRACK are counted from its entry, and every 32nd tick ends a
part. Let the tick that ends a part have its ``ssp_srch_valid`` in clock s,
so that it is decided in clock s + 1. An increment whose
``srch_inc_valid`` comes in clock s − 1 or earlier is counted in the part
that ends, and one in clock s or later in the next part. The first part of
TRACK counts the increments whose ``srch_inc_valid`` comes in the clock of
the decision that enters TRACK or later, which reach the part from the
first clock of TRACK on. The short span sum H is the sum of the last six parts (192 ticks)
and the long span sum G the sum of the last sixteen (512 ticks), so a
negative sum means that the clipped mean of x over its span is below T.
A part is held in 32 bits, H in 35 bits and G in 37 bits. P' and Q' are
below 2^18, so an increment lies within −(L + T) > −2^22 and
L − T < 2^21, H within 6·32·2^22 < 2^30 and G within 16·32·2^22 = 2^31.

H and G include the part ended in clock s + 1 from clock s + 3 on. The
count of ended parts rises in clock s + 3 and stops at sixteen, so the
sixth part is in H from the first clock in which the count reads six, and
the sixteenth is in G from the first clock in which it reads sixteen. The
statistic flags a loss in every clock of TRACK in which
``reg_hold_enable`` is high and one of the two conditions below holds.
TRACK then goes to LOST in the next clock (section 5.7).

* Short span: six or more parts have ended since the entry to TRACK, H is
  negative and the quiet flag q is set.
* Long span: sixteen parts have ended since the entry to TRACK and G is
  negative.

A span found negative at the end of a part, with q already set for a
short span, therefore enters LOST in clock s + 4. In that clock
``sync_state`` reads LOST, ``sync_ev_lost`` pulses and ``sync_freq_load``
pulses with the restored frequency. ``sync_timing_int`` reads the restored
integrator from clock s + 5. A q that rises while H is negative after six
parts, or a raise of ``reg_hold_enable`` in TRACK while either condition
holds, enters LOST one clock later. The parts run whatever the enable.
They, H, G and the tick count are cleared in every clock outside TRACK,
so each entry to TRACK starts them afresh, no loss is flagged in the
first 192 ticks of TRACK and no loss with q clear in the first 512. With
the statistic enabled, a verify window of more than 64 ticks also checks
the last 64 ticks before the entry (section 5.6).

The quiet flag tells a dropout from a stretch of poor decisions on a
held lock. A dropout takes the signal out of the on-time correlation,
whereas in such a stretch the carrier and timing loops hold and the
on-time magnitude stays at the signal's. The flag compares a mean U of
the magnitude estimate m of section 4.9 with 13/16 of the floor amplitude
A_f of the same section. For every ``ssp_dec_valid``, in every state, U
moves by ⌊(2^12·m − U)/2^6⌋, a time constant of 64 symbols, with m taken
as zero for a strobe with a blank mark, except that U skips the marked
strobes of a lone run as given below. U holds 12 fraction bits and is
reset to zero. In every clock q is set when

  ⌊U/2^12⌋ < A_f − ⌊A_f/8⌋ − ⌊A_f/16⌋,

and cleared otherwise, with A_f one clock older than U. For a strobe in
clock d, U changes in clock d + 6 and q in clock d + 7. A blank mark
counts as no signal because a dropout can be filled with bursts whose
marks cover nearly every symbol (section 4.7), and a mean that skipped
them would stay at the signal's magnitude.

A single burst on a held lock must not set q, or a stretch of poor
decisions that meets it would still be flagged. U therefore skips the
marks of a lone run with the rule of the settling guard of section 4.7,
counted on ``ssp_dec_valid``. A run count and a spacing count are changed
by every ``ssp_dec_valid`` from their values before that strobe and are
cleared by reset alone. A marked strobe with the spacing count at zero
starts a run, which sets the run count to 32 and the spacing count to
512. Any other strobe lowers each count by one while it is above zero.
The strobe that starts a run, and every marked strobe while the run count
is above zero, leave U unchanged. Every other marked strobe moves U
towards zero. A 50-sample burst at 5 input samples per symbol therefore
leaves U where it was, while in a dropout filled with bursts every run
after the first within 513 strobes counts as zero, and the marks of one
long run count as zero from its 33rd strobe on.

At 5 input samples per symbol A_f equals the reference A_n, so the level
is 20,620, 20,319 and 19,359 for the three pairs. On noise alone the AGC
lifts the whole input band to its reference, and less of it reaches the
matched filter than of a signal (section 4.9), so U stays well below the
level. At higher ratios A_f and the noise magnitude both fall, the noise
faster (section 4.9). The figures of U and of the flag are given in
section 4.6.

The clip keeps single large increments from holding a span up. After the
clip the noise increments still spread wider than those of a good lock
(3.0 to 3.2 against 2.0 to 2.2 times P' + Q'), and 38 to 48% of the noise
increments and 32 to 41% of the good-lock increments reach it. The
choice of L and k is set out in section 4.6. In sections 4.6 and 4.9
increments are counted in units of P' + Q', clipped and less the level.

4.6 Loss level and rates
------------------------

The level and the clip are set by two rates. A 500-symbol dropout must be
flagged within 256 symbols, and the chance that it is flagged later is
designed to stay below 0.1% per dropout. A good lock at the float model's
1e-3 Eb/N0 must not be dropped more often than a few times per day at
28.75 Msym/s, taken as at most 3 per day (0.125 per hour). The false rate
per hour falls in proportion to the symbol rate. Both tails lie far
beyond what a simulation can count (an hour is about 1e11 symbols), so
they are computed from measured increment laws.

The loss increments are measured on three seeds per pair in the reference
model (``make analysis``, 48 trials per seed of 8,192 symbols of good lock
in TRACK after the gear steps, then 2,048 symbols of AGC-levelled noise)
and at the top level (``make hold-hw``, the TRACK increments of a
200,000-bit BER run at the float 1e-3 point, the PLL and verify windows
of 200,000 symbols of noise alone, and one relock trial). A model trial
counts as a good lock when its symbol instant stayed within one sample
and its frequency within 0.05% of Rs through all its signal. The 0 to 6
trials per seed that never pulled in from the model's start are left out.
The increments are compared in units of P + Q, clipped and less the
level.

The rates are computed as follows.

* False loss. Neighbouring increments of a good lock are uncorrelated
  (lag-one correlation within ±0.03) and whole parts spread 0.93 to 1.22
  times as wide in variance as 32 independent draws. The chance that a
  span ends below zero is computed for the sum of 192 independent draws
  from the measured law, with the deviations from the mean widened by the
  square root of that ratio where it exceeds one and every increment
  rounded down to 1/256. The sum's law is computed exactly, by FFT after an
  exponential tilt to the saddle point, which keeps the relative precision
  of the far tail. The Chernoff bound of the same law is given beside it.
  The rate per hour is that chance times the 3.23e9 part ends per hour,
  which counts neighbouring spans as separate chances and so overstates
  it.
* Late flag. Noise increments are anti-correlated (lag one about −0.2),
  while whole parts are not (within ±0.05), so noise spans are built from
  independent parts drawn from the measured part law, each rounded up to
  1/256. A dropout is flagged late only if every span wholly in the noise
  that ends within 247 ticks of its start stays at or above zero. The 9
  symbols that make up 256 are the top-level delay from the input to the
  first noise increment (3 to 4 symbols) and the count of the relock
  trial. For 24 of the 32 alignments of the parts two such spans exist,
  which share five parts S, and both stay up with the chance
  Σ P(S)·P(part ≥ −S)². For the other 8 only one span exists. The rate is
  the mean over the alignments. The spans that still hold signal ticks
  are left out, which only raises it.

At the earlier reset level k = 11, pair {4/16,5/16} was dropped 0.57 to
0.73 times per hour in the model and 0.48 to 1.19 times at the top level,
about 15 to 30 times per day, which misses the false-loss goal. A lower
level trades false losses for late flags, and so does the clip. The
trade for that pair is listed below as the range over its three model
seeds.

.. list-table::
   :header-rows: 1
   :widths: 20 20 30 30

   * - Clip (P + Q)
     - Level k
     - Late per dropout
     - False per hour
   * - 3.5
     - 9
     - 7.2e-04 to 1.2e-03
     - 0.032 to 0.042
   * - 3.5
     - 10
     - 1.7e-04 to 3.1e-04
     - 0.45 to 0.57
   * - 4
     - 10
     - 6.4e-04 to 1.0e-03
     - 0.052 to 0.067
   * - 4
     - 11
     - 1.7e-04 to 3.2e-04
     - 0.57 to 0.73
   * - 4.5
     - 11
     - 5.3e-04 to 8.6e-04
     - 0.105 to 0.138
   * - 4.5
     - 12
     - 1.6e-04 to 2.8e-04
     - 0.97 to 1.25
   * - 5
     - 11
     - 1.2e-03 to 1.8e-03
     - 0.029 to 0.040
   * - 5
     - 12
     - 4.3e-04 to 6.8e-04
     - 0.25 to 0.34

No setting keeps both rates of the model within their goals on every seed
with the 192-tick span. The two nearest are a clip of 4 with k = 10 and a
clip of 4.5 with k = 11. At the top level the clip of 4.5 with k = 11
computed 0.086 to 0.223 false losses per hour for pair {4/16,5/16}, while
the clip of 4 with k = 10 keeps both rates within their goals on every
top-level seed. The clip therefore stays at 4·(P + Q) and the reset level
is k = 10 (ACQ_HOLD reads 0x0000_010A).

The increments and rates at the reset level measured by the model are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 14 6 11 11 11 11 12 12 12

   * - Pair
     - Seed
     - Good mean
     - Good std
     - Noise mean
     - Noise std
     - Late per dropout
     - False per span
     - False per hour
   * - {4/16,5/16}
     - 1
     - 1.092
     - 2.185
     - −0.534
     - 3.162
     - 6.4e-04
     - 2.1e-11
     - 0.067
   * - {4/16,5/16}
     - 2
     - 1.099
     - 2.186
     - −0.536
     - 3.159
     - 8.2e-04
     - 1.6e-11
     - 0.052
   * - {4/16,5/16}
     - 3
     - 1.095
     - 2.185
     - −0.525
     - 3.161
     - 1.0e-03
     - 1.8e-11
     - 0.059
   * - {5/16,6/16}
     - 1
     - 1.295
     - 2.173
     - −0.524
     - 3.051
     - 5.9e-04
     - 6.3e-14
     - 2.1e-04
   * - {5/16,6/16}
     - 2
     - 1.295
     - 2.169
     - −0.540
     - 3.055
     - 3.1e-04
     - 2.2e-14
     - 7.0e-05
   * - {5/16,6/16}
     - 3
     - 1.295
     - 2.171
     - −0.541
     - 3.053
     - 2.8e-04
     - 4.1e-14
     - 1.3e-04
   * - {9/16,10/16}
     - 1
     - 1.693
     - 2.010
     - −0.542
     - 2.956
     - 7.6e-05
     - 4.0e-23
     - 1.3e-13
   * - {9/16,10/16}
     - 2
     - 1.689
     - 2.016
     - −0.543
     - 2.956
     - 8.4e-05
     - 1.8e-22
     - 5.7e-13
   * - {9/16,10/16}
     - 3
     - 1.693
     - 2.016
     - −0.548
     - 2.960
     - 4.3e-05
     - 1.2e-22
     - 3.7e-13

The same measured at the top level on the design with the threshold
scale (the mean scale of TRACK reads 1.000 to 1.001 at this link) are
listed below. The good-lock increments match the model within 0.06 of
P' + Q' in mean and 0.03 in spread, and the noise increments within 0.03
in mean. The top-level noise spreads 0.10 to 0.12 narrower, and its late
rates are lower. The design before the scale read the same on pair
{4/16,5/16} to within 0.002 in every mean and 3% in every rate.

.. list-table::
   :header-rows: 1
   :widths: 14 6 11 11 11 11 12 12 12

   * - Pair
     - Seed
     - Good mean
     - Good std
     - Noise mean
     - Noise std
     - Late per dropout
     - False per span
     - False per hour
   * - {4/16,5/16}
     - 1
     - 1.101
     - 2.177
     - −0.542
     - 3.058
     - 3.4e-4
     - 1.2e-11
     - 0.039
   * - {4/16,5/16}
     - 2
     - 1.096
     - 2.170
     - −0.527
     - 3.059
     - 6.6e-4
     - 1.3e-11
     - 0.041
   * - {4/16,5/16}
     - 3
     - 1.064
     - 2.196
     - −0.539
     - 3.050
     - 4.5e-4
     - 7.0e-11
     - 0.228
   * - {5/16,6/16}
     - 1
     - 1.301
     - 2.146
     - −0.549
     - 2.935
     - 1.6e-4
     - 2.8e-15
     - 9.0e-6
   * - {5/16,6/16}
     - 2
     - 1.297
     - 2.156
     - −0.565
     - 2.929
     - 9.8e-5
     - 9.3e-15
     - 3.0e-5
   * - {5/16,6/16}
     - 3
     - 1.291
     - 2.158
     - −0.563
     - 2.934
     - 1.4e-4
     - 4.2e-14
     - 1.4e-4
   * - {9/16,10/16}
     - 1
     - 1.642
     - 2.010
     - −0.557
     - 2.835
     - 1.5e-5
     - 5.9e-21
     - 1.9e-11
   * - {9/16,10/16}
     - 2
     - 1.639
     - 2.016
     - −0.563
     - 2.837
     - 3.0e-5
     - 3.3e-21
     - 1.1e-11
   * - {9/16,10/16}
     - 3
     - 1.645
     - 2.015
     - −0.567
     - 2.839
     - 1.5e-5
     - 1.1e-22
     - 3.5e-13

Pair {4/16,5/16} is dropped 0.039 and 0.041 times per hour at the top
level on seeds 1 and 2 and 0.067 at most in the model, about 1 to 2 times
per day, but 0.228 times on top-level seed 3, above the goal, where the
BER run itself reads 324 errors in 200,384 bits against 210 and 234 on
the other seeds (Known issues, ``sync:hold_false_loss``). Its late rate
reaches 1.04e-3 on model seed 3, 4% above the goal, and at most 6.6e-4 at
the top level (Known issues, ``sync:hold_late_flag``). Pairs {5/16,6/16} and
{9/16,10/16} have a wide margin to both goals, and software can raise
their level. The model flagged every one of its 1,536 dropouts per seed
within 214 symbols.

The measured counts do not follow the law in one respect. In 6 of the 432
model trials the centre trellis fell behind its neighbours for about 100
symbols while the instant stayed within 0.25 sample and the frequency
within 0.002% of Rs, and 1 to 4 spans of that trial fell below the level.
All six came 700 to 2,050 symbols after the entry to TRACK, none in the
6,000 symbols of each trial after that, and the decided symbol phases
spread about twice as wide through each of them. They are early-TRACK
events of the loops, and the law above covers a settled lock only (Known
issues, ``model:loss_good_lock``).

At the top level the same episodes also come in settled locks, and the
bad input of use case 3 (clipping, a converter offset and bursts) makes
them frequent. Through each of them the decided phases spread 17 to 26
degrees rms against 10 to 14 before, the sampling instant drifts by 0.03
to 0.05 symbol, the lock flags stay set and the loops return within about
130 symbols. Parts of −0.8 to −1.7 take the short span below zero once
three of them average below about −1.3 on pair {5/16,6/16}.
The on-time magnitude does not fall through them, so q stays clear and the
short span does not flag them (section 4.5). In the episode of
``+TEST=badin_filed`` on pair {5/16,6/16}, seed 11, H stayed negative
for five part ends while U read 24,348 to 25,742 against the level of
20,319. G fell from 555,677 before the episode to 265,467 at its lowest,
because the long span holds ten or more parts of the lock around the
episode.

The short span flags only where a span of the rule above is negative, so
its false-loss rate is at most the rate above, lowered further by the
chance that q is set on a good lock. The long span is judged without q,
and its false-loss rate is computed as above for the sum of 512
independent draws. A dropout is flagged late by the short span either
when its spans stay at or above zero, as above, or when q stays clear in
every clock in which H is negative. The first span wholly in the noise
ends 192 ticks or more after the start of the dropout. By then U keeps
e^−3 (5%) or less of its distance from the signal's magnitude. The chance
that U is at or above the level in that clock is taken from a normal law
with the mean and spread of U over the 200,000 symbols of noise alone of
``make hold-hw``, raised by that 5% of the distance to the good lock's
mean, and is added to the late rate. ``make hold-hw`` on the design of
this section gives the figures below, as ranges over seeds 1 to 3 of
each pair, with the first 2,048 noise increments and the first 256 TRACK
increments left out. The late and false-loss rates of the six-part span
are those of the table above.

.. list-table::
   :header-rows: 1
   :widths: 14 10 16 16 16 14 14

   * - Pair
     - Level
     - U on noise, mean (rms, largest)
     - U on the good lock, mean (rms, least)
     - Chance that q is clear, per dropout
     - q set on the good lock (increments)
     - Long span, false per hour
   * - {4/16,5/16}
     - 20,620
     - 13,182 to 13,229 (612 to 616, 15,942)
     - 25,373 to 25,401 (305 to 312, 23,863)
     - below 2e-28
     - 0
     - below 2e-16
   * - {5/16,6/16}
     - 20,319
     - 13,666 to 13,679 (606 to 608, 16,049)
     - 25,000 to 25,016 (338 to 343, 23,580)
     - below 8e-24
     - 0
     - below 7e-25
   * - {9/16,10/16}
     - 19,359
     - 14,948 to 14,996 (603 to 609, 17,188)
     - 23,805 to 23,813 (421 to 432, 21,476)
     - below 6e-11
     - 0
     - below 7e-43

The late rate with the chance added is therefore that of the six-part
span to three figures on every seed. Every good lock of the BER runs keeps
q clear through its TRACK, so the short span never acts there. The relock
trials of the same run flag their dropouts within 183 symbols. That run
was taken before the quiet mean skipped the marks of a lone run, which
leaves its BER runs and noise runs unchanged, because they hold no
marks. The relock set of ``make acq-trials``, whose fades are marked at
their edges, was run on the final rule and flags every dropout within
183, 190 and 202 symbols on the three pairs.

Above 5 input samples per symbol the noise magnitude falls as sqrt(5/r)
and the level as the floor f, which stays above sqrt(5/r), so the margin
grows with the ratio. At 4 input samples per symbol and below f is one,
while more of the noise reaches the matched filter. On 200,000 symbols of
noise alone at 4 input samples per symbol (``+TEST=acq_noise +SPS=4
+CPS=20 +TRACE_HOLD``, seed 1 of each pair) U read 14,567, 14,979 and
16,281 (rms 693, 672 and 684, largest 17,056, 17,270 and 18,687). With the
5% of the distance to the good lock's mean at 5 input samples per symbol
the chance that q is clear per dropout is 9e-16, 3e-13 and 3.9e-5, so
pair {9/16,10/16} adds up to 3.9e-5 to its late rate at this ratio. The
good lock and the relock trials were not run at 4 input samples per
symbol on this design.

The rates above are those of the default link, 5 input samples per
symbol. At another input ratio the thresholds follow the amplitude learnt
in TRACK (section 4.9). The model, run with fixed thresholds and with
scaled ones (``analysis_hold.py --ratio`` and ``--fixed`` on the
increments of 24 trials per seed), gives the false losses per hour at
28.75 Msym/s of pair {4/16,5/16} (and of pair {5/16,6/16} where it
misses) as the range over its three seeds below. With scaled thresholds
the good lock reads as at the default link at every ratio, and the late
rate falls with the ratio, because the AGC lifts noise alone over a wider
band and less of it reaches the matched filter.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Input ratio
     - False per hour, fixed
     - False per hour, scaled
     - Late per dropout, scaled
   * - 4
     - 0.043 to 0.098
     - 0.055 to 0.122
     - 6.2e-04 to 8.8e-04
   * - 5
     - 0.055 to 0.122
     - 0.055 to 0.122
     - 4.4e-04 to 6.3e-04
   * - 7.9
     - 0.107 to 0.226
     - 0.055 to 0.122
     - 2.0e-04 to 3.0e-04
   * - 16
     - 0.65 to 1.15
     - 0.055 to 0.122
     - 6.0e-05 to 9.4e-05
   * - 40
     - 60 to 96; {5/16,6/16} 0.49 to 0.75
     - 0.055 to 0.122
     - 1.6e-05 to 2.3e-05

A link at r input samples per symbol runs at most at 143.75/r Msym/s, so
its rate per hour is lower by that share (0.63 at 7.9, 0.125 at 40). The
top level (``make hold-hw-ratios`` on the design of commit 12b5c00, three
seeds per pair, the noise increments taken against the thresholds that
the good lock of the same seed learnt) measured the figures below at
28.75 Msym/s, with the DC estimator and tracking shifts of the rate plan.

.. list-table::
   :header-rows: 1
   :widths: 10 16 30 22 22

   * - Input ratio
     - Pair
     - False per hour, per seed (pooled)
     - Late per dropout
     - Latest flag (symbols)
   * - 4
     - {4/16,5/16}
     - 0.0063 to 0.058 (0.018)
     - 3.8e-4 to 5.8e-4
     - 118
   * - 4
     - {5/16,6/16}
     - 1.0e-6 to 2.9e-5 (9.8e-6)
     - 1.5e-4 to 2.6e-4
     - 176
   * - 4
     - {9/16,10/16}
     - below 1e-11
     - 2.1e-5 to 2.8e-5
     - 180
   * - 7.9
     - {4/16,5/16}
     - 0.0065 to 0.084 (0.018)
     - 1.3e-4 to 3.2e-4
     - 134
   * - 7.9
     - {5/16,6/16}
     - 1.4e-5 to 8.1e-5 (2.9e-5)
     - 1.5e-5 to 3.2e-5
     - 173
   * - 7.9
     - {9/16,10/16}
     - below 1e-12
     - 3.0e-6 to 3.5e-6
     - 191
   * - 16
     - {4/16,5/16}
     - 0.0051 to 0.048 (0.0087)
     - 1.1e-5 to 2.0e-5
     - 185
   * - 16
     - {5/16,6/16}
     - 3.0e-6 to 2.4e-5 (7.5e-6)
     - 2.9e-6 to 4.6e-6
     - 194
   * - 16
     - {9/16,10/16}
     - below 1e-13
     - 2.0e-7 to 1.4e-6
     - 171

The learnt scale read 1.014 to 1.026 at 4, 0.956, 0.944 and 0.920 at 7.9
and 0.843, 0.809 and 0.735 at 16 for the three pairs, close to the signal
share of the AGC level, and with it the pooled mean of the good-lock
increments of pair {4/16,5/16} reads 1.111 at 7.9 and 1.112 at 16,
against 1.088 at the default link, at an unchanged spread. The late rate
falls with the ratio, and every seed of every pair meets the false goal
at every ratio. Two runs at 16 miss their targets (Known issues,
``hold-hw:cic:pair0:seed1`` and ``hold-hw:cic:pair1:seed2``). The BER run
of pair {5/16,6/16} on seed 2 loses its lock once with every lock flag
set, 126 symbols before TRACK is entered again, after the NCO frequency
and the timing integrator rose together within about 130 symbols. The
relock trial of pair {4/16,5/16} on seed 1 flags the dropout and enters
TRACK again, but every frame after it reads 7 to 15 of 128 bytes wrong,
so no frame-synced data comes within the relock bound. Neither was
traced. Before the threshold scale, on an earlier design and with the
reset DC estimator shift, fixed thresholds read up to 1.26 false losses
per hour at 7.9 and 118 at 16 on pair {4/16,5/16}. Section 4.10 traces
the weak locks of that design to the held DC estimate and gives the
shift of the rate plan.

The top-level figures of the statistic come from ``make acq-trials`` (the
relock set, which prints the latest flag of each pair) and are given in
the acquisition chapter, section 10.

4.7 Marked symbols
------------------

A symbol whose matched-filter span holds a blanked sample reaches the loops
with a blank mark (matched filter chapter, section 4.4). Such a symbol
gives no update to any loop or statistic listed below, so each loop holds
its state over the symbol and takes the next unmarked symbol as usual. The
masking is done on the strobes, except for the timing loop. Its
proportional term p is held between strobes as a step rate, so a dropped
strobe would repeat the p of the last unmarked symbol on every sample of a
marked run and move the sampling instant. The timing loop therefore keeps
the strobe of a marked symbol and takes the zero error of section 3.1.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Consumer
     - Strobe it receives
   * - Timing loop
     - ``ssp_dec_valid`` unchanged, with ``ssp_dec_blank`` carried to the
       detector (section 3.1)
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
       increment port. The settling guard of the loss statistic takes
       ``srch_inc_valid`` ∧ ``srch_inc_blank`` on a port of its own
   * - Quiet mean U of the loss statistic
     - ``ssp_dec_valid``, with the magnitude taken as zero when
       ``ssp_dec_blank`` is set, and the marked strobes of a lone run
       skipped (section 4.5)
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
symbol, marked or not.

The verify trellises take the blanked symbols as well. A blanked stretch
gives every branch the same metric, so each trellis spreads its best
metric over all its states and has to find the phase again once the
signal returns. For 10 to 30 symbols after the stretch the centre trellis
then grows no faster than its frequency neighbours and the other
hypothesis, and single increments often reach −L, although the carrier
and timing loops hold. Over 36 bursts of the bad-input channel at the
float 1e-3 points (``+TEST=ber +IMPAIR +TRACE_HOLD``, pairs {5/16,6/16} and
{9/16,10/16} on seeds 1 to 3, pair {4/16,5/16} on seed 1, pair {5/16,6/16}
on seed 14) the 20 increments after the blank run had a mean of about 360,
against about 1,500 before the bursts. In a few bursts the increments sat
at −L for tens of symbols and took more than half of the usual span sum,
and a weak stretch of noise in the same span then flagged a false loss with
every lock flag set (pair {5/16,6/16}, 7.87 dB, seed 14, one loss in 96
cold starts of 37,900 bits).

The loss statistic therefore floors the increments of a settling guard at
−T (section 4.5). The guard count q and the spacing count r are changed
by every ``srch_inc_valid``, marked or not, in every state, from their
values before that clock, and are cleared by reset alone. A marked
increment with r at zero starts a guard, which sets q to 32 and r to 512.
Any other increment lowers q and r by one while they are above zero, and
an unmarked increment with q above zero is guarded. Counting the first
mark as increment 0, the unmarked ones among increments 1 to 32 are
guarded, and the next guard can start at increment 513. Because the
counts run outside TRACK as well, a run that ends in VERIFY or LOST just
before the entry to TRACK still guards the first span. Only the hold
parts of TRACK use the guard. A guard covers the rest of the blank run
and what follows it within 32 increments, so a long run leaves fewer
guarded increments after it: about 19 after a 50-sample burst at 5
samples per symbol, and 10 after a run of RMAX samples at 4 samples per
symbol with the half-band in filter mode. Runs closer than 513 increments
after a guard's start get no guard of their own. Repeated bursts in a
dropout therefore get at most 32 guarded increments in every 513, and the
loss increments of the others keep their full weight. A guarded
increment is still −T whenever x is at or below zero, so a guard slows the
flag of a dropout but does not stop it. With 40-sample bursts every 12 and
24 symbols through a 500-symbol dropout (``+TEST=blank_dropout`` at
9.13 dB, seeds 1 to 6) the flag came at most 35 symbols later than without
the guard, and at most 229 symbols into the dropout. With the quiet flag
of section 4.5 the same runs flag at 193 to 229 symbols (period 12) and
153 to 194 symbols (period 24). A guard of 64 cut
the worst span sum after a burst further but brought one of those flags
to 260 symbols, past the 256 of the interface specification. Without blank marks the statistic
is the same as without the guard, and so are the false-loss rates of
section 4.6. The late-flag rate of a dropout that meets a guard and the
false-loss rate of a lock under repeated bursts were not computed.

The lock detectors' windows count values, not ticks, so a window takes
2^W unmarked values.

4.8 Timing integrator mean
--------------------------

The loop history of the controller (section 5.7) takes a history mean H of
the timing integrator instead of I itself, or the coasting mean M of
section 3.5 once its shift k is 10 or more, and the I that a load on entry
to LOST restores is therefore a mean. At the threshold Eb/N0 the tracking I
swings by about ±150,000 step LSBs around its mean, so a single copy of I
could leave the sampling instant drifting through LOST while the timing
loop was stopped there, so that no LOST verify window passed after the
signal's return. ``make acq-trials`` lost one dropout of 40 in this way on
pairs {5/16,6/16} and {9/16,10/16}, and relocked all 120 with the mean.

H is a signed value with 6 fraction bits over the 26 bits of I, formed in
``pcpm_sync`` by the rules below.

* Reset and every timing clear set H to 0. The load on entry to LOST sets
  H to 2^6 times the loaded value.
* A tick whose ``ssp_srch_valid`` comes in clock t forms the 33-bit
  difference d = 2^6·I − H from the I and H of clock t, which cannot wrap,
  and H takes H + ⌊d/2^6⌋ at the end of clock t + 1, a time constant of 64
  ticks. A tick in a clock with a clear or load is dropped, and so is its
  update when the clear or load comes in clock t + 1.
* The controller reads ⌊M/2^6⌋ as I while k of M is 10 or more, and
  ⌊H/2^6⌋ otherwise. A copy, or the fill on entry to TRACK, decided one
  clock after a tick therefore takes H before that tick's update. The
  fill on entry to TRACK always takes H, because k is 6 there.

Through a constant payload in frames the sync strobes steer I alone and
the closed strobes step on M (section 3.5), so I settles where the step
averaged over the frame is the true rate: I carries the error of M times
the closed share over the open share, about 38 for a 32-bit pattern in
frames of 512 symbols, and H follows I. M holds through such a stretch,
and from k = 10 on it averages I over 1,024 or more taken strobes, which
is why the history takes it from then on. k reaches 10 after 960 taken
strobes, about 1,100 symbols of random data after TRACK entry; a history
copied before then, or in a TRACK that meets framed periodic payloads
before k reaches 10, holds H. In the model of section 3.5 (framed
constant payload after random data, one run per pair) the rms rate error
of H is 5.8e−4, 2.9e−4 and 2.4e−4 samples per symbol on the three pairs
through the framed payload, against 2.3e−4, 1.6e−4 and 9.3e−5 on random
data, whereas the M that the history copies is off by 1.2e−5, 5.4e−6 and
5.7e−6, the one error it took into the framed payload.

``sync_timing_int`` and the correction are not affected.

4.9 Threshold scale
-------------------

The verify increments are differences of trellis metric growths, so their
mean and spread grow in proportion to the signal amplitude at the matched
filter. That amplitude is the AGC gain times the signal, and the AGC
levels the whole input band ahead of the resampler (input conditioning
chapter), noise included. At a given Eb/N0 the signal's share of the AGC
level therefore falls as the input samples per symbol r rise: the signal
holds Es/(Es + r·N0) of the input power, and its amplitude share is the
square root of that. At the float 1e-3 point of pair {5/16,6/16} (Es/N0 =
11.0 dB) the share is 0.87 at r = 4, 0.85 at r = 5, 0.78 at r = 7.9 and
about 0.5 at the 40 input samples per symbol of 0.5 Msym/s through CIC 5
and the half-band. Thresholds fixed in branch-metric LSBs take a larger
share of the increments as r rises, in the verify windows, their tail and
the loss level alike, and the statistic then misses the rates of section
4.6 at the high input ratios of the rate plan.

The controller therefore scales P, Q and the level to a running mean Ā of
the on-time magnitude of a good lock, which follows the same gain and
signal share as the increments. For each ``ssp_dec_valid`` in TRACK
without a blank mark it forms the magnitude estimate

  m = min(max(\|Re Y_on\|, \|Im Y_on\|) + ⌊min(\|Re Y_on\|, \|Im Y_on\|)/2⌋,
  65,535),

which lies within 0 and +12% of \|Y_on\|, and moves Ā by
⌊(2^12·m − Ā)/2^g⌋, Ā holding 12 fraction bits. In every clock whose
``sync_state`` is not TRACK, and on ``reg_acq_restart`` and
``reg_commit_acq``, Ā is set to 2^12·A_c, the clamped acquisition
amplitude given below, the gear g to 6, and an estimate in flight is
dropped, also one whose ``ssp_dec_valid`` came in the last clocks of
TRACK. g steps up
by one after 2^g estimates until it reaches 12, so the time constant grows from 64 symbols to 4,096
over the first 4,032 estimates of TRACK. From the integer part
Ā_i = ⌊Ā/2^12⌋ the
scale is s = ⌊Ā_i·R_n/2^15⌋ in units of 2^−15, R_n = ⌈2^30/A_n⌉, n being
``reg_index_pair`` (the reserved value 3 takes pair 0), and the scaled
thresholds are

  P' = ⌊P·s/2^15⌋,  Q' = ⌊Q·s/2^15⌋,

with P = ``reg_verify_peak`` and Q = ``reg_verify_res``. k' is
``reg_hold_level`` delayed with them. P', Q' and k' of clock c are formed
from P, Q, k and s of clock c − 3. For an estimate whose ``ssp_dec_valid``
comes in clock d, Ā changes in clock d + 6, s in clock d + 9 and P' and Q'
in clock d + 12. Ā_i and R_n are below 2^16, so s is below 4 and P' and
Q' below 2^18. Each product is formed from two partial products of up to
16 by 9 bits in one clock and their sum in the next.

A_n is the mean of Ā_i in TRACK on the link of the BER runs (5 input
samples per symbol, no half-band, 1% offset, 100 ppm) at the pair's float
1e-3 point (seed 1 of ``make ber-hw`` at the first point). A mean of A_n
gives s = 2^15 exactly, so the registers keep their meaning and the rates
of section 4.6 hold at that link, and at any other ratio or Eb/N0 the
thresholds keep the same share of the signal amplitude once the mean has
settled.

.. list-table::
   :header-rows: 1
   :widths: 30 20 25 25

   * - Pair
     - Eb/N0 (dB)
     - A_n
     - R_n
   * - {4/16,5/16}
     - 9.13
     - 25,378
     - 42,310
   * - {5/16,6/16}
     - 8.00
     - 25,008
     - 42,936
   * - {9/16,10/16}
     - 5.78
     - 23,826
     - 45,066

Outside TRACK the scale follows a second mean V of the same magnitude
estimate, which serves the verify windows of PLL, VERIFY and LOST. V
takes every estimate without a blank mark in SEARCH, FINE, PLL, VERIFY
and LOST and moves by ⌊(2^12·m − V)/2^6⌋ (a time constant of 64
symbols). It is set to 2^12·A_n in IDLE and STEP, on ``reg_acq_restart``
and on ``reg_commit_acq``, and to 2^12·A_c in TRACK. An estimate in flight
is dropped in the same way as for Ā, by any of these clocks up to its
update. The integer part of V, or of Ā in TRACK, is clamped between a
floor A_f and the reference,

  A_c = min(max(⌊V/2^12⌋, A_f), A_n),  A_f = ⌊A_n·f/2^15⌋,

and A_c is registered one clock after the mean, so V leaves TRACK at the
learnt amplitude. For an estimate whose ``ssp_dec_valid`` comes in clock d
outside TRACK, V changes in clock d + 6, A_c in d + 7, Ā in d + 8, s in
d + 11 and P' and Q' in d + 14. A verify window therefore runs
at the reference thresholds whenever the measured amplitude reaches A_n,
as on a strong signal at any ratio, and never below the floor, which
holds on noise alone and on a lock weaker than the pair's design point.

The floor f is the amplitude share of a signal at the pair's float 1e-3
point at the committed input ratio, relative to that share at the
reference link of 5 input samples per symbol. With E_n the linear Es/N0
of that point and r the input samples per symbol, the share ratio is
sqrt((E_n + 5)/(E_n + r)). In hardware r is taken in units of 1/16,

  r_q = ⌊R·h·D/2^16⌋,

with R the committed CIC factor (0 taken as 1 and values above 64 as 64),
h = 2 for half-band mode 1 and 1 for modes 0, 2 and 3, and D =
``reg_farrow_step_hi``. With e_n = round(16·E_n) (the reserved pair value 3
takes pair 0) the floor is

  f = 2^15 when r_q ≤ 80, else f = ⌊sqrt(⌊2^30·(e_n + 80)/(e_n + r_q)⌋)⌋,

so f = 2^15 exactly at 5 input samples per symbol and below. The values of
e_n are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 25 20 25

   * - Pair
     - Eb/N0 (dB)
     - E_n
     - e_n
   * - {4/16,5/16}
     - 9.13
     - 16.37
     - 262
   * - {5/16,6/16}
     - 8.00
     - 12.62
     - 202
   * - {9/16,10/16}
     - 5.78
     - 7.57
     - 121

The quotient and the root are formed by a restoring division of 30 steps
and a digit-by-digit square root of 15 steps, one step a clock, in a pass
of 47 clocks that repeats without end on r_q and e_n taken at its start.
f is reset to 2^15 and updated at the end of each pass, so it follows a
change of the rate or the pair within 96 clocks, and the values scaled by
it follow within another 12. The floor is
0.94, 0.81, 0.35 and 0.27 of the reference at 7.9, 16, 160 and 288 input
samples per symbol on pair {4/16,5/16}, and 0.90, 0.73, 0.27 and 0.21 on
pair {9/16,10/16}.

Noise alone is lifted by the AGC over the whole input band, so its
magnitude at the matched filter falls as sqrt(5/r) relative to the
reference link, while f is above sqrt(5/r) at every ratio above 5. On
noise alone V reads about half the signal magnitude (11,063 against
23,613 over 200,000 symbols at 7.9 input samples per symbol, pair
{5/16,6/16}), so the clamp holds A_c at A_f, and the verify windows that
must reject noise keep at least the margin of the reference link. A mean
taken on noise without the floor would lower the thresholds of exactly
those windows.

The carrier and trellis lock thresholds (``reg_car_on``, ``reg_car_off``,
``reg_trl_on``, ``reg_trl_off``) and the resolver switch margin
``reg_res_switch`` are scaled by the floor alone, in every state, as
⌊T·f/2^15⌋. Their values fall with the signal share as the verify
increments do, and section 4.4 shows that they do not reject noise, so a
fixed scale costs little there and keeps TRACK at the reference link
exactly as it was.

The timing thresholds ``reg_tim_on`` and ``reg_tim_off`` are scaled by the
acquisition scale s_a = ⌊A_c·R_n/2^15⌋ as it stood in the last clock
outside TRACK, so in TRACK they keep the value of the entry. The timing
value is good when low, and a smaller signal lowers it at every timing
error, so with register thresholds the flag could no longer fall at high
ratios (at 288 input samples per symbol on pair {9/16,10/16} the unlock
level would lie above any early-late value).

One multiplier of 16 by 16 bits, in two partial products of 16 by 8 bits,
forms the five floor-scaled thresholds, A_f, s_a and the two timing
thresholds in turn, one a clock, and each scaled value follows its inputs
within 12 clocks. The gear of Ā steps with the estimate that completes
its count, and the shift of that estimate is the gear before the step.

At the reference link f = 2^15, A_f = A_n = A_c, s_a = 2^15 and every
scaled threshold equals its register, so acquisition, the lock flags and
the loss statistic there are unchanged. The loss statistic follows Ā at
every ratio. Above 5 input samples per symbol the
floor, V and the entry value of Ā move with the ratio, so acquisition and
hold figures measured at 7.9 and 16 before this scale were taken on
another design.

The loops are scaled by a loop amplitude A_l of their own, because V and
Ā follow a returning signal only over tens to hundreds of symbols. A mean
L takes every estimate m without a blank mark in every state and moves by
⌊(2^12·m − L)/2^3⌋ (a time constant of 8 symbols), in the clock where V
would, and is reset to zero. A_l = min(max(⌊L/2^12⌋, A_f), A_n) is
registered one clock after L. The quotient

  Q = min(⌊2^13·A_n/A_l⌋, 2^16 − 1),  Q ≥ 2^13,

is formed by a restoring division of 16 steps, one step a clock, in a pass of 18
clocks that repeats without end on A_n and A_l taken at its start (a
quotient below 2^13, which a change of the pair can give for one pass,
is taken as 2^13). Q is reset to 2^13. It is split into an exponent m and
a 9-bit mantissa q,

  m = 2 if Q ≥ 2^15, 1 if Q ≥ 2^14, else 0,  q = ⌊Q/2^(m+5)⌋,

so 256 ≤ q ≤ 511 and Q/2^13 lies within q·2^(m−8) and 0.4% above it. The
timing reference of section 3.1 is formed from R in every clock, each part
by itself,

  T = ⌊⌊R·q/2^8⌋·q/2^8⌋·2^(2m),

from R, q and m of clock t − 2 in clock t, with one product of 18 by 9
bits and one of 19 by 9 bits a clock. The detector product of section 3.1
takes T in three partial products of 19 by 9 bits in one clock and their
sum in the next. R settles two clocks after a strobe
and strobes come at least 15 clocks apart, so every strobe meets the T of
its own R. T has 24-bit parts. The PLL error of the carrier NCO chapter,
section 5.1, is scaled by q·2^(m−8) in the same way. At A_l = A_n, Q =
2^13, q = 256 and m = 0, so T = R and every error is exactly as without
the scale, which the bound checker asserts. At the reference link A_f =
A_n, so A_l = A_n whatever L holds. Q follows a change of A_l within 38
clocks and the loops within another 3.

The cold starts and BER runs at the top ratios of the rate plan are
listed below, at 1% offset and 100 ppm with the default frame, the reset
tracking shifts and the DC estimator shift of the rate plan (18 at 288,
17 at 160). The cold starts ran the rows ``top_ratio288_idx0`` to
``_idx2`` and ``top_ratio160_idx2`` of ``dv/tests.list`` (``+TEST=ratio``
at each pair's float 1e-3 point + 0.4 dB, 9.54, 8.27 and 6.25 dB), and
the last with ``+PAIR=0 +EBN0=9.54`` and ``+PAIR=1 +EBN0=8.27``, with
``scripts/run_tests.py --seed`` 1 to 3. A start counts when frame-synced
data comes within 6,000 symbols, and a wrong frame is a delivered frame
with 1% of its bits or more in error. The BER runs ran ``+TEST=ber
+BITS=200000 +SEED=1`` with ``+SPS=288 +CPS=1152 +CIC=36 +HB_DECIM`` or
``+SPS=160 +CPS=640 +CIC=20 +HB_DECIM`` at the float 1e-3 point + 0.4 dB
of ``make ber-hw`` (9.53, 8.40 and 6.18 dB), where use case 1 allows 200
errors. The row ``top_ratio288_uc1_idx2`` of ``make test-ratio`` takes
the first 60,000 bits of the run of pair {9/16,10/16} at 288.

.. list-table::
   :header-rows: 1
   :widths: 12 18 40 30

   * - Input ratio
     - Pair
     - Cold starts, seeds 1 to 3 (first good frame, wrong frames)
     - BER run (errors, losses of lock)
   * - 288
     - {4/16,5/16}
     - 2,658 and 0; 3,171 and 1; 2,658 and 0
     - 112, 0
   * - 288
     - {5/16,6/16}
     - 2,658 and 0; 2,658 and 0; 2,658 and 1
     - 56, 0
   * - 288
     - {9/16,10/16}
     - 2,658 and 0; 2,658 and 0; 4,195 and 1 (frame LOCK at 3,699)
     - 388, 0
   * - 160
     - {4/16,5/16}
     - 3,170 and 1; 2,659 and 0; 2,658 and 0
     - 110, 0
   * - 160
     - {5/16,6/16}
     - 2,658 and 0; 2,659 and 0; 2,658 and 0
     - 58, 0
   * - 160
     - {9/16,10/16}
     - 2,658 and 0; 2,659 and 0; 2,658 and 0
     - 94, 0

Use case 2 is met on every seed at both ratios, and use case 1 on every
pair at 160 and on pairs {4/16,5/16} and {5/16,6/16} at 288. Pair
{9/16,10/16} at 288 no longer loses lock (the design with the rate-plan
shifts read 14,336 errors, 13,920 missing bits and 5 losses of lock on
the same run), but its 388 errors still miss use case 1 (Known issues,
``sync:ratio_loop_gain``).

A dropout in TRACK moves Ā towards the noise magnitude for up to 256
symbols before it is flagged, by up to 90% of the way when it starts at
TRACK entry, where g is still 6, and by at most 6.1% once g has reached
12. The loss level falls with it, so a dropout that starts early in TRACK
is judged against a level of about 0.6 of its reference value at 5 input
samples per symbol, and a review model puts its late-flag rate at 2 to
2.8 times the goal of the interface specification for a dropout 16 to 48
ticks after the entry (``sync:amp_early_dropout``). A change of
the signal level or of the AGC gain in TRACK is followed within a few
thousand symbols.

4.10 Input ratio
----------------

Once the thresholds follow the learnt amplitude, the law of a settled good
lock no longer depends on the input ratio, because the increments and Ā
both scale with the signal at the matched filter. The noise density there
is set by Eb/N0 alone (the resampler passes the band within 0.5 Rs at
every ratio of the rate plan within 2% in gain and 1.5% in noise
density, a review estimate). The ratio enters through the DC estimate
that the input conditioning unit holds from PLL to LOST (input
conditioning chapter, section 4.1). It weakens the lock itself, so the
statistic reads a weaker lock correctly and the measured law gains a low
tail.

The estimator averages the input over 2^S\ :sub:`dc` input samples. With
the reset shift of 12 the average spans about 820 symbols at 5 input
samples per symbol, 520 at 7.9 and 256 at 16. The held value carries the
low-frequency content of the signal itself (the carrier offset puts the
CPM spectrum across zero frequency), and its error grows with the square
root of the ratio. A review Monte Carlo of the input mean (pair
{4/16,5/16}, 1% offset, 9.13 dB, held after 810 symbols) gives an rms of
226 input LSBs at 5 and 546 at 16 with the shift of 12, against a signal
amplitude of 8,192, with a noise part of only 0.6% of the amplitude, and
the error depends on the span in symbols alone. The held value is removed
from every sample up to the next acquisition, and after the carrier NCO
it is a tone at minus the carrier offset that every correlation of the
trellis takes.

The BER runs of pair {4/16,5/16} at 9.13 dB (1% offset, 100 ppm, 200,384
bits) are listed below, with the shift of 12 and with the shift of the
rate plan given further on. The false rate is that of the good-lock law
of the run (``make hold-hw-ratios``, and the same command line with IN_DC
written by hand for the shift of 12). The rows with the shift of the rate
plan were run on the design of commit 12b5c00, and the rows with the
shift of 12 on the design that introduced the rule.

.. list-table::
   :header-rows: 1
   :widths: 12 8 8 20 22 30

   * - Input ratio
     - Seed
     - Shift
     - Held estimate (I, Q)
     - Errors
     - False per hour
   * - 7.9
     - 1
     - 12
     - 234, 59
     - 1,143, one loss of lock
     - 0.091 (TRACK after the relock)
   * - 7.9
     - 1
     - 13
     - 152, 32
     - 183
     - 0.011
   * - 7.9
     - 2
     - 13
     - 93, −54
     - 237
     - 0.0065
   * - 7.9
     - 3
     - 12
     - 534, 168
     - 458
     - 0.79
   * - 7.9
     - 3
     - 13
     - 331, 106
     - 356
     - 0.084
   * - 16
     - 1
     - 12
     - 370, 114
     - 220
     - 0.021
   * - 16
     - 1
     - 14
     - 163, 41
     - 190
     - 0.0066
   * - 16
     - 2
     - 14
     - 125, −31
     - 238
     - 0.0051
   * - 16
     - 3
     - 12
     - 777, 291
     - 665
     - 21
   * - 16
     - 3
     - 14
     - 326, 145
     - 324
     - 0.048

Seed 3 is the seed that missed the false goal at both ratios with the
shift of 12. Its held estimate is 6.8% of the signal amplitude at 7.9 and 10.1%
at 16 with the shift of 12, and 4.2% and 4.4% with the shift of the rate
plan, which brings its errors to 324 at 16, the top of the range of the
default link (210 to 324), and to 356 at 7.9, and its false rate within
the goal at both. The rates of every pair with the shift of the rate plan
are those of section 4.6.

Seed 1 at 7.9 with the shift of 12 lost its lock for another reason. It
entered TRACK at symbol 1,334 with the averaged frequency 3.8% above the
1% offset, and in the first 120 symbols of the gear steps the NCO
frequency fell to 11% below it (1.1e-3 of Rs), where it stayed for about
3,000 symbols, pulled back by only about 1e-5 of Rs per 64 symbols. The
decisions were wrong in 2.7% of the bits over that stretch, the loss
statistic flagged it at symbol 4,320 and the relock entered TRACK within
0.2% of the offset. With the shift of 13 the same seed restarted its
VERIFY window on the frequency check and entered TRACK on another
average, and with 14 it lost its lock as with 12, so the walk is a chance
of the PLL at its first gear steps and not an effect of the DC estimate
(``+TRACE_ACQ``). Its held estimate, 2.9% of the amplitude, is close to
that of the default link (2.5%). This is a true loss of a weak lock, of
the kind listed for the first gear steps (Known issues,
``nco:gear_damping``), and was not traced further
(``sync:track_entry_freq``). Section 4.6 saw no loss on this seed,
because it runs the shift of 13 there.

The rate plan therefore sets the shift by the input ratio F\ :sub:`in`, so
that the average of the input mean spans 580 to 1,160 symbols at every
input ratio:

.. math::

   S_{dc} = \min(\max(12 + \mathrm{round}(\log_2(F_{in}/5)), 12), 19),

which gives 12 up to 7.07, 13 up to 14.1 (7.9 included), 14 up to 28.3
(16 included), one more per doubling, 18 up to 452 (288 included) and 19
above. The shift field of IN_DC is 5 bits wide, and the register keeps
its reset value. Software writes the setting before the commit of the
rate (resampler chapter, section 3, and the IN_DC register). The
estimators keep their state in input LSBs with 19 fraction bits, so a
write of the shift does not move the estimate (input conditioning
chapter, section 4.1). The rule is derived for
the input mean, and an estimator of another kind needs its own. The
tracking shifts of ``TIM_TRK`` and ``PLL_TRK`` are set with the rate in
the same way, by the signal's share at the pair's float 1e-3 point
(section 3.4).

The rule has two limits (Known issues, ``sync:dc_shift_ratio``).

* A converter offset that has not settled when PLL is entered is held
  with its residue. The time from enable to PLL is about 810 symbols, so
  the rule holds exp(−810/span) of a step offset, 0.25 to 0.50 by ratio
  (0.37 at 5 and 40, 0.46 at 7.9 and 16, 0.41 at 288), where the shift of
  12 held 0.04 at 16.
  At 16 with the offset of the bad-input channel (0.02 and −0.015 of full
  scale from the first sample, seed 1, ``+IMPAIR=dc``) the BER run reads
  241 errors with the rule (1.28 times its clean run) and 218 with the
  shift of 12 (0.99 times), within the spread of such runs. The held
  estimate lies 294 input LSBs from the offset with the rule and 367 with
  12, so on this seed the longer average gains more than the residue
  costs. ``make ber-impair-mid`` with the rule reads 1.48 times clean on
  pair {4/16,5/16} (1.21 with the reset shift, whose clean runs held the
  weak lock of seed 3) and 2.14 on pair {5/16,6/16}, above the target of
  2, with no loss of lock where the reset shift lost one (Known issues,
  ``ber-impair:mid:pair1``). Larger offsets were not run.
* A spectral line of the payload at zero frequency is held at any shift
  (section 3.6 and Known issues, ``in:dc_line``).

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
     - 0, 1 after a frequency step
     - 0
     - runs
     - 5.5
   * - VERIFY
     - verify
     - 1
     - 0
     - 0, 1 after a frequency step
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
     - pulls on carrier lock
     - 5.7
   * - STEP
     - verify
     - 1
     - 0
     - 1
     - 0
     - stepped
     - 5.8

The state codes are those of STATUS.ACQ_STATE, STEP being 7.
``sync_fll_en`` is high in PLL from tick max(``reg_fll_settle``, 1) of the
dwell, in VERIFY and in LOST, and low elsewhere. In the PLL and VERIFY that
follow a frequency step it stays low and ``sync_freq_hold`` is high
(section 5.10). ``sync_lost`` is high in LOST only. It changes one clock after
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
except one caused by the timeout of a LOST of a settled lock (section
5.7). A failed verify may leave I walked by a wrong lock. The I of a
settled LOST that timed out is still its restore, the oldest history
entry, which holds the clock error, so the search that follows starts with
it. A young lock restores a mean that can still carry several hundred ppm
of acquisition error, and its loop may have run in LOST, so the search
after its timeout starts from zero as after a failed verify, within the
±100 ppm over which the cold starts are run. An entry to SEARCH on
``reg_acq_restart`` or ``reg_commit_acq`` clears the loop whatever the
state, also in the clock of a LOST timeout. A commit that changes the CIC
factor, the half-band mode, the Farrow step or the index pair raises
``reg_commit_acq`` (register chapter, section 3), so an I kept in step
LSBs of an earlier input ratio never reaches a search. A clear discards
every value presented in its clock or before, resets the detector flags
and sets the resolver flag to 1. For a clear in clock n,
``sync_carrier_lock``, ``sync_timing_lock`` and ``sync_trellis_lock`` all
read 0 in clock n + 1. Reset leaves the controller in IDLE without a
strobe.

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
``srch_inc_valid`` adds ``srch_peak_inc`` − P' to the peak sum and
``srch_res_inc`` − Q' to the resolver sum, P' and Q' being the scaled
thresholds of section 4.9 (from the clamped acquisition amplitude A_c
outside TRACK), which equals comparing the window means with
the thresholds. An increment reaches the sums two clocks after its
``srch_inc_valid``. The window passes on its last tick when both sums, with
every increment seen up to that clock, are zero or more and all three lock
outputs are high. For an increment whose ``srch_inc_valid`` comes in clock
c, the sums subtract P' and Q' of clock c, formed from ``reg_verify_peak``,
``reg_verify_res`` and the scale of clock c − 3.

A window also keeps a tail sum, which adds the loss increment of section
4.5 for every increment, with P', Q' and k' taken in the same clocks as
there. With
``reg_hold_enable`` high in the clock of the decision on the last tick,
the window passes only if the tail sum is zero or more as well. The tail
sum runs whatever the enable, so raising it during a window applies the
tail to that window. The sum is 31 bits wide and holds 128 increments
without wrapping. It is cleared with the window sums, and in a window of
N > 64 ticks it restarts on tick N − 64 the way a part of the loss span
restarts on its last tick.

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
window sums, spread over all N ticks, can still pass, and the loss
statistic would not see it before the first span of TRACK is complete.
By the law of two independent noise parts of section 4.6, which keeps the
anti-correlation of the noise increments inside each part, a tail wholly
in the noise still passes in 1.6 to 4.8% of cases at the reset level
(model, three seeds per pair). In a
window of 64 ticks or fewer the tail is the whole window. Both window sums
at zero or more put the mean of x at P + Q or above, so the tail can then
fail only where the clip takes more than that margin from large
increments, and the LOST verify window at its reset length of 64 ticks
gains little from it.

VERIFY is one window of ``reg_verify_win`` ticks. A pass that also meets
the frequency check below goes to TRACK, and a failure goes to SEARCH. A
strong resolver report seen in VERIFY switches ``sync_hyp_sel``, sets the
resolver flag, starts the verify grid on the new hypothesis and starts the
window again from tick 0, and this takes priority over the end of the
window. The window sums and the tail sum are cleared in the clock of the
switch, a tick decided in that clock is not counted, and the next tick is
tick 1 of the new window, whose tail restarts on its own tick N − 64.

The frequency check measures how far the averaged frequency A of section
5.7 moved during the window. Every clock in which a verify window starts
(the entry to VERIFY, a restart, or the start of a LOST verify window)
copies ⌊A/2^6⌋ into a mark A_m. In each clock the controller registers
the move ΔA = ⌊A/2^6⌋ − A_m as a 33-bit signed value, and in the next
clock it registers whether −2^19 ≤ ΔA ≤ 2^19 and whether −2^21 ≤ ΔA ≤
2^21, so a decision in clock d sees A and A_m of clock d − 2. The limit
2^19 is 0.049% of Rs at 4 samples per symbol. A VERIFY window whose sums
and flags pass while the check fails starts again in the same way as
after a switch, except that the verify grid is not restarted and
``sync_hyp_sel`` keeps its value. The PLL thereby gets one more window to
settle before TRACK, and A has followed it over that window.

The timing check measures how far the sampling instant moved over the 63
ticks N − 63 to N − 1 of a window of N ticks, inside the span of the tail
sum. On the decision on tick N − 64 of a window of N > 64 ticks, or at
the start of a shorter window, the controller copies the mean that the
loop history reads (section 4.8) into a reference R_t and clears a 48-bit
move S_t. On the decision on every later tick it adds the correction
``sync_timing_corr`` less R_t, both of the clock before, so S_t is the
move of the instant against the rate held at the start of the span, in
correction LSBs. One sample is 64·D of it, D being the step of section
5.8 (``reg_farrow_step_hi``). The check passes while −24·D ≤ S_t ≤ 24·D,
3/8 of a sample, and a decision in clock d sees S_t of clock d − 1. A
VERIFY window whose sums and flags pass while either check fails starts
again as above.

The LOST verify windows use neither check and never restart. Their pass
depends on the sums, the tail and the flags alone.

The span and the limit were set on threshold cold starts and on the
early dropouts of section 5.7, without the check (``+TRACE_ACQ`` prints S_t
at every window end). In 24 cold starts of ``python3
scripts/acq_trials.py --sets threshold --trials 8`` the 23 windows that
ended without a restart before them held S_t between −10.1·D and 21.4·D.
The two locks of the early set that entered TRACK on a slipping instant
with their restart unused (seed 27 of pair {4/16,5/16} and seed 16 of
pair {5/16,6/16}) ended their windows at −30.2·D and −33.2·D, after the
instant had slipped about 0.15 symbol in the last 70 ticks. The margin
between 21.4·D and the limit is small, so a good lock can take the second
window now and then, at a cost of one window (``reg_verify_win``, 256
ticks at reset). The rate of such restarts was not counted.

Only one restart, for a switch or for either check, is allowed in a round,
so VERIFY never lasts more than two windows. A strong report seen in
VERIFY after a restart fails the round to SEARCH at once. A window that
passes its sums and flags after a restart goes to TRACK when −2^21 ≤ ΔA ≤
2^21 and to SEARCH otherwise, whatever the timing check. The wider bound,
four times the limit of the frequency check, catches a PLL that is still
running away after its extra window. In seed 4 of the early set of pair
{5/16,6/16} (section 5.7) the instant slipped about half a symbol and ΔA
reached 8.2 times the limit of the frequency check in a window that
followed a resolver switch, and TRACK, entered 0.07 symbol early, was lost
before the dropout. A round that only fails the narrow limits in both
windows still goes to TRACK, because in the threshold cold starts a rule
that failed every such round lost good locks of pair {5/16,6/16} whose
frequency moved in both windows. The checks can thus fail a round whose
last window passed its sums and flags, as in seed 4, and such a round
costs a new acquisition round.

With both checks the threshold set of ``make acq-trials`` frames 40 of 40
trials on each pair, with the frame lock median at 2,175 symbols and the
worst at 4,220, 4,729 and 3,193 symbols. The cold starts at 30 dB
(``--sets cold30``) frame 40 of 40 on each pair.

5.7 Track and lost
------------------

TRACK goes to LOST in the clock after any lock output is low or the loss
statistic flags a loss (section 4.5). LOST repeats pairs of windows of
``reg_lost_win`` ticks, a PLL window and then a verify window under the
rules of section 5.6 without switching. A pass goes to TRACK.

The acquisition PLL leaves the frequency integrator jittering by several
hundredths of a percent of the symbol rate at the threshold Eb/N0, and the
tracking gains take thousands of symbols to remove an error of that size.
The controller therefore keeps an average A of ``nco_freq`` with 6
fraction bits. A is set to the fine word on entry to PLL from FINE and to
the new word on entry to a frequency step (section 5.10), and is kept
across a timing step, and each tick in
PLL, VERIFY and LOST adds ⌊(2^6·``nco_freq`` − A)/2^6⌋ to it, a time
constant of 64 symbols. Every entry to TRACK raises ``sync_freq_load`` with
⌊A/2^6⌋.

``sync_gear`` rises with the entry to TRACK, and the carrier PLL then
narrows in steps from its acquisition shifts to its tracking shifts, the
first with the first symbol of TRACK and one every 64 symbols after (kp by
one, and ki by one on the first two steps and by two after), with its
integrator kept (carrier NCO chapter, section 5.1). A residual left at the entry is thus still pulled by the
wider loop, and the jitter of the integrator falls as the loop narrows.
The timing loop changes its shifts at once.

While in TRACK the controller copies a mean of the timing integrator
(section 4.8: the coasting mean ⌊M/2^6⌋ once its shift is 10 or more, else
the history mean ⌊H/2^6⌋) and the frequency into a five-deep history on
every 64th tick, and fills all five entries on entry to TRACK with
⌊H/2^6⌋ and ⌊A/2^6⌋. In the first clock of LOST it raises
``sync_freq_load`` with the oldest frequency and loads I from the oldest
entry when the shift k of the coasting mean is 10 or more in the clock of
the decision to leave TRACK, and otherwise from the mean that a copy would
take in that clock, which is then ⌊H/2^6⌋ (young lock, below). After 256
or more ticks of TRACK the oldest entry was taken 256 to 320 ticks before
the last tick of TRACK, and so ahead of a dropout that the loss statistic
flags within 256 symbols of its start. The age is 320 ticks when TRACK is
left in the clock of the decision on a 64th tick, because no copy is
taken in that clock. After a shorter TRACK the oldest entry still holds
the values of the entry. The tracking timing loop keeps integrating on
noise, so an entry taken inside the dropout can hold a walked I, and the
symbol timing then drifts through LOST until the carrier lock returns.
With a three-deep history (128 to 192 ticks) 5 of the 40 dropouts of pair
{9/16,10/16} were flagged in time but not relocked within 3,000 symbols.
With five entries of I itself all 40 relocked on the design of that time,
and one of 40 was lost on pairs {5/16,6/16} and {9/16,10/16} once the
referenced timing error and the blank marks were added, which the mean of
section 4.8 removed. A single set of 40 trials cannot separate one trial
from the spread, so these counts show the direction only.

A young lock, one whose coasting mean has not yet reached k = 10 (about
1,100 symbols of random data after TRACK entry), restores the current
history mean instead of the oldest entry. The acquisition gear leaves I
several hundred thousand step LSBs off its settled value, the tracking
loop removes that error over about 1,000 symbols, and H lags I by its own
time constant, so the oldest entry of a young lock carries most of the
acquisition error. In the traced miss of pair {4/16,5/16} (seed 3 of the
set below, TRACK left 480 symbols after its entry) the oldest entry was
−526,660 while I had reached about −200,000 at the loss and was still
rising, and the sampling instant drifted 0.14 symbol in the 345 symbols
of LOST before the return, beyond the pull-in of the right point. With
the current mean it relocks 1,383 symbols after the return. The current
mean holds up to 256 symbols of noise when the loss is flagged
late, and on a young lock that walk is smaller than the error left by the
acquisition. From k = 10 on the history takes copies of M and the oldest
entry is restored, although for 256 to 320 ticks after k reaches 10 that
entry is still a copy of H. A loss soon after a relock by LOST is that of a
young lock too, since k starts again at 6. The frequency is restored from the oldest entry
in both cases, because the average A that fills the history has followed
the acquisition PLL for 64 symbols or more at the entry.

A LOST pulls when the lock is young in the clock of the decision to leave
TRACK (the shift k that selects the restore is below 10) and, in the clock
before that decision, the mean that a copy would take lies 2^16 or more
step LSBs from the oldest entry of the history. Pulling is a class fixed
at that decision, and the loop of a LOST that pulls need not run at all.
Such a LOST runs the timing loop at its tracking shifts in every clock
after one in which ``sync_carrier_lock`` is high, once the carrier lock
has been low in an earlier clock of the same LOST, and stops it in the
others (section 3.3). Every other LOST keeps the loop stopped throughout.
The frequency stays held. ``sync_gear`` is low, so a strobe with the gate
closed keeps B equal to I, and M copies I. The loop runs because the
restored I is only as good as the lock it was copied from. In traced
dropouts of the kind below (``+TRACE_ACQ``) the acquisition loop left I
400,000 to 500,000 step LSBs off its settled value, and the tracking loop
took about 1,000 symbols to remove that error, so the history of a lock
lost in its first 450 symbols still carried most of it. With the loop
stopped through LOST, the sampling instant then drifted by 0.09 to 0.17
symbol every 500 symbols, and after the signal's return no verify window
passed before the timeout. A loss flagged by the loss statistic leaves
TRACK with the carrier lock still high on noise, which is why the loop
waits for the lock to fall first. A carrier lock that stays high through
the whole dropout keeps the loop of a LOST that pulls stopped throughout.
After the return the carrier lock rises first, the loop pulls the sampling
instant in and moves I towards its right value, and H follows I, so a
relock fills the history on entry to TRACK with the corrected mean. Within
320 ticks of the entry the oldest entry is the fill, so the gap between
the mean and the oldest entry is the part of the acquisition error that
the tracking loop has removed so far. Later in a young lock it is the move
of the mean over the last 256 to 320 ticks. A gap of 2^16 or more shows
that I is still moving towards a value that the restore does not hold. In
the early set below (``+TRACE_ACQ`` prints the restore and the oldest
entry on entry to LOST) 73 of the 144 losses of the three pairs had a gap
of 2^16 or more, up to 546,395, while 116 of the 120 losses of the 30 dB
set had a gap below 2^16 and the largest of the others was 527,667. With a
bound of 2^17 seed 48 of pair {4/16,5/16} (gap 68,113, TRACK entered on an
instant 0.08 symbol early) kept its loop stopped and drifted 0.2 symbol
through LOST, and with 2^16 every trial of both sets with a gap between
60,000 and 131,072 relocks. The bound is a fixed number of step LSBs, 48.8
ppm of clock error at the 5 input samples per symbol of the sets and 61
ppm at 4.

The gap shows only the part of the acquisition error that the tracking
loop has already removed. A lock lost within about its first 150 ticks
has removed little of it, so its gap stays below 2^16 whatever the error,
its loop stays stopped and the restore carries that error. The dropouts
of ``python3 scripts/acq_trials.py --sets relock_very_early`` start 0 to
185 symbols after TRACK is first read (48 per pair at the threshold,
offset and clock error drawn as in the early set below). The set relocks
46 of 48 trials of pair {4/16,5/16}, 48 of 48 of pair {5/16,6/16} and 47
of 48 of pair {9/16,10/16}, every loss flagged within 183, 201 and 205
symbols and the worst relock of the others 2,864, 2,807 and 2,344
symbols after the return. The three misses are known issues
(``acq:relock_very_early:pair0`` and ``pair2``). In seed 42 of pair
{4/16,5/16} TRACK was entered with I about 1.5 million step LSBs off,
more than the loop of LOST pulls in. In seed 46 the loop stayed stopped,
the instant drifted 0.09 symbol and no LOST window passed. In seed 44 of
pair {9/16,10/16} the carrier lock stayed high through the dropout, so
the loop never ran. Both of these timed out, and the round after the
timeout starts from I = 0 (section 5.3) but does not frame within the
bound. Running the loop in every LOST that leaves TRACK within 320 ticks,
while the oldest entry is the fill, was tried on the set at the threshold
on the design before the frequency bound of section 5.6. It relocked 45,
47 and 47 of 48, as without it, gaining seed 46 and losing seed 28 of
pair {4/16,5/16}, whose restore held the rate and whose loop swung at the
return, so it was not taken. At 30 dB (``--sets relock30_very_early``)
the set relocks 48 of 48 trials on each pair, every loss flagged within
140, 187 and 184 symbols and the worst relock 2,248, 2,292 and 2,186
symbols after the return.

A LOST that does not pull restores a value that already holds the rate,
so the loop has nothing to correct there. It is kept stopped because the
AGC raises its gain through a dropout at a high Eb/N0, and the signal
then returns at several times its level for a few hundred symbols. The
loop scale of section 4.9 is never below one, so the timing loop then
runs at many times its gain. Row ``top_relock30_idx2_report_s4`` of ``make
test`` is a settled lock at 30 dB whose loop, when it ran in LOST, moved
I by more than a million step LSBs within 130 symbols of the return, so
that no LOST verify window passed before the timeout. With the loop
stopped the row relocks 1,219 symbols after the return. A young lock at
30 dB has a small acquisition error, so its mean lies close to the fill
and its loop stays stopped in the same way.

The size of that rise depends on the input ratio, and the trial sets of
this section run at 5 input samples per symbol (25 clocks per symbol)
unless stated. The AGC moves once per input sample (input chapter, section
1), and at 30 dB and 5 samples per symbol its gain rose 5.8 times over a
500-symbol dropout and was still rising at the return (seed 1 of pair
{9/16,10/16} of the 30 dB early set, ``+TRACE_ACQ``). At 9.13 dB it rose
2.1 times (seed 46 of pair {4/16,5/16} of the set of dropouts in the first
185 symbols). The rise through a dropout is thus set by the rate of the
AGC at low input ratios, which is lower at 4 samples per symbol, and by
its settled level at high ones, which falls towards 2.8 times at 288
samples per symbol by the model of the design review, section 1.42.
Between the two, at about 8 to 57 samples per symbol, the rise can exceed
the 5.8 times of the trials. At 4 input samples per symbol (``--extra
+SPS=4``, 20 clocks per symbol) the first 24 trials per pair of the 30 dB
early set and of the 30 dB set of dropouts in the first 185 symbols above
relock 72 of 72 each. At 12 samples per symbol (``--extra +SPS=12``, 60
clocks per symbol) the gain of the same seed rose 9.3 times over the
dropout, and the first 8 trials per pair of the 30 dB early set relock 24
of 24. Neither 20 dB nor 288 samples per symbol was run.

The early dropouts at 30 dB (``python3 scripts/acq_trials.py --sets
relock30_early``: 185 to 1,100 symbols after TRACK is first read, 40 per
pair, offset and clock error drawn as in the set below) relock 40 of 40
trials on each pair, every loss flagged within 158, 153 and 163 symbols
and the worst relock 2,161, 2,207 and 1,635 symbols after the return.
With 12-bit samples (``--extra +define+SAMPLE_W=12``) the set relocked
120 of 120, the worst relock 2,222, 2,207 and 2,162 symbols after the
return, on the design before the timeout clear of every young LOST and
the frequency bound after a restart, and was not run again. The design before this rule, which ran the loop in every LOST, missed 4
of the 120, each with the loop moving I by about a million step LSBs
within 70 symbols of the carrier lock's rise. A wait for the timing lock instead of the gap was
tried and missed five of the 120, because the lock can fall in the middle
of a swing and stop the loop there.

The rule was chosen on 500-symbol dropouts starting 185 to 426 symbols
after the entry into TRACK (``python3 scripts/acq_trials.py --sets
relock_early --pairs 0``: pair {4/16,5/16} at 9.13 dB, offset and clock
error uniform within ±2% and ±100 ppm, 48 trials), with the oldest entry
restored on every loss. The counts of trials that missed the relock bound
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Timing loop in LOST
     - Missed, of 48
     - Worst relock of the others (symbols)
   * - Stopped
     - 7
     - 2,452
   * - Runs at the tracking shifts on the carrier lock once it has fallen
       in LOST (the loop of a LOST that pulls)
     - 2
     - 2,376
   * - Runs at the tracking shifts on the carrier lock
     - 2
     - 2,376
   * - Runs on the carrier lock at the acquisition shifts
     - 3
     - 2,663
   * - Runs throughout at the tracking shifts
     - 19
     - 2,166

At the acquisition shifts the loop swung I well past its right value
within 60 symbols of the return and could enter TRACK on it, and a loop
running throughout LOST walks the sampling instant on noise. The same set
of pair {5/16,6/16} misses 3 of 48 with the design and 4 with the loop
stopped, and that of pair {9/16,10/16} missed none with the loop on the
carrier lock without the wait for its fall (not run on the design or with
the loop stopped). The relock set of ``make acq-trials`` relocks every
trial of the three pairs with the design.

The restore of a young lock was chosen on the same set with the loop of
the design. The counts are listed below. A mean of the correction B + p
in place of H lags the large moves of the instant in PLL and VERIFY, and
restoring the current mean on every loss gives back the walk on noise
that the history was kept to avoid on long locks, so neither was taken.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Timing integrator loaded on entry to LOST
     - Missed, of 48
     - Worst relock of the others (symbols)
   * - Oldest entry on every loss
     - 2
     - 2,376
   * - Current mean of a young lock, oldest entry otherwise (the design)
     - 1
     - 2,387
   * - Current mean on every loss
     - 1
     - 2,387
   * - Oldest entry, the history taking a mean of B + p with a time
       constant of 64 ticks instead of H
     - 4
     - 2,376
   * - As above, time constant 256 ticks
     - 2
     - 2,376

Both tables were run before the timing check of section 5.6 and the gap
rule above were added. With the design, both checks included, the set
relocks 48 of 48 trials of pair {4/16,5/16}, 47 of 48 of pair {5/16,6/16}
and 48 of 48 of pair {9/16,10/16}, every loss flagged within 173, 199 and
207 symbols and the worst relock of the others 2,387, 2,859 and 2,168
symbols after the return (``python3 scripts/acq_trials.py --sets
relock_early``). The relock set of ``make acq-trials`` relocks all 120
trials of the three pairs, every loss flagged within 183, 190 and 202
symbols and the worst relock 2,180, 2,145 and 2,137 symbols after the
return. Seed 27 of pair {4/16,5/16} and seed 16 of pair {5/16,6/16} had
entered TRACK with the sampling instant 0.14 and 0.13 symbol early and
drifting, because the acquisition timing slipped in the last window of
VERIFY, and left TRACK on the lock flags before the dropout with the
instant beyond the pull-in. The timing check gives them a second
window, and they relock 1,006 and 763 symbols after the return.

Seed 4 of pair {5/16,6/16} fails its first round on the frequency move
after a restart (section 5.6) and relocks 2,859 symbols after the return.
The miss of seed 15 is a known issue (``acq:relock_early:pair1``). Its
loops relock 76 symbols after the return, and frame search does not lock
in time.

The LOST timeout counts ticks from entry and goes to SEARCH on tick
max(``reg_lost_timeout``, 1) unless a pass falls on the same tick. The
search keeps I after the timeout of a settled LOST, whose I is still the
oldest entry, and clears it after that of a young one (section 5.3).
``sync_ev_lock`` and ``sync_ev_lost`` pulse in the first clock of each
entry to TRACK and to LOST.

5.8 Timing step
---------------

On the fill (+1, +3, −1, −3) the link can reach TRACK a third of a symbol
early or late, at the false stable points of section 3.7, and hold there
with every lock flag high. Only frame sync sees that no sync pattern
comes. The controller then steps the symbol timing and settles again
through PLL and VERIFY, first later and then, measured from the start of
the first step, earlier, so that both false points reach the right one.

*Entry.* TRACK goes to STEP in the clock after ``reg_step_enable``,
``fs_hunt_long`` and TRACK hold together, while ``qm_pn_sync`` is low and
no released frame lock is seen, fewer than two steps have been taken in the round and the steps of
the round have not been ended, and no transition to LOST is due, which
takes priority. ``fs_hunt_long`` is high while frame search has tested W
= F/2 + ⌈L/2⌉ + 32 decoded symbols in TRACK without a match (frame sync
chapter, section 5.4), so a whole sync pattern decoded at the tracking
gains was missed. A step count k, cleared in IDLE and on every entry to
SEARCH, counts the entries to STEP. The steps of a round end, until the
next entry to SEARCH, when ``fs_frame_locked`` or ``qm_pn_sync`` is seen high in any
state (a lock that framed, or whose PN sequence is in sync, is at the
right instant) and when the second step is skipped (below). A frame lock
counts here only once it is released for delivery (``fs_frames_held``
low), because a lock held back can sit at a carrier alias (section 5.10). With ``reg_step_enable`` low STEP is never entered. At
the top level ``reg_step_enable`` is TIM_INFO ``[12]`` with PN_CFG.ENABLE
clear, because a PN link carries no sync pattern.

*Loads.* On the decision to enter STEP the controller saves B, the
integrator mean that the history copies (section 4.8) as it stood three
clocks before the decision. In the first clock of STEP it loads the timing
integrator with sat_26(B + D) for the first step and sat_26(B − D) for the
second, where D = ``reg_farrow_step_hi``, the nominal Farrow step divided
by 2^8. B + D and B − D are formed in two registered stages from the mean,
which is why B is three clocks old. The loop is stopped in STEP, so the
correction holds at the loaded value, no strobe in flight reaches I (the
load and the stopped loop drop it, as for LOST), and the Farrow step is
lengthened or shortened by 1/256. The timing then moves by 4/256 = 1/64
sample of the Farrow output per symbol. On the last tick STEP goes to PLL
and loads the integrator with B, and the loop runs again at the
acquisition shifts. The entry to PLL raises ``sync_srch_start`` with
``sync_srch_mode`` = 3 and keeps the NCO, the averaged frequency A and
``sync_hyp_sel``, and the round goes on as from FINE: PLL, VERIFY, and
TRACK or SEARCH. VERIFY after a step allows its own one restart, because
every state change clears the restart of section 5.6. The outputs of STEP
are those of LOST with ``sync_lost`` low, so the carrier phase loop runs
on a held frequency. The lock detectors are not cleared, and resolver
reports do not switch the hypothesis in STEP. The first report decided
after STEP, the first whose registered report (two clocks after
``vit_res_valid``) falls in a clock outside STEP, was summed partly before
the step and is dropped, for the switch and for the resolver flag, so
only reports of the new timing can switch the hypothesis in the PLL that
follows.

*Move.* From the first clock of the first step the controller sums, once
per tick, the correction ``sync_timing_corr`` less the B of the first
step into a 48-bit move S, which measures how far the timing has moved
since that step began: 64·D is one sample. The correction is registered
in the clock of ``ssp_srch_valid`` and added in the next, and the flags
below are registered from S one clock later again.

*First step.* STEP is a dwell (section 5.1) of 96 ticks at B + D, which
moves the timing 1.5 samples later. This takes the early false points of
section 3.7 (−1.32 to −1.48 samples) and the early ends of the model's
rounds on pair {5/16,6/16} (down to −1.95, acquisition plan, section
10.5) to within 0.5 sample of the right point.

*Second step.* When ``fs_hunt_long`` comes again in a TRACK of the same
round and −32·D < S < 32·D, the first step left the timing within half a
sample of where it began, so that point is the loop's own stable point
and not a false point of the fill. The second step is then skipped and
the steps of the round end, so a link without sync patterns is stepped
once per round. Otherwise STEP runs at B − D and ends on the first tick
decided with S ≤ −85·D (a registered flag, so one or two ticks past the
crossing), or after 320 ticks, which leaves the timing 85/64 = 1.33
samples earlier than where the first step began. The entry to this step
also restores ``sync_hyp_sel`` to its value at the first step, because
the timing returns to the symbols of the first step: from the late
false point (+1.07 to +1.13 samples) the first step leaves the timing 2.6
samples late, where the loop settles near the early point of the next
symbol (+2.5 to +2.7), and the round between the steps can have switched
the hypothesis for that symbol's index phase. The second step then ends
0.2 to 0.3 sample early, within the pull-in of the right point.

With ``reg_enable`` low the next state is IDLE, and a restart or commit
makes it SEARCH, from STEP as from any state. STEP takes no other exit,
so a dropout in STEP is not flagged as a loss (Known issues,
``sync:step_dropout``). ``sync_ev_lock`` pulses again on the entry to
TRACK that follows a step.

5.9 Links without sync patterns
-------------------------------

On a link whose data carries no sync pattern (unframed data) with the
step enabled and the PN tester off, ``fs_hunt_long`` rises W decoded
symbols into TRACK and the round takes the first step. On random data the
loop pulls the timing back from 1.5 samples, its only stable point
being the right one, so the round returns to TRACK at the right instant
after 608 symbols out of TRACK (STEP, PLL and VERIFY at the reset dwells),
the second step is skipped and the link is not stepped again before the
next entry to SEARCH. A periodic payload whose own turn is not zero can
also be moved in frequency once per round (section 5.10). Software that
runs such a link clears TIM_INFO ``[12]`` to avoid these steps. On a framed link a lock that matches a
pattern within W keeps ``fs_hunt_long`` low, and its first frame lock
ends the steps of the round.

5.10 Frequency step
-------------------

On the fill (+1, +3, −1, −3) the link can also reach TRACK at a carrier
error that is a whole multiple of Rs/128, where the trellis explains the
extra turn of the carrier by a decided stream of period eight that is
not the fill. Every lock flag stays high, and no sync pattern comes or
the patterns decode with bit errors within the tolerance. The error can
be read from the decisions, so a step that is due (section
5.8) moves the NCO to the channel when the decisions show such an alias,
and moves the timing otherwise.

*Alias measure.* On every ``mf_dec_valid`` the controller keeps the last
nine survivor phases P(n) of ``mf_dec_phase`` and forms the advance V(n)
= P(n) − P(n−8) modulo 16. In PLL, VERIFY and TRACK a run count, held at
zero in the other states and cleared on every strobe whose V differs from
the one before, counts the strobes with an unchanged V up to 64. The
decided stream has period eight exactly when V holds still, so a random
payload never reaches the count. With the trellis phase tilted as in the
trellis chapter, the fill at the channel's frequency gives V = c, with c
= 6, 2 and 2 for pairs {4/16,5/16}, {5/16,6/16} and {9/16,10/16} (6(k_a +
k_b) modulo 16), and a carrier error of e·Rs/128 gives V = c − e, e taken
as a signed number from −8 to +7. An alias is near when 1 ≤ \|e\| ≤ 6.

The mark ``sync_alias_mark`` is high while the count stands at 64 and its
e is not zero, 7 and 8 included. A sync pattern ends the run, so on a
framed link the mark rises once per frame, 72 strobes after the pattern,
and stays high to the next pattern. Frame sync holds back the release of
a lock while marks come (frame sync chapter, section 5.3).

In TRACK the alias latch takes e in every clock in which the count stands
at 64, and is set when e is near and cleared otherwise. The latch is
cleared outside TRACK, and when the count has not stood at 64 for 256
strobes. A framed payload of period eight fills the run again within L/2
+ 72 strobes of each pattern, so the latch lasts through every pattern of
such a payload but not past a change to a payload that never fills it. A
sync pattern clears the run some 20 strobes
before frame search gives up, which is why the latch, not the count,
decides the step. Errors of 7 and 8 take no step, because they lie beyond
the traced aliases and +8 cannot be told from −8, but they still mark.
The latch keeps such an e as well, with the latch flag clear.

The fill at the channel's frequency and a payload that the fill reads as
at the alias, sent at the channel's frequency, give the same V, so V
cannot tell them apart. Which payload that is, and the sign of its e,
depend on its alignment to the index phase, and one alias can decode as
more than one byte. On pair {5/16,6/16} the byte 0xE4 (+3, +1, −1, −3)
gives e = +2 with 5/16 on +3 and −1 and e = −2 with 6/16 there, and the
fill at +Rs/64 decodes as 0xE4 or as 0xB1 (+1, +3, −3, −1). Only the sync
patterns differ: at the alias they decode with bit errors, at the
channel's frequency without errors at 30 dB Eb/N0.

*Decision.* When a step is due and the latch is set, the step is a
frequency step, and otherwise a timing step as in section 5.8. A
frequency step is also due, without ``fs_hunt_long``, when the latch is
set in TRACK while ``reg_step_enable`` and ``fs_alias_held`` are high,
``qm_pn_sync`` is low and no loss is due. Such a lock, in CHECK, LOCK or
FLYWHEEL, matched its sync pattern within the tolerance with bit errors
at its last two matches in a row, and its last payload judgement was
held back by marks. One errored check at the channel's frequency, from a
burst or a rare bit error, therefore moves no lock. With
``reg_step_enable`` low (TIM_INFO ``[12]`` clear) the lock stays held and
delivers nothing. A frequency step is taken at most once per round and is not
counted in k, so the two timing steps remain for later TRACKs. The
frequency step wins over the skip of the second timing step, which is
tested only at an ``fs_hunt_long`` that takes no frequency step, and a
skipped second step does not end a frequency step not yet taken. A
released frame lock or PN sync ends the timing steps and the frequency
step due on ``fs_hunt_long``, but not the one due on ``fs_alias_held``.
The flag of the step taken is cleared like k.

When a frequency step has been taken in the round and TRACK again finds
the latch set while a frequency step would be due, the next state is
SEARCH, which starts a new round. SEARCH is also next when
``fs_alias_held`` is high in TRACK with the step enabled, ``qm_pn_sync``
low and the latch holding an e of 7 or 8, because no step can move such
a lock. An ``fs_hunt_long`` at those errors takes the timing steps, so
that a link without sync patterns keeps its TRACK. The alias then came
back after the
step, either because the loops returned to it or because the step was
taken under the wrong index phase, and the round has no other way out of
it.

*Loads.* In the first clock of STEP the controller raises
``sync_freq_load`` with ``nco_freq`` − e·2^23 and sets A to the same
word. The NCO advances once per sample at 4 samples per symbol (carrier
NCO chapter, section 1), so 2^23 is Rs/128 at every symbol rate and
decimation. The word is formed in one registered stage from ``nco_freq``
a clock before the decision. The timing integrator is loaded with B, so
the correction holds and the timing does not move. The B of a frequency
step is used only for this load and the one on leaving STEP, and S keeps
the B of the first timing step. STEP then lasts 16 ticks, for the carrier
phase loop to settle on the new word, and goes to PLL as after a timing
step, with A kept as loaded.

The PLL and the VERIFY that follow a frequency step hold the word.
``sync_freq_hold`` stays high and ``sync_fll_en`` low through both, so
only the phase of the carrier loop moves, and the frequency check of
VERIFY sees no drift. Under the wrong index phase the trellis at the
channel's frequency fits the alias better, and with the frequency free
the PLL and the FLL walked the NCO back to the alias within about 130
symbols, before the resolver could switch the hypothesis. TRACK runs the
loops as usual.

*Hypothesis.* The entry to a frequency step inverts ``sync_hyp_sel``. At
every alias of the table in the acquisition chapter, section 10.6, the
trellis had fitted the other index phase, and after the step the resolver
read against the kept one in every VERIFY. The inversion is not right at
every alias, because the two index phases fit an alias stream almost
equally well. A frequency step taken between the two timing steps also
inverts the hypothesis that the second timing step restores. The first
report after STEP is dropped as after a timing step (section 5.8),
because it was summed partly at the alias and would switch the hypothesis
back. A wrong inversion is corrected by the switch of PLL and VERIFY from
the reports after it, while the word is held.

*Gate.* The latch uses only decisions of TRACK, and the step needs
``fs_hunt_long`` like a timing step, or a held lock whose last two sync
matches carried bit errors, so a payload of period eight that frames at
the right
frequency without bit errors is never moved. A payload of period four or
eight whose own turn is not zero, for example (+3, +3, −1, −1), reads as
an alias at the right frequency. On a link without sync patterns such a
payload is moved off a right lock once per round, and because the
decided stream then shows V = c, the move is not undone in that round.
On a framed link it is moved only when it is held at a false timing
point, where the frequency step takes the place of the timing step, or
when its last two sync matches carried bit errors. No wrong byte is
delivered at
30 dB in any of these cases. A lock whose payload reads as an alias is
not released, and a payload that repeats every eight symbols, which is
what every moved payload becomes, is released only after an exact sync
match (frame sync chapter, section 5.3, and Known issues,
``sync:alias_period``).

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
document, comparing them with the outputs on every symbol. Every case but
``amplitude_scale`` holds the threshold scale of section 4.9 at 1.0 by a
force on its register, so that P' = P and Q' = Q there, with the latency
of section 4.5. The cases are listed below.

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
       loss statistic disabled. With ticks 20 clocks apart, an increment 1,000
       below the level whose ``srch_inc_valid`` comes 4 clocks before the
       ``ssp_srch_valid`` of tick 64 leaves the window passing, and an
       increment one LSB below the level 16 clocks after that tick fails
       the window
   * - ``verify_drift``
     - With the testbench verify window of 64 ticks, an NCO frequency
       moving by 20,000 LSB per tick restarts the window once and enters
       TRACK after exactly two windows. At 48,000 LSB per tick the window
       restarts and then fails the round to SEARCH after exactly two
       windows. At 4,000 LSB per tick the first window passes to TRACK
   * - ``verify_tail_switch``
     - In a 192-tick window on the wrong hypothesis, whose increments lie
       well below the level, the switch comes after tick 128. The
       restarted window lasts exactly 192 further ticks and passes to
       TRACK
   * - ``track_lost_track``, ``lost_timeout_search``,
       ``verify_timeout_search``
     - Entry to LOST loads I and the NCO frequency from the copy of 256 to
       320 ticks before, entry to TRACK loads the averaged frequency, and
       the LOST timeout of these young locks and a failed verify clear I.
       The timing model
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
   * - ``track_loss_clip``
     - With the testbench thresholds P = 320, Q = 384 and k = 7, one
       increment per part at L + 5,000 with the others 100 below the level
       goes to LOST after six parts, which it would not without the clip.
       One increment per part at −L − 5,000 with the others 110 above the
       level stays in TRACK for 400 ticks. Two more pin L at 2,816: one
       increment per part at 3,000 with the others 85 below the level goes
       to LOST, which a clip of 4.5·(P + Q) would not, and one at 2,800
       with the others 77 below stays in TRACK, which a clip of
       3.5·(P + Q) would not
   * - ``restart_by_register``, ``restart_by_commit``
     - Restart from TRACK clears the loops and searches again
   * - ``timing_loop_sign_and_limits``
     - Correction sign, and both integrator limits without wrap, at the
       error scale of pair {5/16,6/16}
   * - ``timing_info_gate``
     - Decided pairs of constant, alternating and random stretches with
       the early-late difference held: I stays flat and p reads zero from
       the fourth symbol of each periodic stretch and moves again on the
       first varying symbol. Run settings of 0, 1 and 7 and the gate
       disabled, at the error scale of pair {9/16,10/16}, with the model
       checking I and the correction on every symbol
   * - ``timing_step``
     - In TRACK a raised ``fs_hunt_long`` enters STEP one clock after the
       decision, the integrator is loaded with B + D and held for exactly
       96 ticks, and PLL is entered with I = B, a verify grid start and the
       NCO and hypothesis kept. The next TRACK steps by −D until the move
       summed by the testbench from the correction reaches −85·D, ending
       one or two ticks after it with the hypothesis of the first step,
       and a third raise in the same round is ignored. An entry to SEARCH
       allows two steps again, a frame lock ends them, and none is taken
       with ``reg_step_enable`` low. The skip of the second step is not
       reached here, because the stub holds the timing where the first
       step left it
   * - ``freq_step``
     - Survivor phases that advance by 3 every eight symbols on pair
       {4/16,5/16} (e = +3): a raised ``fs_hunt_long`` in TRACK enters
       STEP one clock after the decision with one frequency load of
       ``nco_freq`` − 3·2^23, the hypothesis inverted and I loaded with
       B, and STEP lasts 16 ticks. The next due step of the round is a
       timing step of 96 ticks with no load. In a new round an advance of
       −1 (e = 7) takes a timing step and no load
   * - ``freq_step_held``
     - Survivor phases that advance by 4 every eight symbols on pair
       {4/16,5/16} (e = +2): a raised ``fs_alias_held`` with frame lock
       held back enters STEP one clock after the decision with one load
       of ``nco_freq`` − 2·2^23 and no ``fs_hunt_long``. PLL and VERIFY
       follow with the frequency held and the FLL off, checked on every
       symbol. The same alias read again in the next TRACK enters SEARCH
       with no second load, and so does a held lock at e = +7 in the
       round after it
   * - ``carrier_lock_hysteresis``
     - Carrier flag across both thresholds in both directions
   * - ``reset_mid_track``
     - Reset in TRACK, then a full walk
   * - ``mean_tick_clear_and_load``
     - A restart written in the clock of a tick, so that the timing clear
       comes in the clock after it, leaves H at 0 in that clock and
       through SEARCH. Raising ``reg_hold_enable`` on a failing span in
       the clock of a tick, so that the LOST load comes in the clock after
       it, leaves H at exactly 2^6 times the oldest history copy. Each
       tick would have moved H (section 4.8)
   * - ``coast_mean``
     - In TRACK a timing bias pushes I, and then a constant stretch holds
       the correction on M, which differs from I, for 40 symbols. Random
       data ends the coasting (section 3.5)
   * - ``history_long``
     - 2,100 symbols of TRACK under a bias that turns after 800: the
       coasting mean reaches k = 10, the history copies it, the oldest
       copy differs from the history mean H, and a dropout loads it into I
       (sections 3.5 and 4.8)
   * - ``amplitude_scale``
     - With the scale released, a model of section 4.9 checks Ā, s, P',
       Q' and k' one clock before every decided strobe: the reference and
       a scale of exactly 1.0 in IDLE for every pair value and through the
       acquisition, 1,200 symbols of TRACK at two amplitudes across the
       gear steps with one value in 97 at full scale (the 16-bit limit)
       and eight marked symbols, the largest peak threshold and level, the
       reference again in LOST and after a restart. Bound assertions check
       one estimate in flight, estimates of TRACK only, a mean that moves
       only with an update or a clear, and the gear steps
