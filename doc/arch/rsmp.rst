=========================================
pcpm_rsmp resampler
=========================================

1. Design
=========

``pcpm_rsmp`` brings the conditioned input samples to 4 samples per symbol.
A fourth-order CIC decimator divides the rate by R (1 to 64), a 15-tap
half-band FIR filters the CIC output and can halve its rate, and a cubic
Farrow interpolator resamples the result by the ratio of the programmed
step, corrected by the timing loop. The output carries the position of
each sample in its symbol and the symbol parity. The unit has four parts:

* ``pcpm_rsmp``: settings, decimation count, gain-normalization table and
  Farrow step.
* ``pcpm_rsmp_cic``: CIC integrators, combs and gain normalization of one
  rail, instantiated for I and Q.
* ``pcpm_rsmp_hb``: half-band FIR for both rails on one multiplier per
  rail.
* ``pcpm_rsmp_farrow``: interpolation control, cubic interpolator and
  symbol tags.

All arithmetic is two's complement. ⌊x⌋ is the floor, so an arithmetic
right shift of a negative value rounds toward −∞. sat16(x) clamps x to
−32768..32767.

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
   * - ``reg_cic_factor``
     - in
     - 7
     - CIC decimation factor, 0 acts as 1 and values above 64 as 64
   * - ``reg_hb_mode``
     - in
     - 2
     - Half-band mode, encoded as in ``pcpm_defs.vh`` (3 acts as bypass)
   * - ``reg_farrow_step``
     - in
     - 32
     - Nominal step, input samples per output sample, unsigned Q2.30
   * - ``reg_commit_acq``
     - in
     - 1
     - Strobe that flushes the filters and restarts the symbol phase
   * - ``sync_timing_corr``
     - in
     - 26
     - Signed step correction, same LSB as the step
   * - ``sync_slip``
     - in
     - 1
     - Strobe that slips the symbol phase by one sample
   * - ``in_valid``, ``in_i``, ``in_q``, ``in_blank``
     - in
     - 1, 16, 16, 1
     - Input samples, at least 4 clocks apart, and the blanker's flag
   * - ``rsmp_valid``, ``rsmp_i``, ``rsmp_q``
     - out
     - 1, 16, 16
     - Output samples at 4 samples per symbol
   * - ``rsmp_sym_phase``, ``rsmp_parity``, ``rsmp_sym_start``
     - out
     - 2, 1, 1
     - Symbol tags of the output sample
   * - ``rsmp_blank``
     - out
     - 1
     - Blank flag of the output sample (section 8.2)

3. Rate plan
============

Let F\ :sub:`in` be the input rate in samples per symbol and F the rate at
the Farrow input, F = F\ :sub:`in` / R with the half-band in bypass or
filter mode and F\ :sub:`in` / 2R in decimate mode. Software chooses R and
the mode so that 4 ≤ F ≤ 8 and programs the step as 2^30 · F / 4.

The Farrow has no filter of its own. When F is close to 8 it decimates by
almost 2, and noise between 2 and F/2 times the symbol rate folds onto the
signal. At F = 7.9 this costs over 1 dB. The half-band in filter mode runs
at the Farrow input rate and removes that band, and neither other mode
does: in decimate mode its stopband lies above the Farrow input rate. The
rule is therefore:

* When F exceeds 5, the half-band must be in filter mode.
* When F is 5 or less, bypass may be used.

The reference model (``make analysis``) puts the folded-noise loss of the
unfiltered cubic at 0.38 to 0.52 dB for F = 6 and under 0.1 dB for F = 5,
so bypass above 5 would take the whole implementation-loss budget.

The DC estimator of the input conditioning unit averages over a fixed
number of input samples, and its estimate is held from PLL on. Software
therefore sets its shift S\ :sub:`dc` (IN_DC ``[4:0]``) with the rate,
before the commit, so that the average spans about 820 symbols as the
reset value 12 does at 5 input samples per symbol:
S\ :sub:`dc` = min(max(12 + round(log2(F\ :sub:`in` / 5)), 12), 19). A
shorter average holds more of the signal's own low-frequency content and
weakens the lock at high ratios (pcpm_sync timing loop, lock and
acquisition, section 4.10). The span 2^S\ :sub:`dc` / F\ :sub:`in` lies
between 580 and 1,160 symbols from 4 to 640 input samples per symbol
(910 at 288).

Typical settings are listed below. Together they cover F\ :sub:`in` from 4
to 640.

.. list-table::
   :header-rows: 1
   :widths: 26 18 20 18 18

   * - F\ :sub:`in`
     - R
     - Mode
     - F
     - S\ :sub:`dc`
   * - 4 to 5
     - 1
     - bypass or filter
     - F\ :sub:`in`
     - 12
   * - above 5 to 8
     - 1
     - filter
     - F\ :sub:`in`
     - 12 to 7.07, then 13
   * - above 8 to 512
     - ⌈F\ :sub:`in` / 8⌉
     - filter
     - above 4 to 8
     - 13 to 14.1, 14 to 28.3, 15 to 56.6, 16 to 113, 17 to 226, 18 to
       452, then 19
   * - above 512 to 640
     - 64
     - decimate
     - above 4 to 5
     - 19

4. Settings and flush
=====================

The settings are read continuously. The effective factor R and the
half-band mode take effect one clock after they change, the gain
normalization two clocks after. ``reg_cic_factor`` and ``reg_hb_mode`` are
meant to change only together with ``reg_commit_acq``, and must be stable
from the clock of the commit strobe on.

A clock with ``reg_commit_acq`` high flushes the unit at its end. The CIC
integrators, combs and decimation count, the half-band delay line and
decimation phase, the Farrow window and position, the pending slip and the
symbol tags return to their reset values, and every sample in flight is
dropped. An ``in_valid`` in the commit clock is dropped. An output already
on ``rsmp_valid`` in the commit clock is delivered, and none appears in the
clock after it.

5. CIC decimator
================

The order is N = 4 with a differential delay of one. Each rail keeps four
integrators I\ :sub:`1`..I\ :sub:`4` and four comb delays
D\ :sub:`1`..D\ :sub:`4`, all 40 bits wide (16 input bits plus N·log2 64),
reset to 0 and kept modulo 2^40. For each input sample x:

* I\ :sub:`1` ← I\ :sub:`1` + x, then I\ :sub:`k` ← I\ :sub:`k` +
  I\ :sub:`k−1` for k = 2, 3, 4, each using the new value of the stage
  before.
* A decimation count c (reset to 0) selects the sample: if c = R − 1 the
  sample is dumped and c becomes 0, otherwise c becomes c + 1. The first
  dump is the R-th sample after a reset or flush.

For a dumped sample, with w = I\ :sub:`4`, each comb in turn computes
C\ :sub:`k` = w\ :sub:`k` − D\ :sub:`k` and sets D\ :sub:`k` ←
w\ :sub:`k`, where w\ :sub:`1` = w and w\ :sub:`k+1` = C\ :sub:`k`, all
modulo 2^40. C\ :sub:`4`, read as a signed 40-bit value, is the exact
output of the filter ((1 − z^−R) / (1 − z^−1))^4, whose gain at DC is R^4,
and needs no saturation.

The gain R^4 is removed in two steps. R is written as 2^a · b with b odd,
2^k is the smallest power of two not below b^4, s = 4a + k (at most 24)
and m = round(2^(k+15) / b^4), rounding halves up, so that m lies between
2^15 and 2^16. Then:

* v = ⌊C\ :sub:`4` / 2^s⌋, which always fits 16 signed bits because
  2^s ≥ R^4.
* y = sat16(⌊(v·m + 2^14) / 2^15⌋).

With R = 1 (s = 0, m = 2^15) the CIC passes each sample through unchanged.
The table of k and m for the 32 odd values of b is held in
``pcpm_rsmp.v``.

6. Half-band FIR
================

The filter has 15 taps h\ :sub:`0`..h\ :sub:`14` in units of 2^−16,
symmetric about the center h\ :sub:`7` = 32768, with the even taps other
than the center equal to 0. The odd taps are listed below. They sum with
the center to exactly 65536 (unity gain at DC), and were fitted by least
squares over 0 to 0.08 and 0.42 to 0.5 of the input rate with the passband
aimed at half the droop of the CIC at large R. The passband rises 0.09 dB
at 0.08 and the stopband is at least 39 dB down from 0.42.

.. list-table::
   :header-rows: 1
   :widths: 30 30

   * - Taps
     - Value
   * - h\ :sub:`6`, h\ :sub:`8`
     - 20373
   * - h\ :sub:`4`, h\ :sub:`10`
     - −5006
   * - h\ :sub:`2`, h\ :sub:`12`
     - 1164
   * - h\ :sub:`0`, h\ :sub:`14`
     - −147

The delay line holds the last 15 CIC outputs, x\ :sub:`0` the newest,
reset to 0. Each CIC output shifts it. A sum is

  y = sat16(⌊(2^15·x\ :sub:`7` + Σ h\ :sub:`j`\ ·(x\ :sub:`7−j` +
  x\ :sub:`7+j`) + 2^15) / 2^16⌋), over j = 1, 3, 5, 7.

The modes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Mode
     - Output
   * - bypass (0, 3)
     - each CIC output unchanged
   * - decimate (1)
     - one sum after every second CIC output: the 2nd, 4th and so on
       after a reset or flush
   * - filter (2)
     - one sum after every CIC output

7. Farrow interpolator
======================

7.1 Control
-----------

The window holds the last four half-band outputs p\ :sub:`0`..p\ :sub:`3`,
p\ :sub:`0` the newest, reset to 0. The position P, an unsigned Q3.30
value reset to 3.0, is the time of the next output in input samples,
counted from p\ :sub:`2`. Outputs are interpolated between p\ :sub:`2`
(μ = 0) and p\ :sub:`1` (μ = 1).

The step is T = reg_farrow_step + sync_timing_corr, clamped to
2^29..2^32 − 1 (0.5 to just under 4.0). For each Farrow input sample:

1. The window shifts in the sample, and P ← P − 1.0.
2. If P < 1.0, an output is made with μ = P, and P ← P + T.
3. If P < 1.0 again, a second output is made with μ = P, and P ← P + T.

P is at least 1.0 before each input, so it never wraps, and because T is
at least 0.5 there are never more than two outputs per input. The first
output after a reset or flush is made at the third Farrow input, with μ = 0,
and equals the first Farrow input.

T is taken from the values of ``reg_farrow_step`` and ``sync_timing_corr``
three clocks before the Farrow input sample arrives (section 9), and the
same T serves both outputs of that sample.

7.2 Interpolation
-----------------

The interpolator is the cubic convolution kernel with a = −1/2 (Catmull-Rom)
evaluated in Farrow form. With u = ⌊μ·2^16⌋ (the 16 fraction bits below
the top, 0 to 65535):

* u\ :sub:`2` = ⌊u·u / 2^16⌋ and u\ :sub:`3` = ⌊u\ :sub:`2`\ ·u / 2^16⌋.
* Twice each weight in units of 2^−16:

  * E\ :sub:`0` = u\ :sub:`3` − u\ :sub:`2` (for p\ :sub:`0`)
  * E\ :sub:`1` = 4u\ :sub:`2` − 3u\ :sub:`3` + u (for p\ :sub:`1`)
  * E\ :sub:`2` = 3u\ :sub:`3` − 5u\ :sub:`2` + 131072 (for p\ :sub:`2`)
  * E\ :sub:`3` = 2u\ :sub:`2` − u\ :sub:`3` − u (for p\ :sub:`3`)

* Each weight in Q1.14: W\ :sub:`t` = ⌊(E\ :sub:`t` + 4) / 8⌋, which fits
  16 signed bits.
* Each rail: y = sat16(⌊(Σ W\ :sub:`t`\ ·p\ :sub:`t` + 2^13) / 2^14⌋).

8. Symbol tags and blank flag
=============================

8.1 Symbol tags
---------------

Each output takes a phase and a parity. After a reset or flush the last
tag is taken as phase 3, parity 1, so the first output has phase 0 and
parity 0. Each further output has the next phase (3 wraps to 0) and the
parity of the last output, toggled when the phase wraps.
``rsmp_sym_start`` is high with ``rsmp_valid`` when the phase is 0.

A ``sync_slip`` strobe in clock t makes the first output with
``rsmp_valid`` high in clock t + 1 or later repeat the phase and parity of
the output before it. Counting then continues from the repeated tag, so
that output and every later symbol boundary are one sample late. Further
strobes before that output have no added effect. A flush drops a pending
slip.

8.2 Blank flag
--------------

Every stage passes a blank flag beside each of its output samples, in the
clock of that sample's valid strobe. A flag is raised when a blanked input
sample lies in the span that the output is computed from. The flag of the
unit's input is ``in_blank`` and that of its output is ``rsmp_blank``, which
is never high without ``rsmp_valid``. The rules per stage are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Stage
     - The output is flagged when
   * - CIC
     - c ≤ 4R − 4 after the dumped sample, where c counts the input
       samples since the last flagged one (0 for a flagged sample, held at
       255 once reached). This is a flagged sample among the last 4R − 3
       inputs, the length of the filter of section 5. With R = 1 the flag
       of the sample itself is passed.
   * - Half-band, bypass
     - the CIC output it passes is flagged
   * - Half-band, decimate or filter
     - any of the 15 samples in the delay line at its sum is flagged,
       including those of the zero taps
   * - Farrow
     - any of the window samples p\ :sub:`0`..p\ :sub:`3` at its position is
       flagged, whatever the value of μ

R is the effective factor of section 4. A reset or flush clears every
flag in flight and in the half-band line and Farrow window, and sets c to
255, so no span reaches back past it.

The flag is checked against the data. An output whose whole span is
flagged is exactly zero at every stage, because blanked samples are zero
and each stage rounds a zero sum to zero, and the checker asserts this
together with a flag on every output whose span it finds flagged.

9. Timing
=========

The latencies are listed below. Clock c is the clock in which ``in_valid``
is high for the sample that completes a CIC output, and clock f the clock in
which the Farrow input strobe is high.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Quantity
     - Value
   * - Farrow input strobe, half-band in bypass
     - f = c + 14
   * - Farrow input strobe, decimate or filter mode
     - f = c + 21
   * - First output of a Farrow input
     - ``rsmp_valid`` in clock f + 10
   * - Second output of a Farrow input
     - ``rsmp_valid`` in clock f + 12
   * - Blank flag of a stage output
     - in the clock of its valid strobe
   * - Output strobes
     - at least one idle clock between them
   * - Outputs per input sample
     - at most two

With R = 1, the half-band in bypass and a step of 1.0, each input sample
leaves 24 clocks after the second input sample that follows it. The half-band reads one tap pair per clock in
the four clocks after a sample, and the Farrow control checks for its two
outputs in the first and third clocks after its input. Both rely on input
samples being at least 4 clocks apart.

Every stage holds at most one multiply of 17 by 8 bits, or of 16 by 16
bits for the powers of mu in the Farrow, one add of up to 34 bits of up to
four operands with a small multiplexer, or the 40-bit to 16-bit
normalization shifter. The half-band, Farrow tap and CIC gain multiplies
are split into two partial products by the upper and lower byte of the
coefficient, which the following add sums, and the half-band coefficient
is registered with its tap pair. The 40-bit CIC adds are split into two 20-bit halves. The CIC integrators and combs carry
between their halves in the next clock, which the 4-clock input spacing
allows.

10. Reset
=========

``rst_n`` has the effect of a flush (section 4), and also clears the
pipeline registers. The effective step reads 0.5 until three clocks after
the reset ends, which no Farrow input can see because the first one comes
at least 14 clocks after the first input.

11. Verification
================

The unit testbench compares every output sample and tag with a reference
model of sections 4 to 8, in which the gain-normalization constants are
computed from R rather than read from the table. The bound checkers assert
the input and output spacing, at most two outputs per Farrow input, the
Farrow position bounds, the step clamp, ``rsmp_sym_start`` against the
phase and the flush. The cases are listed below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Checked
   * - CIC factors and modes
     - R of 1, 2, 3, 5, 37 and 64, 0 and 100 read as 1 and 64, each half-band
       mode and the reserved one, tones and full-scale random data, with
       and without input gaps
   * - Every CIC factor
     - R from 1 to 64 with full-scale DC of both signs and random data,
       which reaches the output clamps
   * - Farrow step ends
     - steps of exactly 1.0 and 2.0 and one LSB inside each
   * - Step clamps
     - a sum below 0.5 (negative) runs at 0.5, one above 4.0 just below 4.0
   * - DR-02
     - 4 samples per symbol in for 20,000 symbols with the step set for
       +100 and −100 ppm, and +100 ppm reached through
       ``sync_timing_corr``: output count within 3 of 4·(1 + ppm) per input
       symbol, at most two outputs per input, two outputs seen at +100 ppm
   * - Slip
     - single and double slip strobes during traffic
   * - Flush
     - commits with new settings in mid-traffic, one with an input in the
       commit clock
   * - Reset
     - reset in mid-traffic and an input in the first clock after it
   * - Blank flag
     - single flagged samples and runs of 1 to 64 at every R of the first
       row and each half-band mode: every ``rsmp_blank`` against the rules
       of section 8.2
