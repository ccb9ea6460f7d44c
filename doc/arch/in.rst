=========================================
pcpm_in sample input and conditioning
=========================================

1. Design
=========

``pcpm_in`` takes complex samples from the AXI4-Stream input port, removes
their DC offset, scales them with a digital AGC and blanks impulses. Each
accepted sample passes a fixed five-stage pipeline and leaves as one strobe
on ``in_valid``. The AGC gain and the input mean are updated once per sample,
and each update completes before the next sample can need it. The
constant-modulus DC estimate takes once per sample the step formed from
the third sample before, and the choice between the two DC estimates is
the compare of the third sample before (section 4.1).
The output therefore depends only on the sequence of accepted samples and
the settings captured with them, never on the spacing between them.

All arithmetic is two's complement. ⌊x⌋ is the floor, so an arithmetic
right shift (``>>>``) of a negative value rounds toward −∞. sat16(x) clamps
x to −32768..32767.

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
   * - ``s_axis_tvalid``, ``s_axis_tready``, ``s_axis_tdata``
     - in, out, in
     - 1, 1, 32
     - Sample input, I in ``[15:0]`` and Q in ``[31:16]``
   * - ``reg_dc_shift``, ``reg_dc_enable``
     - in
     - 5, 1
     - DC estimator shift S\ :sub:`dc`, DC removal enable
   * - ``reg_agc_ref``
     - in
     - 16
     - AGC reference level REF, in \|I\|+\|Q\| units
   * - ``reg_agc_attack``, ``reg_agc_decay``
     - in
     - 4, 4
     - AGC shifts S\ :sub:`a` (level above REF) and S\ :sub:`d` (below)
   * - ``reg_agc_enable``
     - in
     - 1
     - AGC enable, 0 holds the gain
   * - ``reg_imp_mult``
     - in
     - 8
     - Impulse threshold M as a multiple of REF, unsigned Q4.4
   * - ``reg_imp_hold``, ``reg_imp_max_run``
     - in
     - 8, 8
     - Samples blanked after the last detection (H), longest run (RMAX)
   * - ``reg_imp_enable``
     - in
     - 1
     - Impulse blanking enable
   * - ``reg_imp_lockout``
     - in
     - 16
     - Detection lockout after a level step, samples (LOCK)
   * - ``reg_clip_run``, ``reg_clip_enable``
     - in
     - 8, 1
     - Clipped-run length N, clipped-run detection enable
   * - ``sync_dc_freeze``
     - in
     - 1
     - Hold the DC estimate
   * - ``in_valid``, ``in_i``, ``in_q``
     - out
     - 1, 16, 16
     - Conditioned sample
   * - ``in_blank``
     - out
     - 1
     - The sample on ``in_i``, ``in_q`` was blanked
   * - ``in_agc_gain``
     - out
     - 16
     - Current AGC gain G, unsigned Q4.12
   * - ``in_dc_i``, ``in_dc_q``
     - out
     - 16, 16
     - Current DC estimates, signed, in input LSBs
   * - ``in_ev_impulse``
     - out
     - 1
     - Strobe with the first blanked sample of a run
   * - ``in_ev_blanked``
     - out
     - 1
     - Strobe with every blanked sample
   * - ``in_blanking``
     - out
     - 1
     - Level, the last output sample was blanked

The parameter ``SAMPLE_W`` (12 to 16) sets how many bits of each half of
``s_axis_tdata`` are used.

3. Input port
=============

A transfer takes place at a rising edge where ``s_axis_tvalid`` and
``s_axis_tready`` are both high. ``s_axis_tready`` does not depend on
``s_axis_tvalid``. It is low while ``rst_n`` is low, including the cycles
before the first clock edge of the reset, and high in the first cycle after
``rst_n`` rises. After each transfer it is low for exactly 3 clocks and then
high again, so transfers are at least 4 clocks apart. A source that holds
``s_axis_tvalid`` high is taken once every 4 clocks, and a source that
offers one sample per 4 clocks is never slowed.

Each half of ``s_axis_tdata`` is read as a signed 16-bit value with its low
16 − ``SAMPLE_W`` bits forced to zero. The result x (x\ :sub:`I`,
x\ :sub:`Q`) is the left-justified sample in the 16-bit internal scale.

The register inputs and ``sync_dc_freeze`` are captured at the edge of the
transfer and apply to that sample only. They may therefore change at any
time.

4. Processing
=============

4.1 DC removal
--------------

Each rail has two estimates of the converter offset, the input mean
E\ :sub:`a` and the constant-modulus estimate E\ :sub:`c`, each a 35-bit
signed value with 19 fraction bits (E/2^19 input LSBs), reset to 0. A
selection flag u, reset to 0, chooses the estimate E\ :sub:`u` that is
removed (u = 0 the input mean, u = 1 the constant-modulus estimate). The
reported estimate is ``in_dc`` = ⌊E\ :sub:`u` / 2^19⌋ (the upper 16 bits).
The DC shift S\ :sub:`dc` is ``reg_dc_shift`` held at 19 at most, so
shifts 20 to 31 act as 19.
For sample m, with the estimates, M and u as the earlier samples left
them:

* With ``reg_dc_enable`` = 1, y = sat16(x − ⌊E\ :sub:`u` / 2^19⌋),
  y\ :sub:`a` = sat16(x − ⌊E\ :sub:`a` / 2^19⌋) and
  y\ :sub:`c` = sat16(x − ⌊E\ :sub:`c` / 2^19⌋), so y is y\ :sub:`u`.
  With ``reg_dc_enable`` = 0, y = y\ :sub:`a` = y\ :sub:`c` = x.
* g\ :sub:`a` and g\ :sub:`c` are y\ :sub:`a` and y\ :sub:`c` scaled by
  the gain of this sample as in section 4.2. The gained sample g of the
  output path is g\ :sub:`u`.

The output path sees only y, so with u = 0 it is the same, sample for
sample, as with the input mean alone.

4.1.1 Input mean
~~~~~~~~~~~~~~~~

With ``reg_dc_enable`` = 1, ``sync_dc_freeze`` = 0 and a sample that is
not a sure blank (section 4.3), E\ :sub:`a` becomes
E\ :sub:`a` + ⌊(x·2^19 − E\ :sub:`a`) / 2^T⌋·2^(T−S\ :sub:`dc`), with
T = min(S\ :sub:`dc` + 3, 19), clamped by clampE (section 4.1.2).
Otherwise E\ :sub:`a` is kept, and with ``reg_dc_enable`` = 0 it becomes 0. The update keeps
E\ :sub:`a` between its old value and x·2^19 while its low T − S\ :sub:`dc`
bits are 0. Bits left by a shift above 16 can take a coarser step up to 7
below x·2^19, and the clamp keeps that from wrapping on the negative rail.
The time constant is
2^S\ :sub:`dc` samples, which the rate plan holds near 820 symbols at
every input ratio (resampler chapter, section 3). Shifts 0 to 4 are used
as written.

Up to a shift of 16 every step is a multiple of 8. While the shift has
stayed at 16 or below since reset or since DC removal was off, the three
lowest bits of E\ :sub:`a` are therefore 0 and the estimate is the one of
a 16-bit fraction, bit for bit. Above 16 the step keeps 19 − S\ :sub:`dc`
fewer of those bits. The floor of the step biases the estimate by half
its resolution in the error, 2^(T−20) input LSBs, so the bias is at most
half an LSB at every shift. With a 16-bit fraction it would reach 2 LSBs
at the shift of 18 and 4 at 19, 2.4% of the envelope of an input at
0.005 of full scale.

4.1.2 Constant-modulus estimate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A modulus mean M, a 32-bit unsigned value, is reset to 2^25. For sample m:

* E\ :sub:`c` takes a step. With ``reg_dc_enable`` = 0, E\ :sub:`c`
  becomes 0. Otherwise, if ``sync_dc_freeze`` is 0, E\ :sub:`c` becomes
  clampE(E\ :sub:`c` + d\ :sub:`m−3`), where d\ :sub:`m−3` is the step of
  the third sample before this one (0 for the first three samples after
  reset) and clampE clamps to −2^34..2^34 − 8, eight times the range of
  a 16-bit fraction. If ``sync_dc_freeze`` is 1,
  E\ :sub:`c` is kept.
* The step of this sample is formed from g\ :sub:`c`, before blanking:
  Q = g\ :sub:`c,I`\ ² + g\ :sub:`c,Q`\ ² and e = Q − M.
  λ is the position of the leading one of M, at least 16 (λ = 16 for
  M < 2^17), and the error is clamped to
  e\ :sub:`c` = clamp(e, −2^(λ+1), 2^(λ+1) − 1) and taken to
  ε = sat16(⌊e\ :sub:`c` / 2^12⌋). If the sample is not blanked (section
  4.3), M becomes M + ⌊e / 2^6⌋ (the unclamped error). With the geared
  shift S\ :sub:`g` given below, the fine part is
  U = max(S\ :sub:`g` − 16, 0) and the working shift is
  W = S\ :sub:`g` − U + λ − 19, 2 to 28. On each rail the step is
  d = sat35(⌊ε·y\ :sub:`c`\ ·2^9 / 2^W⌋)·2^(3−U), with sat35 clamping
  to −2^34..2^34 − 1, if
  ``reg_dc_enable`` = 1, ``sync_dc_freeze`` = 0 and the sample is not
  blanked, and d = 0 otherwise.

Up to a geared shift of 16 the step is 8 times the step of a 16-bit
fraction, so under the same condition as for E\ :sub:`a` the estimate
E\ :sub:`c` is that estimate bit for bit. Above 16 the step
is formed U bits finer with the same loop gain, and the floor's bias stays
within an input LSB. The clamp of sat35 then
holds a step to 2^(18−U) LSBs, far above the largest step of
2·y/2^S\ :sub:`g` set by the clamp of e.

The constant-modulus loop sees only its own corrected sample and the gain,
so it runs the same whichever estimate is selected.

M moves toward Q by a fraction of the error, so it stays between its old
value and Q and needs no saturation. The step of sample m is taken by
sample m + 3 whatever the spacing of the samples, so the output still
depends only on their sequence (section 5).

The geared shift starts from S = max(S\ :sub:`dc`, 5). A gear k, 0 to 2,
is set to 2 by reset and by every sample with ``reg_dc_enable`` = 0. Gear
2 gives S\ :sub:`g` = S and lasts 256 moving samples, gear 1 gives
S\ :sub:`g` = max(S − 1, 5) and lasts 2^S\ :sub:`g` moving samples, and
gear 0 gives S\ :sub:`g` = S from then on. A moving sample is one whose
step is formed (``reg_dc_enable`` = 1, ``sync_dc_freeze`` = 0, not
blanked), and the gear falls by one after the last moving sample of its
count, which takes the shift of the gear it ends. The gear ends on a
count at or past its last value, so a lower S written during gear 1 ends
it at the next moving sample.

E\ :sub:`c` is a constant-modulus estimate. A CPM signal has a constant envelope,
so the modulus of the corrected sample is constant when E\ :sub:`c` equals the
converter offset. An error δ of the estimate makes the squared modulus
swing with the signal phase, and ε·y then averages to about −A²δ/2^12,
where A is the envelope after the gain, so each step moves E\ :sub:`c` toward the
offset. A spectral line of the signal itself leaves the envelope constant
and is not followed. An estimator of the input mean cannot tell the two
apart. A periodic payload of P symbols that turns the carrier phase by Φ
cycles per period has a line at zero frequency when P times the carrier
offset (cycles per symbol) plus Φ is a whole number (the fill (+1, +3, −1,
−3) at zero offset, fills such as 0x02 and 0x2A at ±Rs/64), and the mean
takes that line, up to 0.88 of the envelope, out of the signal.

The average step is A²δ/2^(S\ :sub:`g`\ +λ) input LSBs, so the loop gain
per sample is A²/2^(S\ :sub:`g`\ +λ). M follows A² (its time constant is
64 samples), so A²/2^λ is between 1 and 2 and the gain is between
2^−S\ :sub:`g` and 2^(1−S\ :sub:`g`) at every input level and every
REF, also while the AGC settles from its reset gain of 1.0 on a weak
input, down to an envelope after the gain of 256 LSB (M of 2^16, 1/128 of
full scale). Below that λ stays at 16 and the gain falls as A²/2^16. The
time constant is 2^(S\ :sub:`g`\ +λ)/A² samples, 2^(S\ :sub:`g`\ −1) to
2^S\ :sub:`g`. With A = π·REF/4 for a constant-envelope input at the
level the AGC sets, A² = 2^25.3 at the reset REF of 0x2000, and the time
constant is 0.81·2^S\ :sub:`g` samples: 3,300 at the reset shift of 12
(660 symbols at 5 samples per symbol, 83 at 40), and 1,650 in gear 1.

Noise does not lengthen these time constants. M takes in the noise power
σ² per sample, and so does the restoring part of ε·y, which averages to
(A² + σ²)δ for a circular noise. In the model the part of an offset left
at the start of PLL at the float 1e-3 points of pairs {4/16,5/16} and
{9/16,10/16} is 0.11 and 0.16, against 0.15 at 30 dB (random data, 5
samples per symbol, mean error over seeds 1 to 8).

Gear 1 halves the time constant for 1.2 of its time constants, so more of
an offset is removed before the estimate is held at the start of PLL. At
the reset shift the gears end 2,304 samples after reset (461 symbols at 5
samples per symbol), within the first coarse search. Gear 2 first lets M
come from its reset value to within 2% of A² (four of its time
constants). While M is far from A², e has a mean of its own, and ε·y then
follows the input mean, or moves away from it, in proportion to the loop
gain. Without gear 2 a weak tone with the gain held at 1.0 ended further
off than with no gear at all, and more of a line was followed at 30 dB.
On random data the constant-modulus error is far quieter than the input
at a high signal-to-noise ratio, and at each pair's threshold its wander
at the start of PLL is within that of the input mean at the same shift
(table below).

The step of a sample is taken three samples later, so the loop is
unstable past a gain of 0.44, and the part of ε·y at twice the signal's
frequency makes it wander at lower gains: in the model, at the level the
AGC sets, a gain of 0.15 wanders by several times the offset, and 0.125
settles with a ripple of a tenth of the offset. Shifts 0 to 4 therefore
act as 5, and gear 1 does not go below 5, a gain of at most 1/16. The
clamp of e keeps a step, while M still follows a rise of the level, no
larger than at the level of M: ε·y·2^(12−S\ :sub:`g`\ −λ) is at most
2·y/2^S\ :sub:`g` input LSBs, a sixteenth of y at the shift of 5.

Samples on the converter's rail are kept in the step and in M. A clipped
sample breaks the constant envelope, but noise decides which samples
reach the rail, and leaving them out biases the estimate more than the
clip does. In the model, leaving them out raises the error on the
bad-input channel at each pair's threshold.

Noise of variance σ² per sample adds σ²·L to the average of ε·y·2^12,
where L is the mean of the signal, so at a low signal-to-noise ratio a
part of a line is still followed, and more where the signal's phase covers
less of the circle. On a payload whose phase covers only an arc the
estimate also converges more slowly along the line, and from an estimate
further from the offset than the envelope it can settle at another point:
the unit test's phase swinging by ±60 degrees converges about 16 times
more slowly along the line, and from an estimate 1.3 envelopes away it
settled 0.62 envelopes off. Along the line of such a payload the noise
term therefore outweighs the restoring step, and at a pair's threshold the
estimate is still moving toward the line when it is held. After 4,000
symbols at 5 samples per symbol it has followed 0.79 of the envelope on
fill 0x2A at −Rs/64 and 0.38 on the fill at zero offset (pair {4/16,5/16},
9.13 dB, seed 1, the DC part of ``make analysis`` over that span), against
0.88 and 0.60 for the input mean, which follows the whole line. At 30 dB
it stays within 0.010 of the envelope over the same span. At 40 samples
per symbol the estimate is held after about 10 time constants, so at a
pair's threshold it follows the line of such a payload as far as the input
mean does, 0.79 to 0.89 of the envelope of 0x2A. The noise per sample also
grows with the input ratio, so at 40 samples per symbol and the reset
shift the estimate has followed 0.17 of the envelope of fill 0x2A at
−Rs/64 at 30 dB by the start of PLL, and on random data at the float 1e-3
point of pair {4/16,5/16} it wanders 0.08 to 0.09 of the envelope. A shift
of 15 brings these to 0.031 and 0.013 to 0.030 (the DC part of ``make
analysis`` at 40 samples per symbol, seeds 1 and 2).

While the AGC gain moves, M lags Q, and the step follows the input mean
in proportion to the mean of e. From the reset gain on a weak input this
leaves 0.06 of the envelope of fill 0x2A followed at 30 dB at 0.005 of
full scale, against at most 0.002 at 0.25. A burst that the blanker does
not catch while the gain still rises lifts M far above A², and the step
then works against the input mean until M has come back, which moves the
estimate along a line.

The estimate is held from the start of PLL, 812 symbols after the start
of acquisition at the top rate (acquisition plan chapter), about 4,060
samples at 5 samples per symbol. With the gears at the reset shift about
0.16 of an offset is still in the estimate's error then.
The reference model gives the figures below at that point, at 5 samples
per symbol, with the reset settings, an envelope of 0.25 of full scale
and seeds 1 to 4 (``make analysis``). Each is the magnitude of the
estimate's error in units of the envelope, for the constant-modulus
estimate and for the input mean. The bad-input channel
adds a DC offset of (0.02, −0.015) of full scale, 0.1 of the envelope,
ahead of a clip of 10% of the samples, on random data, at zero offset and
at +Rs/64 (pair {4/16,5/16}). The line of random data is the mean of the
noiseless payload over the same span. Each pair is given at 30 dB and at
its threshold, the float model's 1e-3 point.

.. list-table::
   :header-rows: 1
   :widths: 28 16 10 10 18 18

   * - Input
     - Index pair
     - Eb/N0
     - Line
     - Input mean
     - Constant-modulus
   * - fill (+1, +3, −1, −3), zero offset
     - each pair
     - 30 dB
     - 0.14 to 0.60
     - 0.084 to 0.380
     - at most 0.002
   * - fill 0x02, +Rs/64
     - {4/16,5/16}
     - 30 dB
     - 0.375
     - 0.235
     - at most 0.001
   * - fill 0x2A, −Rs/64
     - {4/16,5/16}, {5/16,6/16}
     - 30 dB
     - 0.88, 0.82
     - 0.516 to 0.556
     - at most 0.002
   * - random data, no offset
     - each pair
     - 30 dB
     - 0.015 to 0.062
     - 0.008 to 0.039
     - at most 0.002
   * - bad input
     - each pair, and +Rs/64
     - 30 dB
     - 0.015 to 0.076
     - 0.001 to 0.072
     - 0.020 to 0.027
   * - fill (+1, +3, −1, −3), zero offset
     - {4/16,5/16}
     - 9.13 dB
     - 0.60
     - 0.376 to 0.388
     - 0.200 to 0.216
   * - fill (+1, +3, −1, −3), zero offset
     - {5/16,6/16}
     - 8.00 dB
     - 0.45
     - 0.282 to 0.294
     - 0.162 to 0.173
   * - fill (+1, +3, −1, −3), zero offset
     - {9/16,10/16}
     - 5.78 dB
     - 0.14
     - 0.081 to 0.091
     - 0.028 to 0.062
   * - fill 0x02, +Rs/64
     - {4/16,5/16}
     - 9.13 dB
     - 0.375
     - 0.230 to 0.236
     - 0.053 to 0.077
   * - fill 0x2A, −Rs/64
     - {4/16,5/16}
     - 9.13 dB
     - 0.88
     - 0.547 to 0.559
     - 0.345 to 0.353
   * - fill 0x2A, −Rs/64
     - {5/16,6/16}
     - 8.00 dB
     - 0.82
     - 0.507 to 0.521
     - 0.342 to 0.349
   * - random data, no offset
     - {4/16,5/16}
     - 9.13 dB
     - 0.016 to 0.053
     - 0.012 to 0.043
     - 0.004 to 0.024
   * - random data, no offset
     - {5/16,6/16}
     - 8.00 dB
     - 0.022 to 0.038
     - 0.010 to 0.034
     - 0.010 to 0.018
   * - random data, no offset
     - {9/16,10/16}
     - 5.78 dB
     - 0.015 to 0.062
     - 0.009 to 0.038
     - 0.019 to 0.032
   * - bad input
     - {4/16,5/16}, and +Rs/64
     - 9.13 dB
     - 0.016 to 0.076
     - 0.005 to 0.074
     - 0.025 to 0.046
   * - bad input
     - {5/16,6/16}
     - 8.00 dB
     - 0.022 to 0.038
     - 0.024 to 0.068
     - 0.025 to 0.042
   * - bad input
     - {9/16,10/16}
     - 5.78 dB
     - 0.015 to 0.062
     - 0.003 to 0.047
     - 0.012 to 0.047

At 30 dB the estimate follows at most 0.002 of the envelope of a line. At
each pair's threshold it follows up to 0.22 of the envelope on the fill at
zero offset and 0.35 on 0x2A at −Rs/64, where the input mean follows
0.56. On random data and on the bad-input channel its error at the
threshold is within the spread of the input mean's, and at 30 dB it is
smaller than the input mean's largest.

From the reset gain of 1.0 the part of the offset left at the start of PLL
does not depend on the input level (the same channel without the clip,
pair {4/16,5/16}, 30 dB, seeds 1 to 4):

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Envelope (of full scale)
     - Input mean (of the offset)
     - Constant-modulus (of the offset)
   * - 0.25
     - 0.264 to 0.557
     - 0.143 to 0.166
   * - 0.08
     - 0.265 to 0.558
     - 0.119 to 0.131
   * - 0.05
     - 0.265 to 0.561
     - 0.106 to 0.119
   * - 0.02
     - 0.256 to 0.555
     - 0.110 to 0.124

4.1.3 Selection
~~~~~~~~~~~~~~~

For sample m the difference of the two gained samples is
D = g\ :sub:`a` − g\ :sub:`c` on each rail, which is the difference of the
two estimates in gained LSBs, and the compare is
c\ :sub:`m` = (64·(D\ :sub:`I`\ ² + D\ :sub:`Q`\ ²) > M), with M as the
earlier samples left it. With ``reg_dc_enable`` = 0, u becomes 0. Otherwise,
if ``sync_dc_freeze`` is 0, u becomes c\ :sub:`m−3` (0 for the first
three samples after reset), and if ``sync_dc_freeze`` is 1, u is kept. The
constant-modulus estimate is therefore removed while the two estimates
differ by more than 1/8 of √M, and the selection is held with the
estimates from PLL on. M is the mean of the squared modulus after the
gain, signal and noise together (A² + σ²), so at a low signal-to-noise
ratio the fraction of the envelope A is larger: 0.14·A at the threshold of
{4/16,5/16} at 5 samples per symbol, and 0.23·A to 0.31·A at the
thresholds at 40. There is no hysteresis.
The compare of sample m is taken into u by sample m + 3 at every spacing
of the samples, in the same way as the step of E\ :sub:`c`, and acts on
the output from sample m + 4.

Both sides of the compare are taken after the gain, so the fraction does
not depend on the input level or on the AGC reference. Saturation of a
gained sample only brings D\ :sub:`I` or D\ :sub:`Q` closer to 0, and the
rounding of the gain adds at most one LSB to each.

The input mean follows the mean of the payload over its time constant as
well as the offset, and on random data that mean wanders. The two
estimates also converge on an offset at different rates, and the compare
takes D from the corrected samples after their saturation. The cases in
which random data changes the selection are listed at the end of this
section. The fraction 1/8 was chosen from the model, which gives the
largest ratio
√(D\ :sub:`I`\ ² + D\ :sub:`Q`\ ²)/√M over the whole span from reset to
the start of PLL in the table below (the selection part of ``make
analysis``). The span is 812 symbols at every input ratio, with the reset
settings and an envelope of 0.25 of full scale. Random data is given over
seeds 1 to 8 and the three index pairs, with no offset and with the offset
of the bad-input channel without its clip, and the bad-input channel of
section 4.1.2 over seeds 1 to 4. The lines are given over seeds 1 and 2 as
the smallest ratio at the end of the span.

.. list-table::
   :header-rows: 1
   :widths: 34 14 13 13 13 13

   * - Input (samples per symbol)
     - 4
     - 5
     - 7.9
     - 16
     - 40
   * - random data, threshold, largest
     - 0.040
     - 0.038
     - 0.045
     - 0.049
     - 0.058
   * - random data, offset of 0.1, threshold, largest
     - 0.053
     - 0.053
     - 0.045
     - 0.052
     - 0.056
   * - bad input, threshold, largest
     - 0.043
     - 0.043
     - 0.041
     - 0.049
     - 0.049
   * - random data, 30 dB, largest
     - 0.046
     - 0.054
     - 0.075
     - 0.116
     - 0.210
   * - fill 0x02, +Rs/64, {4/16,5/16}, 30 dB, smallest
     - 0.206
     - 0.235
     - 0.292
     - 0.356
     - 0.362
   * - fill 0x2A, −Rs/64, {4/16,5/16} and {5/16,6/16}, 30 dB, smallest
     - 0.451
     - 0.515
     - 0.648
     - 0.776
     - 0.760
   * - fill 0x2A, −Rs/64, {4/16,5/16}, threshold, smallest
     - 0.221
     - 0.210
     - 0.154
     - 0.032
     - 0.004
   * - fill (+1, +3, −1, −3), zero offset, {4/16,5/16}, 30 dB, smallest
     - 0.331
     - 0.377
     - 0.472
     - 0.569
     - 0.553

Random data at each pair's threshold, with or without an offset and on
the bad-input channel, stays below the fraction by a factor of 2.1 or more
at every input ratio, and at 30 dB by 1.08 or more up to 16
samples per symbol. At 40 samples per symbol and the reset shift the time
constant of the input mean is about 100 symbols, and its wander on random
data at 30 dB reaches 0.21 of the envelope, so the constant-modulus
estimate can be selected there for part of the acquisition. The output is
then no longer the same as with the input mean alone. The DC-line
payloads at 30 dB are above the fraction by a factor of 1.65 (fill 0x02 at
4 samples per symbol) or more. At the threshold of {4/16,5/16} fill 0x2A
crosses it up to 7.9 samples per symbol. At 16 and 40 samples per symbol
both estimates have followed the line about as far by the start of PLL at
a threshold (section 4.1.2), and the input mean stays selected. A weaker
line, such as that of the fill at zero offset on {9/16,10/16} (0.14 of
the envelope), need not cross the fraction at all, and the input mean
then takes it.

A fraction of 1/16 would be crossed by random data at the thresholds at
40 samples per symbol, and 1/4 would miss fill 0x02 at 4 and 5 samples per
symbol at 30 dB.

Random data changes the selection in the following cases, so the output
is then no longer that of the input mean alone:

* While both estimates converge on a converter offset from reset, the
  constant-modulus estimate is ahead by up to 0.30 of the offset (0.21 at
  the start of PLL at 5 samples per symbol), so an offset of more than
  about 0.4 of the envelope crosses the fraction. An offset is fixed in
  LSB, so on a weak input or after a fall of the level a small offset is
  enough.
* The input mean's wander grows as its time constant in symbols falls. At
  16 samples per symbol and 30 dB about one acquisition in nine of
  {4/16,5/16} crosses the fraction somewhere before PLL (reviewer's model
  over 400 seeds), and at 40 more do.
* With S below 10 the input mean follows the payload itself, while the
  constant-modulus estimate does not go below a shift of 5, and the
  selection changes often. With S of 2 or less the constant-modulus
  estimate is removed throughout.
* There is no hysteresis, so a difference near the fraction changes u
  from sample to sample, with a DC step in the output at each change, and
  the estimate held at PLL is the one selected last.
* A corrected sample that saturates shrinks D for that sample, and u of
  the third sample after it can fall back to the input mean.

4.1.4 Hold
~~~~~~~~~~

Both estimates and the selection run in the acquisition states IDLE,
SEARCH and FINE and are held from PLL on (``sync_dc_freeze``, the
synchronization controller chapter), so in PLL, VERIFY, TRACK and LOST no
DC change is followed and the estimate removed stays the same. A line of
the payload that was followed before PLL stays in the held estimate for
the whole lock, where it is a tone at the carrier offset after
derotation, until a loss of lock or a restart.

4.2 Gain
--------

The AGC integrator A is a 20-bit unsigned value with 16 fraction bits,
reset to 2^16 (a gain of 1.0). The gain is G = ⌊A / 16⌋, unsigned Q4.12,
which is ``in_agc_gain``. Each rail of the sample is scaled as
g = sat16(⌊(y·G + 2048) / 4096⌋).

The level of the gained sample is L = \|g\ :sub:`I`\ \| + \|g\ :sub:`Q`\ \|
(17 bits, so \|−32768\| is exact), and the level error is e = REF − L.

4.3 Impulse blanker
-------------------

The blanker has two triggers. The level threshold acts on the gained
sample, and the clipped-run detector acts on the raw sample x, ahead of
DC removal, where a clipped converter output still sits exactly on a code
limit. After DC removal the rail moves with the estimate, so it would no
longer be found at one value. The detector relies on the clip being that
of the converter, at its full scale. A clip inside the code range, ahead
of the input port, is not seen.

One half v of x (x\ :sub:`I` or x\ :sub:`Q`) is at full scale when
v ≥ 0x7FF0 or v ≤ −0x7FF0 in the 16-bit internal scale, at every sample
width. The threshold is the largest positive code of a 12-bit converter,
so the rail of any converter from 12 to 16 bits is seen in every build,
including a narrower converter left-justified into a wider port (a 14-bit
part tops out at 0x7FFC). Both the symmetric negative rail and the extra
negative code −32768 are included.

The blanker keeps a hold count h, a run count r, a lockout count k, a
blanking flag b and a clipped-run count c (8 bits), all reset to 0. For
each sample, with N the clipped-run length:

* both = (x\ :sub:`I` at full scale) ∧ (x\ :sub:`Q` at full scale).
* either = (x\ :sub:`I` at full scale) ∨ (x\ :sub:`Q` at full scale).
* c\ :sub:`new` = min(c + 1, 255) if both, 0 otherwise.
* start = both ∧ (c + 1 = N), with c + 1 formed without saturation.
* clip = ``reg_clip_enable`` ∧ (start ∨ (b ∧ either)).
* over = 16·L > M·REF, comparing the level with M/16 times REF exactly.
* locked = (k ≠ 0).
* trigger = ``reg_imp_enable`` ∧ (over ∨ clip) ∧ ¬locked.
* want = ``reg_imp_enable`` ∧ (trigger ∨ (b ∧ h ≠ 0)).
* step = want ∧ (r ≥ RMAX).
* blank = want ∧ ¬step.
* sure = ``reg_imp_enable`` ∧ (r < RMAX) ∧ ((clip ∧ ¬locked) ∨
  (b ∧ h ≠ 0)).

The counts then change as follows, all from their values before the sample:

* c becomes c\ :sub:`new`, whatever the enables.
* If blank, r becomes r + 1 and h becomes H if trigger, h − 1 otherwise.
  If not blank, r and h become 0.
* If step, k becomes LOCK. Otherwise, if locked, k becomes k − 1.
* b becomes blank.

A blanking run therefore holds at most RMAX samples. The sample that would
extend it past RMAX is a level step: it is passed unblanked, the run ends,
and detection by either trigger is locked out for the next LOCK samples
while the AGC follows the new level. With RMAX = 0 every detection is a
level step. With ``reg_imp_enable`` = 0 no sample is blanked, and the hold
count is dropped. With ``reg_clip_enable`` = 0 only the level threshold
triggers, and c still counts.

A sure blank is a sample that is blanked whatever its level, which is
known from x and the state before the sample alone. Every sure blank is
also a blank. The input mean is held on sure blanks (section 4.1.1), no
blanked sample gives a step of the constant-modulus estimate or moves M
(section 4.1.2), and the gain is held on every blank (section 4.4). A run
started by the clipped-run detector therefore leaves the input mean and
the gain untouched from its first blanked sample to its last. A run
started by the level threshold still updates the input mean with its
first sample, because the level is only known after the estimate update of
that sample (section 5), and holds it for the rest of the run. The
constant-modulus estimate is untouched from the fourth sample of a run,
because its first three samples still take the steps of the three samples
before the run.

A run is started only by samples with both halves at full scale, and only
in the sample where c\ :sub:`new` first reaches N, so the first N − 1
samples of a clipped burst are passed. With N = 0 the detector starts no
run. Once a run is blanking, a sample with either half at full scale is a
trigger and reloads the hold, so a burst that leaves the rail for a few
samples stays one run provided the gap is at most H samples. After a gap
of exactly H samples the hold has reached 0 but b is still set, so the
next clipped sample continues the run. Runs, impulse events and blanked
samples of both triggers are the same, so a clipped burst counts in
CNT_IMPULSE and CNT_BLANKED, raises IRQ_IMPULSE and shows in the BLANKING
status bit. The following outcomes apply with the reset settings (N = 3,
H = 4, RMAX = 64, LOCK = 1024):

* A clipped 20 dB burst has both halves on the rail in about 79% of its
  samples, so it starts a run at its fifth sample on average and a
  50-sample burst is missed with a probability well below 10^−4. The run
  lasts to the burst end plus H samples. Clipped samples of the signal
  just after the burst, inside the hold, extend the run.
* An input that stays on both rails, for example a held converter or a
  strong level step, is blanked for RMAX samples and then taken as a level
  step. c stays at or above N, so no run starts again until either half
  leaves full scale, and from the level step on the AGC follows the input.
* An input with one half held at full scale starts no run while the other
  half stays below full scale.

A constant-envelope signal can put both halves at full scale only when it
is overdriven by more than 3 dB, because its I and Q magnitudes cannot both
exceed 1/√2 of its amplitude. Clipped signal, with or without band-limited
noise, therefore starts a run only through the rare samples in which the
noise lifts both halves at once, and the correlation of band-limited noise
at high input rates does not add runs as it does for a single half. N = 3
is chosen because the start needs three such samples in a row. N = 2 lets
runs start on pairs of noise peaks, and N = 4 lets 6 to 7 burst samples
through at full scale to the timing loop on average, against about 4 at
N = 3, and misses more short bursts. A signal overdriven by well over 3 dB
has both halves on the rail near every odd multiple of π/4 of its phase,
and such an input is blanked in short runs.

The level threshold alone does not see a burst clipped at the signal's
rail, because such a burst rises no higher than the signal's own peaks.
The reference model gives the figures below, with the clipped-run detector
off, for the bad-input channel of the top-level runs: 10% of samples
clipped, a DC offset and 20 dB bursts of 50 samples, at 5 samples per
symbol, the float model's 1e-3 point of each index pair and the other reset
settings (``make analysis``). Levels are in units of REF, and the gain is
given against its value before the burst.

.. list-table::
   :header-rows: 1
   :widths: 16 12 14 12 14 16 16

   * - Index pair
     - Signal peak
     - Signal samples above 2
     - Burst mean
     - Burst samples above 2
     - Gain at the burst end
     - Gain 800 samples after it
   * - {4/16,5/16}
     - 2.17
     - 0.18%
     - 1.80
     - 33%
     - −10.7%
     - −1.4%
   * - {5/16,6/16}
     - 2.26
     - 0.39%
     - 1.85
     - 40%
     - −11.7%
     - −0.1%
   * - {9/16,10/16}
     - 2.39
     - 1.1%
     - 1.91
     - 61%
     - −13.3%
     - −1.7%

No burst sample reaches M·REF at the reset M of 3. A threshold low enough
to catch them would also blank 2 to 11 signal samples per thousand, so M is
kept and such bursts are left to the clipped-run detector.

4.4 Gain update
---------------

When ``reg_agc_enable`` = 1 and the sample is not blanked, A becomes
A + ⌊e / 2^S⌋, clamped to 0..2^20 − 1, where S is S\ :sub:`a` if e < 0
(level above REF, gain falls) and S\ :sub:`d` otherwise. Otherwise A is
kept. The integrator saturates and never wraps.

Because \|y\ :sub:`I`\ \|+\|y\ :sub:`Q`\ \| is at most 2^16, one LSB of A
moves L by at most one, so the loop gain per sample is at most 2^−S and any
shift from 1 up gives a smooth approach. With a gain of 0 the level is 0 and the gain can
only rise, provided ⌊REF / 2^S\ :sub:`d`\ ⌋ is not 0. When attack and decay
differ, the loop settles where the two kinds of step balance, which for a
signal whose \|I\|+\|Q\| ripples is below REF (about 9% at 30 dB Eb/N0 and
28% at 9 dB with shifts of 4 and 8). The reset shifts are therefore equal,
6 and 6, and the mean level settles on REF.

The loop is linear in the gain, so its time constant is 2^(S+16)/m
samples, where m is the mean \|y\ :sub:`I`\ \|+\|y\ :sub:`Q`\ \| of the
input, and it slows as the input weakens. The reference model gives the
figures below for pair 0 at 4 samples per symbol, a CPM input whose I and
Q amplitude is 0.25 of full scale, and a −20 dB step (``make analysis``).
Settling is counted until the gain stays within 1 dB of its final value.

.. list-table::
   :header-rows: 1
   :widths: 22 13 13 17 17 18

   * - Shifts (attack, decay)
     - Eb/N0
     - Level bias
     - Gain noise, rms
     - Settling, symbols
     - Note
   * - 6, 6
     - 9 dB
     - −0.4%
     - 1.3%
     - 2,004
     - reset value
   * - 6, 6
     - 30 dB
     - −0.4%
     - 0.5%
     - 2,131
     - reset value
   * - 4, 8
     - 9 dB
     - −27.7%
     - 1.2%
     - 3,878
     -
   * - 4, 8
     - 30 dB
     - −8.9%
     - 0.3%
     - 6,508
     -
   * - 5, 5
     - 9 dB
     - −0.2%
     - 1.9%
     - 1,059
     -

At an amplitude of 0.08 of full scale the reset shifts settle in about
2,550 symbols. Faster settling needs smaller shifts and costs gain noise,
which the shifts of 5 show.

4.5 Output
----------

The output sample is (0, 0) if blank and (g\ :sub:`I`, g\ :sub:`Q`)
otherwise, with ``in_blank`` = blank. ``in_ev_blanked`` = blank and
``in_ev_impulse`` = blank ∧ ¬b (b from before the sample) are strobes with
``in_valid``. ``in_blanking`` is b after the sample and holds until the
next output.

``in_blank`` starts the blank flag that the resampler and the matched
filter carry to the symbol marks of the loops (resampler chapter, section
8.2). It is high with ``in_valid`` exactly for the samples set to (0, 0)
here, and is low during and after reset until the first blanked sample.

5. Timing
=========

The latency and rates are listed below. Edge n is the rising edge that
takes the transfer.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Quantity
     - Value
   * - ``in_valid`` and its data, tags and events
     - high in the clock after edge n + 5
   * - ``in_agc_gain``, ``in_dc_i``, ``in_dc_q`` with ``in_valid``
     - values after this sample's updates
   * - ``in_blanking`` with ``in_valid``
     - b after this sample
   * - Output strobes
     - at least 4 clocks apart

The pipeline stages are: capture (0), DC correction by the selected and
by the other estimate, input mean error, full-scale comparison,
clipped-run count and start (1), gain partial products of both corrected
samples by the upper and lower byte of G, input mean shift, clipped-run
trigger and sure blank (2), sum of the partial products, rounding,
saturation, and the update of both estimates (3), level error, gain step
shift, threshold comparison and the difference D (4), blanker, gain update
and output (5). At the highest input rate the gain of one sample is written
at the edge just before the multiply of the next, and the estimates one
clock before the next correction, so neither needs a bypass. The blanker
state of one sample is written at the edge after the next sample's
capture, before that sample's stage 2 reads it for the clipped-run trigger
and the sure blank.

The squares of D are formed by one multiplier by the bytes of each half, I
in the clock after stage 4 and Q in the next, and their sum is compared
with M at the edge where the constant-modulus pipeline of the same sample
updates M (c5 below), against the value before that update. The compare of
a sample taken at edge n is written into one of four slots at edge n + 9,
and the sample three later, taken at edge n + 12 at the earliest, takes it
into u at its estimate update at edge n + 15.

The DC step of a sample is formed by a pipeline of its own
(``pcpm_in_dc``) from g\ :sub:`c`, y\ :sub:`c` and the blanker
decision of stage 5: the geared shift and the gear's count, and
partial products of the squares by the bytes of each half (c1), the squares (c2), Q (c3), e against M, and λ and the
clamp's mask from the same M (c4), the update of M, ε and W (c5), partial
products of ε by the bytes of y\ :sub:`c` (c6), the products (c7), and the step
shifted by W, saturated and written into one of four slots (c8).
M is written one clock after the error that reads it and three before the
next. The step of a sample taken at edge n is written at edge n + 12, and
the sample three later, taken at edge n + 12 at the earliest, reads it at
its estimate update at edge n + 15. The slots are written and read in
sample order, so the delay is three samples at every spacing.

6. Reset
========

``rst_n`` clears the pipeline, so samples in flight are lost, and returns
both estimates to 0, M to 2^25, the step slots and the compare slots
to 0, u to 0, the gear to 2 with its count at 0, A to 2^16, and h, r, k, b and c to 0. ``s_axis_tready`` is low during
the reset and high in the first cycle after it.

7. Verification
===============

The unit testbench compares every output sample, tag, event, gain and
estimate with a reference model of sections 3 and 4, and checks the
latency of section 5. It runs at ``SAMPLE_W`` 16, 14 and 12, and so does
the cross-check against the model's streams. The bound checker
asserts the tready pacing, the output spacing, the saturation and direction
of every gain update, the blanking run bound, both DC estimates and the
selection held while frozen and between updates, the selection cleared
while DC removal is off, the reported estimate equal to the selected one,
no step from a blanked sample, and that every step slot and compare slot
taken has been written. The cases are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Checked
   * - Reset
     - ``s_axis_tready`` low in reset with ``s_axis_tvalid`` high
   * - Random data with valid gaps
     - bit-exact output, full-scale random words and a tone with DC offset
   * - FIFO source
     - exactly one transfer every 4 clocks with ``s_axis_tvalid`` held high
   * - Reset in mid-traffic
     - ``s_axis_tready`` and ``in_valid`` low in reset, a transfer taken in
       the first cycle after it
   * - DC estimate
     - converges on an offset of a tone, holds exactly while
       ``sync_dc_freeze`` is high, converges again after it, clears when
       disabled
   * - DC loop gain and shift range
     - read from the constant-modulus estimate itself: with the gain held
       at 1.0, a tone of 1,000 LSB (M of 2^20) finds
       an offset of (100, −80) within 15 LSB in 1,024 samples at a shift
       of 8; at the level the AGC sets, shifts of 0 and 2 (acting as 5)
       settle within 60 LSB on an offset of (600, −400); a 30 dB rise 600
       samples into a cold start on a tone of 300 LSB leaves the estimate
       within 150 LSB of 0
   * - DC estimate on a line
     - from the cleared estimate, a constant envelope whose phase swings by
       ±60 degrees (input mean 0.75 of the amplitude) leaves the estimate
       within 100 LSB of 0 at an amplitude of 3,000 LSB, and an offset of
       (500, −400) added to it is found within 60 LSB
   * - DC selection
     - the constant-modulus estimate is selected on the ±60 degree swing
       and the output follows it; on random CPM data at 30 dB with no
       offset and with an offset of (600, −400) the selection stays 0 and
       the output equals the input-mean path; the selection is kept while
       ``sync_dc_freeze`` is high and cleared when DC removal is disabled
   * - AGC settling
     - level within 15% of REF from a weak and a strong tone
   * - Gain limits
     - the gain reaches 0xFFFF on zero input and 0 with a zero reference
   * - Impulse bursts
     - four 20 dB, 50-sample bursts give four impulse events and runs of
       50 + H samples
   * - Level steps
     - +20 and +30 dB after noise alone and after zero input, and −20 dB,
       each with and without 20 dB bursts: no run past RMAX, level within
       25% of REF and gain steady at the end
   * - Settling with the reset shifts
     - level within 10% of REF 12,000 samples (3,000 symbols at 4 samples
       per symbol) after a −20 dB step
   * - Clipped runs
     - at each ``SAMPLE_W``, runs of N − 1 and N on both rails at the
       positive rail, the negative rail, −32768 and ±0x7FF0, the 14-bit
       top code at 14 and 16 bits, I or Q alone on the rail starting no
       run, both rails at 0x7FEF, one rail continuing a
       run, gaps of H and H + 1, N of 0, 1 and 255, detection disabled,
       both rails and one rail held past RMAX with no new run after the
       lockout, gain held on every blanked sample and DC estimate from the
       fourth
