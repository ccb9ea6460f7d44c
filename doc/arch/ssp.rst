==========================================
pcpm_ssp state-space partition and metrics
==========================================

1. Design
=========

``pcpm_ssp`` turns the 32 correlations of each symbol into the 64 branch
metrics of each hypothesis. It rotates every correlation by the four label
phases as soon as its beat arrives and keeps the results in one bank per
hypothesis. When a bank is complete and the trellis has returned the
survivor phases of the previous symbol, 16 four-way multiplexers pick the
quadrant of each state and the 64 metrics leave in one clock. The unit also
rotates the decided pair's on-time, early and late correlations for the
loops and shows its banks to the frequency search ``pcpm_srch``. It has
three parts:

* ``pcpm_ssp``: beat register, label rotators, banks, issue control, label
  multiplexers and search bank port.
* ``pcpm_ssp_rot``: rotation of one complex value by 0, π/8, π/4 and 3π/8
  with constant shift-and-add multipliers.
* ``pcpm_ssp_dec``: rotation of the decided correlations by the decided
  phase and of the early and late ones by the tilt step.

The branch metric of state s = {label, U(n−1)} and symbol U(n) is
Re[Z(U(n−1), U(n)) exp(−j2πφ_s/16)], with φ_s the 4-bit survivor phase of
the state, as in the reference paper on reduced-complexity multi-h CPM
demodulation, section 1.3, equation 19. Because the two low bits of φ_s are
the label, the rotation splits into a fixed label rotation by −π·label/8 and
a quadrant rotation by −π/2·φ_s[3:2], which is a choice among +Re, +Im, −Re
and −Im.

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
     - Index pair, selects the tilt step constants (3 acts as 0)
   * - ``mf_valid``, ``mf_hyp``, ``mf_prev_sym``, ``mf_last``, ``mf_sym_id``
     - in
     - 1, 1, 2, 1, 8
     - Correlation beat and its tags
   * - ``mf_sym_blank``
     - in
     - 1
     - Blank mark of the beat's symbol
   * - ``mf_corr_re``, ``mf_corr_im``
     - in
     - 72, 72
     - Z(``mf_prev_sym``, U) in bits ``[18U +: 18]``
   * - ``mf_dec_valid``, ``mf_dec_sym_id``, ``mf_dec_phase``,
       ``mf_dec_pair``
     - in
     - 1, 8, 4, 4
     - Decided pair, its tag (unused), survivor phase and symbols {U', U}
   * - ``mf_dec_on_*``, ``mf_dec_early_*``, ``mf_dec_late_*``
     - in
     - 18 each
     - On-time, early and late correlations of the decided pair
   * - ``mf_dec_blank``
     - in
     - 1
     - Blank mark of the decided-pair result
   * - ``vit_surv_phase_a``, ``vit_surv_phase_b``
     - in
     - 64, 64
     - Survivor phase of each state, state s in bits ``[4s +: 4]``
   * - ``vit_acs_done``, ``vit_acs_hyp``
     - in
     - 1, 1
     - The survivor phases of ``vit_acs_hyp`` are updated
   * - ``sync_hyp_sel``
     - in
     - 1
     - Selected hypothesis, issued first
   * - ``srch_rot_bank``
     - in
     - 1
     - Bank shown on ``ssp_rot_re`` and ``ssp_rot_im``
   * - ``ssp_bm_valid``, ``ssp_bm_hyp``, ``ssp_bm_sym_id``, ``ssp_bm``
     - out
     - 1, 1, 8, 1152
     - 64 branch metrics of one hypothesis, branch {s, U} in ``[18b +: 18]``
   * - ``ssp_dec_valid``, ``ssp_yon_*``, ``ssp_ye_*``, ``ssp_yl_*``
     - out
     - 1, 18 each
     - Rotated decided correlations Y_on, Y_e and Y_l
   * - ``ssp_dec_pair``
     - out
     - 4
     - ``mf_dec_pair`` of the same decision, valid with ``ssp_dec_valid``
   * - ``ssp_dec_blank``
     - out
     - 1
     - Blank mark of the decided correlations (section 6.3)
   * - ``ssp_srch_valid``
     - out
     - 1
     - Symbol tick, once per symbol
   * - ``ssp_rot_valid``, ``ssp_rot_sym_id``, ``ssp_rot_blank``
     - out
     - 1, 8, 1
     - Both banks of one symbol are complete, its tag and blank mark
   * - ``ssp_rot_re``, ``ssp_rot_im``
     - out
     - 1152, 1152
     - Bank ``srch_rot_bank``, entry e = 16l + 4a + U in ``[18e +: 18]``

Every output is driven from a flop, except ``ssp_rot_re`` and
``ssp_rot_im`` (section 5).

3. Label rotation
=================

3.1 Constants
-------------

Each correlation (x, y) is rotated by −π·l/8 for labels l = 0 to 3. The
products use the 14-bit constants below, each built from shifts and adds.

.. list-table::
   :header-rows: 1
   :widths: 20 14 66

   * - Constant
     - Value
     - Terms
   * - C1 = cos(π/8)
     - 15137
     - 2^14 − 2^10 − 2^8 + 2^5 + 1
   * - S1 = sin(π/8)
     - 6270
     - 2^12 + 2^11 + 2^7 − 2^1
   * - C2 = cos(π/4)
     - 11585
     - 2^13 + 2^11 + 2^10 + 2^8 + 2^6 + 1

3.2 Arithmetic
--------------

The rotated value W_l = (R_l, I_l) of each label is computed exactly as
follows, with every sum exact in 36 bits:

* l = 0: R = x, I = y.
* l = 1: R = rs(x·C1 + y·S1), I = rs(y·C1 − x·S1).
* l = 2: R = rs((x + y)·C2), I = rs((y − x)·C2).
* l = 3: R = rs(x·S1 + y·C1), I = rs(y·S1 − x·C1).

Here rs(v) = sat(floor((v + 2^13) / 2^14)), which is rounding half up. The
saturation sat() limits every result, label 0 included, to the symmetric
range −131071 to +131071, so that the negation in the multiplexer never
overflows. An input of −131072 is therefore passed on as −131071.

4. Branch metrics
=================

4.1 Banks
---------

A beat of hypothesis h and U(n−1) = a writes W_l(a, U) for all four U and
all four labels into bank h, together with its ``mf_sym_id``, and marks beat
a as present. A bank is complete when its four beats are present. The beats
of one hypothesis may come in any order and need not be on consecutive
clocks.

4.2 Issue
---------

A hypothesis is ready when its bank is complete and no survivor-phase update
is outstanding for it. An update becomes outstanding when the hypothesis is
issued and ends with ``vit_acs_done`` for that hypothesis. The issue rule is
the following:

* If both hypotheses are ready, ``sync_hyp_sel`` is issued.
* If one is ready, it is issued.
* Issuing a hypothesis clears its bank marks.

In the issue clock, branch b = 4s + U of state s = {l, a} takes the bank
entry W_l(a, U) and the survivor phase φ_s of the issued hypothesis as it
is on ``vit_surv_phase_*`` in that clock. The metric is selected by the two
high bits of φ_s as listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - φ_s[3:2]
     - Branch metric
   * - 0
     - R_l
   * - 1
     - I_l
   * - 2
     - −R_l
   * - 3
     - −I_l

The metrics, the hypothesis and the bank's tag leave on ``ssp_bm_*`` in the
next clock.

4.3 Overrun
-----------

A beat must not reach a bank that is complete and not yet issued. With the
beats of one hypothesis arriving within 4 clocks and symbols at least 15
clocks apart, the bank is issued at least 7 clocks before the next symbol's
first beat of the same hypothesis is written. The margin is smallest when
the selection changes between two symbols. The hypothesis sent second in
one symbol is then issued at t + 16 (section 7) and sent first in the next,
whose first beat is written at t + 23. The unit is fully pipelined on the
beat stream and needs no other input register.

5. Search bank port
===================

``ssp_rot_valid`` is high for one clock when the beat with ``mf_last`` has
been written, so both banks hold the same symbol, whose ``mf_sym_id`` is on
``ssp_rot_sym_id``. Entry e = 16l + 4a + U of the port holds W_l(a, U) of
the bank selected by ``srch_rot_bank`` (0 for hypothesis A). The port is a
multiplexer straight off the bank registers with no flop, so that
``pcpm_srch`` can copy one bank in the clock of ``ssp_rot_valid`` and the
other one in the next. The next symbol's first beat is written at least 8
clocks after ``ssp_rot_valid``, so both banks are unchanged in those two
clocks.

``ssp_rot_blank`` is held with ``ssp_rot_sym_id`` and is the
``mf_sym_blank`` of the beats of that symbol. It is read only in the clock
of ``ssp_rot_valid``.

``ssp_srch_valid`` is a one-clock tick per symbol at the latency listed in
section 7.

6. Decided branch
=================

6.1 Phase rotation
------------------

The three correlations of a decided pair are each rotated by
exp(−j2π·p/16), p = ``mf_dec_phase``. The label rotation of section 3.2 is
applied with l = p[1:0], and the quadrant q = p[3:2] is then applied as
below. The on-time result is Y_on.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - q
     - Result (re, im)
   * - 0
     - (R_l, I_l)
   * - 1
     - (I_l, −R_l)
   * - 2
     - (−R_l, −I_l)
   * - 3
     - (−I_l, R_l)

6.2 Tilt step
-------------

An early correlation pairs the sample one step before each reference
sample, so it carries exp(+jΔR), and a late one carries exp(−jΔR), where
ΔR = 2π·r/256 is the mean tilt ramp of one sample (r = −27, −33 or −57 for
the three pairs, negative). The unit multiplies the phase-rotated early
value (x, y) by exp(−jΔR) = c + js and the late value by exp(+jΔR) = c − js,
where c = cos|ΔR| and s = sin|ΔR| are the Q1.15 constants below.

.. list-table::
   :header-rows: 1
   :widths: 20 16 16 16 32

   * - Pair
     - r
     - c
     - s
     - \|ΔR\|
   * - 0 {4/16, 5/16}, 3
     - −27
     - 25833
     - 20160
     - 37.97 degrees
   * - 1 {5/16, 6/16}
     - −33
     - 22595
     - 23732
     - 46.41 degrees
   * - 2 {9/16, 10/16}
     - −57
     - 5602
     - 32286
     - 80.16 degrees

The results are Y_e = (rt(xc − ys), rt(xs + yc)) and
Y_l = (rt(xc + ys), rt(yc − xs)), with rt(v) = sat(floor((v + 2^14) / 2^15))
and the same symmetric saturation as section 3.2. For a symmetric pair of
early and late inputs the timing detector Re(Y_l) − Re(Y_e) is then zero up
to rounding, whatever the carrier phase.

6.3 Blank mark
--------------

``ssp_dec_blank`` is the ``mf_dec_blank`` of the result that forms the
output, delayed with it through the rotators and the tilt stages, so it is
high only with ``ssp_dec_valid``. The branch metrics carry no mark and are
formed from every symbol in the same way, marked or not.

7. Timing
=========

The latencies are listed below, counted from the clock in which the input
strobe is high to the clock in which the output strobe is high.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Path
     - Clocks
   * - Beat to bank entry written
     - 8
   * - Last beat of a hypothesis to ``ssp_bm_valid``, phases ready
     - 9
   * - Beat with ``mf_last`` to ``ssp_srch_valid``
     - 6
   * - Beat with ``mf_last`` to ``ssp_rot_valid``
     - 8
   * - ``mf_dec_valid`` to ``ssp_dec_valid``, ``mf_dec_blank`` to
       ``ssp_dec_blank``
     - 10

With the eight beats of a symbol on consecutive clocks from clock t, the
hypothesis sent first is issued at t + 12 and the other at t + 16, so both
ACS passes of a symbol finish by t + 20. The matched filter sends first the
hypothesis that ``sync_hyp_sel`` selected two clocks before beat 0. Either
order of the two hypotheses is accepted. The unit sustains one symbol every
15 clocks and every 16 clocks for any length of time. A decided pair can be
taken in every clock.

The pipeline stages of the label rotator are listed below.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Work
   * - 1
     - x + y and y − x
   * - 2
     - Shifted partial products, one add each
   * - 3
     - First level of each product tree
   * - 4
     - Products
   * - 5
     - Sums of two products
   * - 6
     - Rounding add and saturation

8. Assertions
=============

The bound checker ``pcpm_ssp_chk`` asserts the following:

* ``mf_last`` only with ``mf_valid``.
* No beat overwrites a bank entry that has not been issued.
* Never both hypotheses issued in one clock, and the selected one first
  when both are ready.
* ``vit_acs_done`` only for a hypothesis with an outstanding update.

The checker ``pcpm_ssp_blank_chk`` asserts that ``ssp_dec_blank`` is the
``mf_dec_blank`` of the same result, taken in order, and is high only
with ``ssp_dec_valid``, that ``ssp_rot_blank`` equals the mark of the
beats of ``ssp_rot_sym_id``, and that the mark does not change within
the beats of one symbol.
