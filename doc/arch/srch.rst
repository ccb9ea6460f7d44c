=========================================
pcpm_srch trellis-scored frequency search
=========================================

1. Design
=========

``pcpm_srch`` runs up to 16 small 16-state trellises, each under its own
frequency hypothesis, on the label rotations of ``pcpm_ssp``. A trellis adds
a phase ramp to every survivor phase when it selects its branch metrics, so
the trellis nearest the true carrier offset follows the carrier with the
fewest error events and gains the most metric. One radix-4 ACS array is
shared by the trellises, one trellis per clock. The unit reports either the
best trellis of a dwell or, in the verify grid, two increments per symbol
for the lock checks of ``pcpm_sync``. It has two parts:

* ``pcpm_srch``: dwell settings, bank copy, slot sequencer, phase
  accumulators, scores, dwell result and verify increments.
* ``pcpm_srch_acs``: trellis state of the 16 trellises, the ACS pipeline,
  the best-metric tree and the metric growth.

2. Ports
========

The ports are listed below. Every output is driven from a flop.

.. list-table::
   :header-rows: 1
   :widths: 28 6 8 58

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
     - Index pair (3 acts as 0)
   * - ``reg_search_dwell``, ``reg_fine_dwell``
     - in
     - 16, 16
     - Dwell of the coarse and fine grids in symbols, 0 acts as 1
   * - ``reg_coarse_step``, ``reg_fine_step``, ``reg_side_step``
     - in
     - 16, 16, 16
     - Grid steps in 2^−16 cycle per symbol
   * - ``sync_srch_mode``
     - in
     - 2
     - Grid of the next dwell (section 3)
   * - ``sync_srch_start``
     - in
     - 1
     - Dwell start
   * - ``sync_hyp_sel``
     - in
     - 1
     - Selected hypothesis for the fine and verify grids
   * - ``ssp_rot_valid``, ``ssp_rot_sym_id``, ``ssp_rot_blank``
     - in
     - 1, 8, 1
     - Both rotation banks of one symbol are ready, its tag and blank mark
   * - ``ssp_rot_re``, ``ssp_rot_im``
     - in
     - 1152, 1152
     - Bank ``srch_rot_bank``, entry 16l + 4a + U in ``[18e +: 18]``
   * - ``srch_rot_bank``
     - out
     - 1
     - Rotation bank shown on ``ssp_rot_*``
   * - ``srch_done``, ``srch_index``, ``srch_hyp``, ``srch_contrast``
     - out
     - 1, 4, 1, 36
     - Dwell result
   * - ``srch_inc_valid``, ``srch_peak_inc``, ``srch_res_inc``,
       ``srch_fll_inc``
     - out
     - 1, 20, 20, 20
     - Verify and frequency increments, signed
   * - ``srch_inc_blank``
     - out
     - 1
     - Blank mark of the symbol of the increments

3. Grids
========

3.1 Modes
---------

``sync_srch_mode``, ``sync_hyp_sel``, ``reg_index_pair``, the step of the
grid and its dwell are taken in the clock of ``sync_srch_start`` and held
for the dwell. The modes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 14 14 60

   * - Mode
     - Grid
     - Slots N
     - Result
   * - 0
     - Off
     - 0
     - None. Symbols are ignored
   * - 1
     - Coarse
     - 16
     - ``srch_done`` after the dwell
   * - 2
     - Fine
     - 15
     - ``srch_done`` after the dwell
   * - 3
     - Verify
     - 4
     - ``srch_inc_valid`` every symbol until the next start

3.2 Trellis offsets
-------------------

Trellis i (0 to N − 1) runs in slot i of every symbol. Its hypothesis and
its offset o_i in 2^−17 cycle per symbol are listed below, with S the step
of the grid and h the selected hypothesis.

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - Grid
     - Hypothesis
     - o_i
   * - Coarse
     - i[3]
     - (2·i[2:0] − 7)·S
   * - Fine
     - h
     - 2(i − 7)·S
   * - Verify
     - h for i = 0 to 2, the other for i = 3
     - −2S, 0, +2S, 0

The coarse offsets are odd multiples of half a step, which is why the
accumulators carry one bit below the 2^−16 cycle of the step registers.
Every o_i is taken modulo 2^17.

4. Symbol intake
================

4.1 Bank copy
-------------

The unit keeps its own copy of both rotation banks of a symbol, 4,608
flops, because the banks of ``pcpm_ssp`` change while the slots still run.
``srch_rot_bank`` rests on the first bank, which is bank 0 in the coarse
grid and bank h otherwise. In the clock of ``ssp_rot_valid`` the first bank
is copied, and ``srch_rot_bank`` then points at the other bank for exactly
one clock, in which that one is copied. ``pcpm_ssp`` must therefore keep
both banks of the symbol unchanged in those two clocks and show bank
``srch_rot_bank`` on ``ssp_rot_*`` in the same clock, without a register.

Entry e = 16l + 4a + U of bank h holds W_l(a, U), the correlation
Z(U(n−1) = a, U(n) = U) of hypothesis h rotated by −π·l/8 as in the
``pcpm_ssp`` document, section 3.2, each part 18 bits signed within
±131,071.

4.2 Acceptance
--------------

A symbol is accepted when ``ssp_rot_valid`` is high, the mode is not off,
the dwell is not complete and ``sync_srch_start`` is low. In the coarse and
fine grids the first 8 accepted symbols are the guard and the next D are
counted, D being the dwell register of the grid. The last counted symbol
completes the dwell, and later symbols are ignored until the next start.
The verify grid has no guard and never completes.

4.3 Slots
---------

An accepted symbol issues slot 0 in the next clock when the sequencer is
idle or in its last slot, and otherwise waits in a one-symbol pending
register. Slots 0 to N − 1 then follow on consecutive clocks. The slots of
the first bank come first, so with the symbol accepted in clock v and slot 0
in clock v + 1 every slot reads the copy of its own symbol. In the coarse
grid the sequencer takes symbols 16 clocks apart and absorbs a 15-clock
interval with a delay of one clock, which lasts until an interval of 17 clocks or
more. A second 15-clock interval before that overwrites a bank copy still in
use and is not allowed.

5. Trellis
==========

5.1 State
---------

Each trellis has 16 path metrics of 21 bits, 16 survivor phases of 4 bits,
a 17-bit phase accumulator A_i in 2^−17 cycle and a previous best metric.
The start of a dwell sets every path metric, previous best metric and
accumulator to zero and every survivor phase to the label of its state.

5.2 Turn and branch metrics
---------------------------

In the slot of trellis i the turn is m = (A_i[16:13] + A_i[12]) mod 16,
which is ⌊(A_i + 2^12)/2^13⌋ mod 16, and A_i is then advanced by o_i
modulo 2^17. The first symbol of a dwell therefore has m = 0. For source
state s = {l, a} with survivor phase φ_s, let t = (φ_s + m) mod 16. The
metric of branch {s, U} is taken from entry 16·t[1:0] + 4a + U of the bank
of the trellis's hypothesis as R, I, −R or −I for t[3:2] = 0, 1, 2 or 3.

5.3 Add-compare-select
----------------------

The ACS follows the ``pcpm_vit`` document, sections 3 and 4, with the k of
the previous symbol taken from bank NOT(``ssp_rot_sym_id[0]`` XOR hypothesis).
Candidates are the 21-bit modulo sums of the predecessor's metric and the
sign-extended branch metric. They are compared as a tree, a = 1 against 0
and a = 3 against 2 and then the two winners, the higher one winning only
when it is ahead. The new survivor phase is (φ_p + k·a) mod 16 with the full
k, so the turn m never enters the survivor phases.

5.4 Metric width
----------------

Branch metrics keep the 18-bit range of the main trellis and every state is
reached from every state in 3 steps, so the bound of the ``pcpm_vit``
document, section 5, holds for each trellis. The spread of the 16 path
metrics never exceeds 3(2^18 − 1) = 786,429, and the 21-bit modulo
comparison is exact.

6. Scores and dwell result
==========================

6.1 Growth
----------

The best metric M* of a trellis comes from a 4-level tree of the same
comparison, ties to the lower state. The growth is g = (M* − M*_prev) mod
2^20 read as a signed number, which lies within −2^17 to 2^17 − 1.

6.2 Scores
----------

Each counted symbol adds g, sign-extended, to the 36-bit score of its
trellis. A dwell of up to 65,535 symbols cannot overflow the score.

6.3 Result
----------

After the last slot of the last counted symbol the unit finds the largest
score in slot order, a later trellis replacing the best only when its score
is strictly larger, so ties keep the lower index. It also forms the sum T of
the N scores in 40 bits. The result is listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Output
     - Value
   * - ``srch_index``
     - i[2:0] of the best trellis in the coarse grid, i in the fine grid
   * - ``srch_hyp``
     - i[3] in the coarse grid, h in the fine grid
   * - ``srch_contrast``
     - Best score − ⌊T/16⌋, modulo 2^36

In the fine grid T holds 15 scores, so the contrast is not a mean contrast
there and only the index is meant to be used.

7. Verify increments
====================

With g_0 to g_3 the growths of the four verify trellises of one symbol,
``srch_inc_valid`` is raised once per accepted symbol with the values below,
each exact in 20 bits.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Output
     - Value
   * - ``srch_peak_inc``
     - 2g_1 − g_0 − g_2
   * - ``srch_res_inc``
     - g_1 − g_3
   * - ``srch_fll_inc``
     - g_2 − g_0, the FLL discriminator of ``pcpm_nco``

``srch_inc_blank`` is high with ``srch_inc_valid`` when the symbol whose
growths form the increments came with ``ssp_rot_blank`` high. The mark is
taken at acceptance and travels with the symbol through the pending
register, the slots and the trellis pipeline as a bit of the slot tag, so
it is never high without ``srch_inc_valid``. The growths themselves are
computed from every symbol.

8. Start and reset
==================

``sync_srch_start`` clears the trellis state, the scores, the accumulators,
the guard and dwell counts and the pending symbol, and invalidates every
result still in the pipeline, so no ``srch_done`` or ``srch_inc_valid`` of
the earlier dwell appears after it. A symbol whose ``ssp_rot_valid`` falls
in the start clock is not used. A start may come at any time, also in the
middle of a dwell. ``rst_n`` sets the mode to off and clears every control
flop. The trellis state is not reset and is written only by a start, so the
unit needs a start after reset.

9. Timing
=========

The latencies are listed below, counted from the clock in which
``ssp_rot_valid`` is high, with no symbol waiting.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Event
     - Clocks
   * - ``srch_rot_bank`` on the second bank
     - 1
   * - Slot i read of the bank copy
     - 1 + i
   * - Growth of trellis i
     - 10 + i
   * - ``srch_done`` after the last counted symbol
     - N + 13
   * - ``srch_inc_valid``
     - 14

Trellis i is written back 4 clocks after its slot and is read again one
clock before its next slot, at least 14 clocks later.

10. Assertions
==============

The bound checkers in ``pcpm_srch_chk`` assert the following:

* The spread of the path metrics written back, taken modulo 2^21 against
  state 0, never exceeds 786,429.
* The two low bits of every survivor phase written back equal the label.
* No symbol is accepted while another one waits.
* Every slot reads the bank copy of its own symbol.
* The second bank is copied in the clock after each accepted symbol.
* ``srch_done`` only in the coarse and fine grids and ``srch_inc_valid``
  only in the verify grid.
* ``srch_inc_blank`` equals the ``ssp_rot_blank`` of the symbol accepted
  in the verify grid that the increments belong to, taken in order, and
  is high only with ``srch_inc_valid``.
