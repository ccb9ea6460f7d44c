=========================================
pcpm_nco carrier NCO and derotator
=========================================

1. Design
=========

``pcpm_nco`` removes the carrier and the mean tilt ramp from every 4-sps
sample and closes the two carrier loops. A 32-bit phase accumulator advances
once per sample by a frequency word, the sum of the loop frequency
integrator and the tilt ramp of the committed index pair. Each sample is
rotated by exp(−jθ), where θ is the accumulator plus a phase offset that
collects the proportional kicks of the PLL. The frequency integrator is
shared. ``pcpm_sync`` loads it with the result of the frequency search
during acquisition and with a saved value on entry to LOST. The integral
path of the PLL drives it from the PLL state onward, and the FLL adds the
frequency increments of the verify grid of ``pcpm_srch`` while
``pcpm_sync`` enables it. It has two parts:

* ``pcpm_nco``: frequency word, phase accumulator, derotator, PLL phase
  detector and loop filter, FLL gain, frequency integrator.
* ``pcpm_nco_sincos``: quarter-wave sine table and quadrant fold.

Phases are in units of 2^−32 cycle and frequencies in 2^−32 cycle per
sample. All arithmetic is two's complement. ⌊x⌋ is the floor, so an
arithmetic right shift of a negative value rounds toward −∞.

2. Ports
========

The ports are listed below. The streams are those of the unit interfaces
document.

.. list-table::
   :header-rows: 1
   :widths: 26 6 8 60

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``, ``rst_n``
     - in
     - 1, 1
     - Clock and datapath reset, active low
   * - ``reg_index_pair``
     - in
     - 2
     - Index pair, selects the ramp (3 acts as 0)
   * - ``reg_pll_kp_acq``, ``reg_pll_ki_acq``
     - in
     - 5, 5
     - PLL shifts with ``sync_gear`` low
   * - ``reg_pll_kp_trk``, ``reg_pll_ki_trk``
     - in
     - 5, 5
     - PLL shifts with ``sync_gear`` high
   * - ``reg_tent_depth``
     - in
     - 3
     - Tentative depth, 1 to 4, which lowers the acquisition gains at 3
       and 4
   * - ``reg_commit_acq``
     - in
     - 1
     - Clears the loops, like ``sync_loop_clear``
   * - ``sync_pll_en``
     - in
     - 1
     - Closes the PLL
   * - ``sync_gear``
     - in
     - 1
     - Selects the tracking shifts
   * - ``sync_scale_mant``, ``sync_scale_exp``
     - in
     - 9, 2
     - Mantissa and exponent of the loop scale A_n/A_l (section 5.1)
   * - ``sync_freq_hold``
     - in
     - 1
     - Holds the frequency integrator
   * - ``sync_loop_clear``
     - in
     - 1
     - Clears the integrator and the phase
   * - ``sync_freq_load``, ``sync_freq_word``
     - in
     - 1, 32
     - Loads the frequency integrator (section 4)
   * - ``reg_fll_shift``, ``reg_fll_enable``
     - in
     - 5, 1
     - FLL gain shift and enable (NCO_FLL)
   * - ``sync_fll_en``
     - in
     - 1
     - FLL window of the acquisition controller
   * - ``srch_inc_valid``, ``srch_fll_inc``
     - in
     - 1, 20
     - FLL discriminator g(+S) − g(−S) of the verify grid
   * - ``rsmp_valid``, ``rsmp_i``, ``rsmp_q``, ``rsmp_sym_phase``,
       ``rsmp_parity``, ``rsmp_blank``
     - in
     - 1, 16, 16, 2, 1, 1
     - Resampled samples, their tags and blank flag
   * - ``ssp_dec_valid``, ``ssp_yon_re``, ``ssp_yon_im``
     - in
     - 1, 18, 18
     - Decided on-time correlation Y_on
   * - ``nco_valid``, ``nco_i``, ``nco_q``, ``nco_sym_phase``,
       ``nco_parity``, ``nco_blank``
     - out
     - 1, 16, 16, 2, 1, 1
     - Derotated samples, tags and blank flag unchanged, 6 clocks after
       the input
   * - ``nco_freq``
     - out
     - 32
     - Frequency integrator F, signed, without the ramp

3. Derotation
=============

3.1 Phase accumulator
---------------------

The tilt ramp R of the index pair is the ``PCPM_RAMP_*`` value in 1/256
cycle per sample, so the ramp word is R·2^24. The frequency word and the
derotation angle are

.. math::

   W = (F + R \cdot 2^{24}) \bmod 2^{32}, \qquad
   \theta_n = (A_n + P) \bmod 2^{32}, \qquad A_{n+1} = (A_n + W) \bmod 2^{32},

where A is the accumulator, P the PLL phase offset and n counts input
samples. A and P wrap modulo one cycle by design. W is a register loaded
every clock from F and a registered copy of R, so a change of F reaches W
one clock later and a change of ``reg_index_pair`` two clocks later. The
sample presented in clock c uses the A, P and W held in clock c.

3.2 Sine and cosine
-------------------

Only the top byte p = θ[31:24] addresses the table. The table holds one
quarter wave of 64 entries,

.. math::

   S(k) = \mathrm{round}\left(32767 \sin\frac{(k + 1/2)\,2\pi}{256}\right),
   \qquad k = 0 \ldots 63,

rounded to the nearest integer, so the angle used is (p + 1/2)·2π/256. With
quadrant q = p[7:6] and k = p[5:0], the 16-bit signed values are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - q
     - cos
     - sin
   * - 0
     - S(63 − k)
     - S(k)
   * - 1
     - −S(k)
     - S(63 − k)
   * - 2
     - −S(63 − k)
     - −S(k)
   * - 3
     - S(k)
     - −S(63 − k)

The first entries are S(0) = 402, S(1) = 1206 and S(2) = 2009, and the last
are S(62) = 32745 and S(63) = 32765.

3.3 Rotation
------------

With x = I + jQ the input sample and (c, s) the table pair of θ,

.. math::

   y_I = \mathrm{sat}\left(\left\lfloor\frac{Ic + Qs + 2^{14}}{2^{15}}\right\rfloor\right),
   \qquad
   y_Q = \mathrm{sat}\left(\left\lfloor\frac{Qc - Is + 2^{14}}{2^{15}}\right\rfloor\right),

with sat() limiting to −32768..32767. Only inputs near the corners of the
I/Q square can saturate. The tags and the blank flag travel with the
sample, and ``nco_valid`` follows ``rsmp_valid`` by exactly 6 clocks.
``nco_blank`` is low whenever ``nco_valid`` is low.

3.4 Accuracy
------------

The angle error of the table is at most half a step, π/256 rad (0.70°),
uniform with 0.41° rms. Each output part therefore lies within
\|x\|·sin(π/256) + 1 LSB of the ideal rotation, which the testbench checks.
At the AGC level (\|x\| near 6,400) the rms phase error is −43 dBc of the
signal, which costs about 0.003 dB at the Es/N0 of BER 1e-3 and leaves
almost all of the 0.4 dB implementation-loss budget to the detector and the
loops. The 15-bit amplitude adds less than 0.2 LSB. A finer table would
halve an error that is already negligible, so 64 entries were kept.

4. Frequency load
=================

``sync_freq_load`` high in a clock sets F to ``sync_freq_word`` at the end
of that clock, and ``nco_freq`` shows it in the next. The search gives the
offset in 2^−16 cycle per symbol, and at 4 samples per symbol the word is
that offset times 2^14. A load takes priority over a PLL increment that
reaches the update clock together with it, which is then lost, and also over
``sync_freq_hold``. A clear in the same clock wins over the load.

5. Carrier loops
================

5.1 PLL phase error
-------------------

On ``ssp_dec_valid`` with ``sync_pll_en`` high, the error e is taken from
Y_on as listed below. Beyond 90° the imaginary part folds back toward zero,
so the error is pinned to full scale instead.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Condition
     - e
   * - Re(Y_on) < 0
     - +32767 if Im(Y_on) ≥ 0, else −32767
   * - Im(Y_on) > 32767
     - +32767
   * - Im(Y_on) < −32767
     - −32767
   * - otherwise
     - max(min(⌊Im(Y_on)·q·2^m/2^8⌋, 32767), −32767)

q and m are the mantissa and exponent of the loop scale A_n/A_l of
``pcpm_sync`` (``sync_scale_mant``, ``sync_scale_exp``, loops chapter,
section 4.9), taken in the same clock. The product of Im(Y_on) and q is
registered in clock d + 1 and shifted and limited in clock d + 2 together
with the gain shifts of section 5.2, so P keeps its timing. At q = 256 and
m = 0 the error is Im(Y_on) limited to ±32767, as without the scale.

The shifts kp and ki are taken in the same clock, the gear pair when
``sync_gear`` is high and the acquisition pair otherwise. At a tentative
depth ``reg_tent_depth`` of 3 or 4 the acquisition pair is applied as kp + 1
and ki + 2, each held at 31 (section 6). The tracking pair is applied as
set.

The gear pair and a 2-bit step count follow the acquisition pair as
applied, with the depth rule above, and zero, and a 6-bit update count is
held at 63, in every clock in which ``sync_gear`` is low. While it is
high, each clock with ``ssp_dec_valid`` and ``sync_pll_en`` both high is
an update and advances the update count. An update that finds the count at
63 also takes a gear step, and the count wraps to zero. A step moves kp of
the gear pair one toward its value in the tracking pair, and ki one on the
first two steps and two on every later step. ki stops at its tracking
value when it is closer than that, and a shift already at its tracking
value stays. The step count advances on every step and holds at 2. The
shifts of an update are taken before its own step, so update 0 after the
rise of ``sync_gear`` uses the acquisition pair and takes the first step,
updates 1 to 64 use the first step, and so on. At the reset shifts (2 and
9 to 6 and 16) the gear pair passes (3, 10), (4, 11), (5, 13) and (6,
15), and both shifts reach their tracking values from update 257. The
steps never touch F or P, and a change of PLL_TRK in TRACK is followed
from the next step on. Section 6.1 gives the damping and phase margin of
every step.

5.2 PLL filter
--------------

With w = e·2^14 (32 bits signed), the proportional and integral terms are

.. math::

   P \leftarrow (P + \lfloor w / 2^{kp} \rfloor) \bmod 2^{32}, \qquad
   \Delta_P = \lfloor w / 2^{ki} \rfloor .

P is the phase offset of section 3.1. For ``ssp_dec_valid`` in clock d, P
changes in clock d + 3 and is used by a sample presented in that clock.

5.3 Frequency integrator
------------------------

The PLL increment and the FLL increment are added to F with saturation:

.. math::

   F \leftarrow \min\left(\max\left(F + \Delta_P + \Delta_F,\ -2^{31}\right),\ 2^{31} - 1\right).

Δ_F = ⌊e_f·2^14 / 2^s⌋ for a ``srch_inc_valid`` with e_f = ``srch_fll_inc``
while ``reg_fll_enable`` and ``sync_fll_en`` are both high, s being
``reg_fll_shift``, and zero otherwise. An FLL increment is not held by
``sync_freq_hold``, so the FLL follows the carrier in the PLL windows of
LOST.

F never wraps, which the bound checker asserts. The update is skipped while
``sync_freq_hold`` is high in the update clock. ``nco_freq`` shows F. The
timing of an update is listed below, counted from the clock of
``ssp_dec_valid``.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Source
     - Update clock
     - ``nco_freq``
     - W
   * - PLL (``ssp_dec_valid`` in d)
     - d + 3
     - d + 4
     - d + 5
   * - FLL (``srch_inc_valid`` in v)
     - v + 2
     - v + 3
     - v + 4

``sync_freq_hold`` and ``sync_fll_en`` are sampled in the update clock. A
PLL and an FLL increment in the same update clock are both added.

5.4 Clear
---------

``sync_loop_clear`` or ``reg_commit_acq`` high in a clock sets F, A and P to
zero at the end of that clock and drops every increment in flight. A sample presented in the clear
clock still uses the old A and P, and the next one uses θ = 0.

6. Gains
========

The default shifts assume \|Y_on\| near 4A = 25,600, the correlation of the
matched filter at the AGC reference. For a phase error φ, e ≈ \|Y_on\| φ, and
the loop gains per symbol are

.. math::

   K_p = 2\pi\,|Y_{on}|\,2^{-18-kp}, \qquad K_i = 2\pi\,|Y_{on}|\,2^{-16-ki}.

The defaults are listed below, for \|Y_on\| = 25,600.

.. list-table::
   :header-rows: 1
   :widths: 20 10 10 20 20 20

   * - Register
     - kp
     - ki
     - K_p
     - K_i
     - Damping
   * - ``PLL_ACQ``
     - 2
     - 9
     - 0.15
     - 4.8e−3
     - 1.1
   * - ``PLL_TRK``
     - 6
     - 16
     - 0.0096
     - 3.7e−5
     - 0.78

The delay from a sample to its correction is up to D + 4 symbols at the
top rate, D being the tentative depth. The acquisition pair is set as wide
as that delay allows at D = 1 and 2. At D = 3 and 4 it is applied one
proportional and two integral shifts lower, which halves K_p and quarters
K_i and keeps the damping. The phase margins of the two cases, for the
default shifts at \|Y_on\| = 25,600, are listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - D
     - Loop delay (symbols)
     - Shifts applied
     - Crossover (rad/symbol)
     - Phase margin
   * - 1
     - 5
     - 2, 9
     - 0.156
     - 38°
   * - 2
     - 6
     - 2, 9
     - 0.156
     - 30°
   * - 3
     - 7
     - 3, 11
     - 0.077
     - 50°
   * - 4
     - 8
     - 3, 11
     - 0.077
     - 45°

With the register shifts unchanged, D = 3 and 4 would leave 21° and 12°.

\|Y_on\| falls with the signal's share of the AGC level as the input ratio
rises, to 0.16 to 0.23 of 25,600 at 288 input samples per symbol at the
float 1e-3 points. The error is therefore scaled by A_n/A_l (section 5.1),
which brings the effective \|Y_on\| back to that of the reference link once
the loop amplitude has settled (within about 16 symbols), and the register
shifts hold at every input ratio. On a strong signal A_l = A_n and the scale is one, so at 30 dB
the margins are those of the table above at every ratio.

The phase detector repeats every 2π/16, because the trellis absorbs a
phase error of one survivor-phase step as a change of path. The PLL
therefore pulls in an offset directly only while it stays below about
K_p/32 cycles per symbol. This is 0.5% of the symbol rate at D = 1 and 2
and 0.25% at D = 3 and 4. The fine search leaves half its 0.1% step plus its
estimation error, so both limits hold with margin. A closed-loop test with 6
symbols of delay and ideal decisions pulls in a frequency step of 1% of the
symbol rate within its 600 symbols.

The mean FLL increment for a residual frequency error is the slope of
g(+S) − g(−S), which grows with the index pair and the Eb/N0. With gain
shift s a mean increment m moves the frequency by m·2^(16−s−32) of the
symbol rate per symbol, at 4 samples per symbol.

6.1 Gear steps
--------------

The damping ζ = K_p/(2√K_i) and the phase margin of each gear step are
listed below for the default shifts at \|Y_on\| = 25,600. The margin is
that of the loop per symbol with d = D + 4 symbols of delay,

.. math::

   L(z) = z^{-d}\left(\frac{K_p}{1 - z^{-1}} + \frac{K_i\,z^{-1}}{(1 - z^{-1})^2}\right),

which also gives the margins of the acquisition pair above. At D = 1 and 2
the steps start from (2, 9), and at D = 3 and 4 from the applied pair (3,
11), which reaches the tracking pair one step earlier. The pull-in limit
of section 6 is given in percent of the symbol rate.

.. list-table::
   :header-rows: 1
   :widths: 10 10 7 9 9 10 7 9 9 10 10

   * - Updates
     - Shifts, D = 1, 2
     - ζ
     - Margin, D = 1
     - Margin, D = 2
     - Shifts, D = 3, 4
     - ζ
     - Margin, D = 3
     - Margin, D = 4
     - Pull-in, D = 1, 2
     - Pull-in, D = 3, 4
   * - 0
     - 2, 9
     - 1.11
     - 39°
     - 30°
     - 3, 11
     - 1.11
     - 50°
     - 45°
     - 0.48%
     - 0.24%
   * - 1 to 64
     - 3, 10
     - 0.78
     - 48°
     - 43°
     - 4, 12
     - 0.78
     - 54°
     - 51°
     - 0.24%
     - 0.12%
   * - 65 to 128
     - 4, 11
     - 0.55
     - 44°
     - 41°
     - 5, 13
     - 0.55
     - 47°
     - 46°
     - 0.12%
     - 0.060%
   * - 129 to 192
     - 5, 13
     - 0.55
     - 50°
     - 48°
     - 6, 15
     - 0.55
     - 52°
     - 51°
     - 0.060%
     - 0.030%
   * - 193 to 256
     - 6, 15
     - 0.55
     - 53°
     - 52°
     - 6, 16
     - 0.78
     - 65°
     - 65°
     - 0.030%
     - 0.030%
   * - 257 on
     - 6, 16
     - 0.78
     - 66°
     - 66°
     - 6, 16
     - 0.78
     - 65°
     - 65°
     - 0.030%
     - 0.030%

The step sizes and the first step with the first update were chosen by
these margins, by the threshold trial of the reference model
(``analysis_threshold.py``, run by ``make analysis``) and by the
threshold and relock sets of pair {4/16,5/16} in ``make acq-trials``.
Steps of one in kp and two in ki hold ζ at 1.11 down to (5, 15), a loop
whose integral gain falls by four at every step. At the threshold Eb/N0
of pair {4/16,5/16} the frequency integrator wanders by 0.1% of Rs and
more within 64 updates at the acquisition shifts, also right after an
averaged frequency within 0.01% of the carrier was loaded at the entry to
TRACK, and the narrowed loop then holds that error. It lies above the
pull-in limit of the later steps, so the phase detector slips by
survivor-phase steps instead of pulling it in. The frames then stay wrong
for thousands of symbols, or the loss statistic drops the lock. The
design therefore leaves the acquisition shifts with the first update in
TRACK and moves ki by one on the first two steps and by two after, which
keeps ζ at 0.55 or more and the margin at 41° or more. Steps of one in
both would keep the integral gain up as well, but take ζ to 0.28 and the
margin to 26° and 25° at (6, 13) for D = 1 and 2.

The model trial over seeds 1 to 200 of pair {4/16,5/16} framed the counts
below.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - ki steps
     - First step
     - Framed, of 200
     - TRACK entries dropped by the loss statistic
   * - Two on every step
     - update 63
     - 174
     - 19
   * - Two on every step
     - update 0
     - 181
     - 13
   * - One on every step
     - update 63
     - 185
     - 10
   * - One on every step
     - update 0
     - 187
     - 8
   * - One on the first two steps, two after
     - update 63
     - 183
     - 9
   * - One on the first two steps, two after (the design)
     - update 0
     - 182
     - 13

The differences between the rows other than the first lie within the
spread of the trial. Over the same seeds the design framed 10 trials that
the first row missed and missed 2 that it framed, which a sign test puts
at a two-sided chance of 4%. Against the same pattern with the first step
at update 63 the design framed 5 trials that it missed and missed 6 that
it framed, so the model does not separate the two. The sets of pair
{4/16,5/16} in ``make acq-trials`` decided between them, because the
threshold and relock sets, whose targets the pattern at update 63
missed, pass with the first step at update 0. The counts are listed below
(the design before is that of the first row above). The two sets of one
trial and of four that the design misses are known issues with their
causes.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Set of pair {4/16,5/16}
     - Design before
     - First step at update 63
     - The design
     - Target
   * - Threshold cold starts framed, of 40
     - 38
     - 37
     - 38
     - 38
   * - 500-symbol dropouts relocked, of 40
     - 38
     - 38
     - 40
     - 40
   * - Cold start at 0.5 Msym/s framed, of 1
     - 0
     - 1
     - 0
     - 1
   * - Cold starts at tentative depth 1 framed, of 4
     - 3
     - 3
     - 2
     - 4

7. Reset
========

``rst_n`` clears every register, except that the ramp register and W reset
to the ramp of pair 0. W therefore holds that ramp for the first two clocks
after reset, whatever the index pair. The table needs no reset.

8. Verification
===============

The unit testbench is the ``unit_nco`` row of ``dv/tests.list``, run by
``make test``. Its reference
model follows this document. The cross-check streams of ``xcheck_nco``
carry no FLL increments. The cases are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Check
   * - ``derotate_tone``, ``derotate_random``
     - Bit-exact output, 6-clock latency, tags, and the bound of section 3.4
       against an ideal rotation, for a tone and for full-range random
       samples
   * - ``tilt_ramp_pair0`` to ``pair3``
     - Bit-exact output of a constant input under each ramp
   * - ``freq_load_plus_2pct``, ``freq_load_minus_2pct``
     - A load sets F exactly, and a tone at the loaded offset leaves F
       unchanged
   * - ``load_over_pll``
     - A load wins over a PLL increment
   * - ``pll_filter_exact``
     - F and P after each update, both gears, the fold and the clamp
   * - ``pll_gear_steps``
     - F and P over 384 updates with ``sync_gear`` high, kp stepping down
       by one from 9 to 7 and ki up from 11 to 16 by one, one, two and one
       every 64 updates and then held, and the acquisition shift again
       after ``sync_gear`` falls
   * - ``pll_shifts_by_depth``
     - F and P at tentative depths 1 to 4 before and just after the rise
       of ``sync_gear``, with the first step taken by the first update,
       for three acquisition pairs including the hold at 31
   * - ``pll_phase_step``, ``pll_phase_and_frequency_step``,
       ``pll_pull_in_1pct``
     - Closed loop with 6 symbols of delay and ideal decisions: a 40° step, a
       −72° step with a 0.08% frequency step, and a 1% frequency step
   * - ``fll_filter_exact``
     - F after each FLL increment at gain shifts 0, 8 and 14, with either
       enable low, with ``sync_freq_hold`` high, at both limits, and with a
       PLL increment in the same update clock
   * - ``freq_hold``, ``clear_by_*``
     - Hold, and clear by either strobe
   * - ``freq_saturation``
     - F reaches both limits through the PLL integral without wrapping,
       also asserted by the checker
   * - ``reset_mid_run``
     - Reset after a load, with a tone running

The unit testbench drives ``rsmp_blank`` low. The bound checker
``pcpm_nco_blank_chk`` asserts in every simulation that binds it that
``nco_blank`` repeats the ``rsmp_blank`` of the same sample, in order,
and is high only with ``nco_valid``.
