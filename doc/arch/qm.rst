==========================================
pcpm_qm Eb/N0 estimator and PN bit tester
==========================================

1. Design
=========

``pcpm_qm`` measures link quality in two independent parts, one module
each:

* ``pcpm_qm_ebn0`` estimates Eb/N0 from the rotated on-time correlation
  Y_on of the decided symbols over windows of 2^K symbols.
* ``pcpm_qm_pn`` compares the decoded bits with a programmable
  pseudo-random sequence and counts bits, bit errors and losses of sync.

``pcpm_qm`` itself only connects the two. Every flop is in the datapath
reset (``rst_n``), so the soft reset clears the estimate, the PN state, the
counters and the snapshot. The register behaviour is that of the interface
specification, section 9. This chapter gives the arithmetic and the cycle
timing behind it.

2. Ports
========

The ports are listed in the table below. The register fields are the
active values of the fields named, driven by ``pcpm_reg``, and the pulses
arrive in cycle A+1 of the write that causes them.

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
   * - ``ssp_dec_valid``, ``ssp_yon_re``, ``ssp_yon_im``
     - in
     - 1, 18, 18
     - Y_on of a decided symbol, signed
   * - ``sync_state``
     - in
     - 3
     - Acquisition state
   * - ``reg_commit``
     - in
     - 1
     - Commit strobe
   * - ``reg_index_pair``
     - in
     - 2
     - INDEX, active copy (3 acts as 0)
   * - ``reg_qm_window``
     - in
     - 5
     - QM_CFG window K
   * - ``reg_qm_cfg_wr``
     - in
     - 1
     - Write to QM_CFG
   * - ``vit_sym_valid``, ``vit_sym``
     - in
     - 1, 2
     - Decoded symbol index U
   * - ``reg_bit_map``
     - in
     - 8
     - BIT_MAP, active copy
   * - ``reg_pn_len``, ``reg_pn_invert``, ``reg_pn_enable``, ``reg_pn_acq``
     - in
     - 5, 1, 1, 8
     - PN_CFG length, invert, enable and sync count
   * - ``reg_pn_taps``
     - in
     - 31
     - PN_TAPS
   * - ``reg_pn_window``, ``reg_pn_threshold``
     - in
     - 16, 16
     - PN_LOSS window and error threshold
   * - ``reg_pn_cfg_wr``
     - in
     - 1
     - Write to PN_CFG, PN_TAPS or PN_LOSS
   * - ``reg_pn_clear``, ``reg_pn_resync``
     - in
     - 1, 1
     - PN_CTRL.CLEAR and PN_CTRL.RESYNC pulses
   * - ``reg_pn_snapshot``
     - in
     - 1
     - Setup cycle of a PN_BITS_LO read
   * - ``qm_ebn0``, ``qm_ebn0_valid``, ``qm_ev_ebn0``
     - out
     - 16, 1, 1
     - Estimate in signed Q8.8 dB, VALID and the update strobe
   * - ``qm_pn_sync``, ``qm_ev_pn_sync``, ``qm_ev_pn_loss``
     - out
     - 1, 1, 1
     - PN sync, and the strobes of entering and losing sync
   * - ``qm_pn_bits_live``
     - out
     - 32
     - Low word of the live bit counter
   * - ``qm_pn_bits_snap``, ``qm_pn_errs_snap``, ``qm_pn_loss_snap``
     - out
     - 48, 48, 32
     - The PN snapshot

Every output comes from a flop.

3. Eb/N0 estimator
==================

3.1 Statistic
-------------

With the carrier loop locked, Y_on of a correctly decided symbol is the
signal amplitude on the real axis plus noise, and its imaginary part is
noise alone. The estimator forms the ratio of the squared mean of Re(Y_on)
to the mean power of Im(Y_on) over one window of N = 2^K symbols:

    rho = (sum a)^2 / (N sum b^2),   a = Re(Y_on) >> 2,   b = Im(Y_on) >> 2

where ``>>`` is the arithmetic right shift (rounding toward minus
infinity), so a and b are 16-bit signed. The ratio is a ratio of moments of
one signal, so it does not depend on the input level or the AGC gain. It
avoids the difference of two nearly equal moments that a variance of
Re(Y_on) would need at high SNR.

The estimate in dB is 10 log10(rho) plus a constant per index pair that
takes out the Es to Eb step, the noise bandwidth of the correlation and the
decision-directed bias. The reference model script ``analysis_qm.py`` (run
by ``make analysis``) derives the constants from the fixed-point detector
chain of the model with tentative decisions at depth 2, as section 3.4
reports.

3.2 Window
----------

K is QM_CFG ``[4:0]`` clamped to 8 to 16. A symbol is taken when
``ssp_dec_valid`` is high, ``ssp_dec_blank`` is low, ``sync_state`` is
TRACK, and there is no cut in that cycle. A marked symbol is therefore
left out of both moments and of the symbol count, so a window holds N
unmarked symbols and lasts longer in time when bursts are blanked. A
marked symbol is no cut. A cut is any cycle in which ``sync_state`` is not TRACK,
``reg_commit`` is high or ``reg_qm_cfg_wr`` is high. A cut discards every
symbol taken up to and including its cycle that has not been published, so
the window that it interrupts is dropped and the next symbol taken starts a
new one. Windows follow each other with no gap. The symbol count, the sums
and every stage of section 3.3 are cleared by a cut.

Because K, the index pair and the correction only change together with a
cut, each window is computed with one set of them.

3.3 Arithmetic and pipeline
---------------------------

Cycle 0 is the cycle in which the last symbol of a window is taken. The
stages are listed below. Every value is held in flops at the end of the
cycle named.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Operation
   * - 0
     - a = ``ssp_yon_re[17:2]``, b = ``ssp_yon_im[17:2]``
   * - 1
     - b^2, 31 bits unsigned (one 16 x 16 multiply)
   * - 2
     - S1 = S1 + a, 32 bits signed. Q_lo = Q_lo + b^2[23:0], 24 bits, the
       carry held for cycle 3. On the last symbol of a window both sums
       are copied out and cleared.
   * - 3
     - Q_hi = Q_hi + b^2[30:24] + carry, 23 bits. Q = {Q_hi, Q_lo} is 47
       bits unsigned.
   * - 4
     - A = \|S1\|, 32 bits unsigned (\|-2^31\| = 2^31)
   * - 5
     - e_A and e_Q, the positions of the leading one of A and Q (0 for a
       value of 0)
   * - 6
     - m_A and m_Q, the 6 bits below the leading one (A shifted left by
       31 - e_A, bits ``[30:25]``, Q by 46 - e_Q, bits ``[45:40]``)
   * - 7
     - L_A = 256 e_A + T[m_A], L_Q = 256 e_Q + T[m_Q]
   * - 8
     - R = 2 L_A - L_Q - 256 K, 16 bits signed
   * - 9
     - P = R x 12330, 32 bits signed (12330 is 10 log10(2) in Q2.12)
   * - 10
     - D = (P + 2048) >> 12, 20 bits signed
   * - 11
     - E = D + C[pair], saturated to -32768 to 32767, loaded into
       ``qm_ebn0``

T is the log2 mantissa table, T[m] = round(256 log2(1 + (m + 1/2)/64)) for
m = 0 to 63, so R is log2(rho) in units of 1/256 and D the raw estimate
in Q8.8 dB. C is the correction table of section 3.4. Both are constant
tables in ``pcpm_qm_tables.vh``, written by ``analysis_qm.py --write``.

The largest sums are \|S1\| <= 2^31 and Q <= 2^46 at K = 16, so neither
sum can wrap. R lies between -16121 and 13827.

3.4 Correction table and accuracy
---------------------------------

The correction of each index pair centres the raw error of the mean
estimate over the Eb/N0 grid that the script runs. The grid runs in 0.5 dB
steps from 2.5 dB below to 5 dB above the float model's BER 1e-3 point of
each pair (9.13, 8.00 and 5.78 dB). The table values and the results of
``make analysis`` at K = 12, four windows per point, are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 18 20 20 20

   * - Index pair
     - C (Q8.8)
     - Largest mean error
     - Largest single window, K = 12
     - Window rms error, K = 8
   * - {4/16, 5/16}
     - -1545 (-6.035 dB)
     - 0.10 dB
     - 0.27 dB
     - 0.49 dB
   * - {5/16, 6/16}
     - -1534 (-5.992 dB)
     - 0.04 dB
     - 0.13 dB
     - 0.56 dB
   * - {9/16, 10/16}
     - -1466 (-5.727 dB)
     - 0.19 dB
     - 0.44 dB
     - 0.78 dB

At the lowest grid point of each pair the float model's BER is 2.7e-2 to
2.9e-2 (100,000 bits, printed by the script), and at the highest the
chain's tentative decisions show no bit error. The BER 1e-6 point itself is
not measured, so the upper end of the specification's range is taken to
lie below the top of the grid. The mean estimate is within
the specification's 1 dB at every point. A single window is noisier, and
at K = 8 its rms error reaches 0.78 dB for {9/16, 10/16}. The window
error falls with the square root of the window length, so K of 10 or more
is advised at the low end of that pair.

The model has ideal synchronization. Phase jitter of the carrier loop moves
signal power into Im(Y_on) and lowers the estimate, and this is not in the
figures above.

3.5 Output
----------

At the end of cycle 11 ``qm_ebn0`` is loaded with E and ``qm_ebn0_valid``
is set, and ``qm_ev_ebn0`` is high for the one following cycle (cycle 12),
when the new value is also visible. A cut in any of cycles 0 to 11 drops the
window. ``qm_ebn0_valid`` is cleared at the end of every cycle in which
``sync_state`` is not TRACK, so it reads 0 in the cycle after the
controller leaves TRACK, while ``qm_ebn0`` keeps the last estimate. A
commit or a QM_CFG write drops the window in progress but leaves VALID
and the estimate as they are.

4. PN tester
============

4.1 Bits
--------

Each decoded symbol U is mapped through ``reg_bit_map[2U+1:2U]``. The
upper bit goes to the compare stage in cycle 1 after ``vit_sym_valid``
(cycle 0) and the lower bit in cycle 2. ``vit_sym_valid`` must therefore not
be high in two adjacent cycles, which ``pcpm_vit`` guarantees with one
symbol per trellis column.

4.2 Compare stage
-----------------

The compare stage holds the 31-bit history H (H[0] the most recent bit),
the state (SEARCH or SYNC), an 8-bit run count, a 5-bit fill count of the
received bits shifted in since the last return to search, and in SYNC a
16-bit window bit count and a 16-bit window error count. With len the PN_CFG length
(below 2 acts as 2), the expected bit of the bit r in the stage is

    e = XOR over i < len with PN_TAPS bit i set of H[i]

and the bit is a mismatch when r XOR INVERT differs from e. In SEARCH, H
shifts in r XOR INVERT. While the fill count is below len, the bit only
increments the fill count and the run count stays cleared, because e would
be formed from bits of H that were not received in this search. From then
on a match increments the run count and a mismatch clears it. When the run
count reaches the sync count S (PN_CFG ``[23:16]``,
0 acts as 1), the state becomes SYNC at the end of that cycle and both
window counts are cleared. The bit that completes the run is not counted.

In SYNC, H shifts in e, so the generator runs free from its own state.
Every bit is counted, and every mismatch is counted as an error. The window
bit count runs from 0 to W - 1, with W the PN_LOSS window (0 acts as 1). On
the last bit of a window, if the window's errors including that bit exceed
the PN_LOSS threshold, the state returns to SEARCH with the run count and
the fill count cleared and a loss is counted. Otherwise a new window starts.

A return to search is forced in a cycle in which ``reg_pn_cfg_wr`` or
``reg_pn_resync`` is high or ``reg_pn_enable`` is low. It sets SEARCH with a
cleared run count and fill count at the end of that cycle, and the bit in
the compare stage in that cycle is dropped: it is not counted and does not
enter H. No loss is counted. H is kept but not used: in SYNC it holds the
free-running generator's bits, which after a false sync are not the
received sequence, so every search first shifts in len received bits and
then syncs on the next S matching bits. A search therefore takes at least
len + S bits, and the tester never syncs on bits it did not receive.

The length, taps, invert, sync count, window and threshold are registered
once before the compare stage. A write to them comes with a forced return
to search in cycle A+1, so the registered values are in use from the first
bit after it.

4.3 Counters and snapshot
-------------------------

A bit in the compare stage in cycle X is counted in cycle X+1, so the upper
bit of a symbol is counted in cycle 2 and the lower bit in cycle 3. The
bit and error counters are 48 bits and the sync-loss counter 32 bits, and
each holds at all ones once it gets there. A loss found in cycle X counts
in cycle X+1, together with the last bit of its window.

``reg_pn_clear`` in cycle Y loads each live counter with the increment of
cycle Y (0 or 1). ``reg_pn_snapshot`` in cycle Y copies the three live
counters, as they are during cycle Y, into the snapshot at the end of Y.
When both come in one cycle the snapshot takes the values before the
clear. The snapshot is cleared only by the reset. ``qm_pn_bits_live`` is
bits 31 to 0 of the live bit counter.

4.4 Status and events
---------------------

``qm_pn_sync`` is the SYNC state, one cycle after the compare stage
decides it. ``qm_ev_pn_sync`` is high in cycle X+1 for an entry into SYNC
in cycle X, and ``qm_ev_pn_loss`` in cycle X+1 for a loss in cycle X. A
forced return to search raises no event.

5. Implementation
=================

The synthesis results of the unit at the slow corner (``make synth
UNIT=qm``) are listed below.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Quantity
     - Value
   * - Cells
     - 4,246
   * - Registers
     - 981
   * - Timing at 1739 ps, layout estimate
     - met

The synthesis trades spare time for area, so the figure of time to spare
at 1739 ps is not a margin. The paths that limit the unit are the 16 x 16
square of stage 1 and the 48-bit counter increments.

6. Verification
===============

The unit testbench (test rows ``unit_qm`` and ``unit_qm_rand``) computes
its expected values from a bit-serial reference of the interface
specification and of this chapter. It runs PN9, PN15, PN23 and PN31 with
and without inversion, planted errors, loss and resync, the collisions of
CLEAR, RESYNC, snapshot and configuration writes, counter saturation from
a forced value near the top, and the Eb/N0 window rules and arithmetic on
synthetic Y_on streams, twice with a fifth of the results marked by
``ssp_dec_blank`` and carrying values far off the statistic, which must
not enter the window. The bound checker ``pcpm_qm_chk`` asserts that the
counters never wrap or fall, that a snapshot equals the live counters of
its cycle, and that no output is unknown out of reset.
