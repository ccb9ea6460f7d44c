======================================
pcpm_vit trellis and traceback
======================================

1. Design
=========

``pcpm_vit`` runs the 16-state trellis of the reference paper on
reduced-complexity multi-h CPM demodulation (sections 1.1 to 2) for both
index-phase hypotheses in one pipelined add-compare-select (ACS) array. It
returns the survivor phases to ``pcpm_ssp`` four clocks after each set of
branch metrics, gives a tentative decision at depth D for the loops, resolves
the hypotheses by their metric growth and decodes the selected hypothesis by
block traceback through a one-port survivor memory. It has five parts:

* ``pcpm_vit``: index constants and restarts.
* ``pcpm_vit_acs``: radix-4 ACS, path metrics and survivor phases of both
  hypotheses.
* ``pcpm_vit_res``: best-state search, metric growth and resolver.
* ``pcpm_vit_tent``: last five decision columns and the tentative trace.
* ``pcpm_vit_tb``: survivor memory (``pcpm_ram_sp``, 256 x 32), block
  traceback and reorder buffer.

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
     - Index pair (3 acts as 0)
   * - ``reg_tb_depth``
     - in
     - 7
     - Traceback depth TB, clamped to 32..96
   * - ``reg_tent_depth``
     - in
     - 3
     - Tentative depth D, clamped to 1..4
   * - ``reg_res_window``
     - in
     - 16
     - Resolver window in symbols, 0 acts as 1
   * - ``reg_commit_acq``, ``reg_commit_trellis``
     - in
     - 1, 1
     - Commit strobes (section 8)
   * - ``sync_hyp_sel``
     - in
     - 1
     - Selected hypothesis
   * - ``ssp_bm_valid``, ``ssp_bm_hyp``, ``ssp_bm_sym_id``, ``ssp_bm``
     - in
     - 1, 1, 8, 1152
     - Branch metrics of one hypothesis
   * - ``vit_surv_phase_a``, ``vit_surv_phase_b``, ``vit_acs_done``,
       ``vit_acs_hyp``
     - out
     - 64, 64, 1, 1
     - Survivor phases and their update strobe
   * - ``vit_tent_*``
     - out
     - 1, 8, 4, 4, 1
     - Tentative decision
   * - ``vit_res_valid``, ``vit_res_winner``, ``vit_res_margin``
     - out
     - 1, 1, 24
     - Resolver result per window
   * - ``vit_metric_valid``, ``vit_metric_inc``, ``vit_metric_sym_id``
     - out
     - 1, 20, 8
     - Best-metric growth of the selected hypothesis and its symbol tag
   * - ``vit_sym_valid``, ``vit_sym``, ``vit_sym_restart``
     - out
     - 1, 2, 1
     - Decoded symbols in time order and the restart strobe

Every output is driven from a flop.

3. Trellis
==========

3.1 States and branches
-----------------------

State s = {l, a} holds the label l = s[3:2] and the previous symbol
a = U(n−1) = s[1:0]. Branch b = 4s + u with u = U(n) leads from s to the
state {(l + k·a) mod 4, u}, where k is the index numerator of symbol n−1
(h = k/16). Every destination {l', u} has exactly four predecessors, one per
a, namely {(l' − k·a) mod 4, a}. Only k mod 4 matters for the label.

3.2 Index of the previous symbol
--------------------------------

The parity of symbol n is bit 0 of its tag ``ssp_bm_sym_id``. Hypothesis A
gives symbol m the bank of its own parity and hypothesis B the other bank,
so the bank of symbol n−1 is ``~(sym_id[0] ^ hyp)``. Bank 0 has k0 and bank
1 has k1 of the index pair, listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - ``reg_index_pair``
     - k0
     - k1
     - Label steps k mod 4
   * - 0 and 3
     - 4
     - 5
     - 0, 1
   * - 1
     - 5
     - 6
     - 1, 2
   * - 2
     - 9
     - 10
     - 1, 2

3.3 Survivor phase
------------------

Each state carries a 4-bit survivor phase φ_s in units of 2π/16. After
reset and after ``reg_commit_acq`` every φ_s of both hypotheses is l, so its
two low bits equal the label and its two high bits, the decided phase, are
zero. When a state chooses predecessor p = {l_p, a}, its new phase is
(φ_p + k·a) mod 16 with the full k, which keeps the two low bits equal to
the new label.

4. Add-compare-select
=====================

4.1 Arithmetic
--------------

Path metrics are 22-bit unsigned numbers that wrap modulo 2^22, all zero
after reset and after ``reg_commit_acq``. The branch metric is sign-extended
to 22 bits. For destination d = {l', u} the candidate through a is
M(p_a) + B(4p_a + u) mod 2^22, with p_a = {(l' − k·a) mod 4, a}.

Value x is ahead of y when (x − y) mod 2^22 lies in 1 to 2^21 − 1. The
candidates are compared as a tree: a = 1 against a = 0 and a = 3 against
a = 2, then the two winners, the higher pair winning only when it is ahead.
The result is the candidate of the smallest a among the largest, the
decision is that a (2 bits) and the new metric is the winning candidate.
Section 5 shows that every comparison is correct.

4.2 Schedule
------------

A set of branch metrics enters at clock t and is registered at t + 1,
together with the path metrics and survivor phases of its hypothesis and
the numerator k of the previous symbol. The candidates are added in branch
order, routed to their destinations and registered at t + 2, the first
compare at t + 3, and the new metrics, decisions and survivor phases appear at t + 4 together
with ``vit_acs_done`` and ``vit_acs_hyp``. The two hypotheses of a symbol
pass through the same array one clock or more apart, the selected one
first. A hypothesis must not enter again before its ``vit_acs_done``, which
``pcpm_ssp`` ensures. Because the path metrics are picked at t + 1, a
hypothesis that enters in the clock of its ``vit_acs_done`` picks the
updated metrics, so the recursion closes in 4 clocks as before.

5. Metric width
===============

5.1 Bound
---------

Let R = B_max − B_min = 2^18 − 1 be the range of an 18-bit branch metric and
Δ_n the spread of the 16 true (unwrapped) path metrics after symbol n. A
label step k is odd for k = 5 and 9 and even for k = 4, 6 and 10. Let d_n
be the number of even steps in a row that end with the step into symbol n
(0 when that step is odd).

First, m steps with numerators k1 to km lead from {l, a} to
{l + k1·a + k2·u1 + ... + km·u(m−1), um} mod 4 with free symbols u1 to um.
An odd k times u covers every residue mod 4, so every state is reached
from every state in m steps when one of k2 to km is odd. When all of them
are even, only half of the labels or fewer are reached, because 4·u mod 4
is 0 and 6·u or 10·u mod 4 is 0 or 2.

Next, take any state s after symbol n and let q be the best state after
symbol n − m, with m = d_n + 2. Steps n − m + 2 to n include the last odd
step, so some path leads from q to s, and M_n(s) ≥ M_{n−m}(q) + m·B_min. No
path gains more than B_max per step, so every metric after symbol n is at
most M_{n−m}(q) + m·B_max. Hence

   Δ_n ≤ (d_n + 2)·R.

After a restart, when all metrics start equal, Δ_n ≤ n·R as well, because
one step widens the spread by at most the branch range.

While the indices of consecutive symbols of a hypothesis alternate, d_n is
0 or 1 and Δ ≤ 3R = 786429 at all times. A symbol lost before the trellis
breaks the alternation, because the next symbol keeps its own parity
(section 3.2). The step into a symbol takes the index of the symbol before
it, so the step into the lost symbol's successor takes the lost symbol's
index, which the step into its predecessor took already, and that index
is applied twice. The acquisition controller does this on purpose with
each slip of the symbol phase in SEARCH, and an overrun of the matched
filter's input buffer would do it by accident. When the lost symbol's
index is even, d reaches 2 and Δ ≤ 4R. Each further symbol lost with one
received symbol between has the same index and adds one even step to the
run.

5.2 Width
---------

Two candidates of one destination differ by at most Δ + R ≤ (d + 3)·R, and
two path metrics by at most Δ. Modulo comparison with 22 bits is exact for
differences below 2^21 = 2097152, and 8R = 2097144 lies just below it. The
compare is therefore exact while d ≤ 5, that is for a single lost symbol
and for any run of up to four lost symbols with one received symbol
between each. With 21 bits the limit was 4R, so one lost symbol after an
even step could already make a compare keep the wrong survivor. The
bound checker asserts d ≤ 5 and the spread bound of section 5.1 in every
simulation, and the top-level checker asserts that no symbol is lost
outside a slip or a commit.

The best-metric growth lies within B_min to B_max whatever the spread,
because the best state after symbol n − 1 has successors, so it fits in
−2^17 to 2^17 − 1 as before. The srch trellises keep their own 21-bit
metrics.

6. Best state and metric growth
===============================

Each updated metric set goes through a 4-level tree of the same comparison,
ties to the lower state, giving the best state and its metric M*. The growth
G = (M* − M*_prev) mod 2^22, read as a signed number, is kept for each
hypothesis, with M*_prev zero after reset and after ``reg_commit_acq``. The
growth of the selected hypothesis leaves on ``vit_metric_inc`` (20 bits,
signed) with ``vit_metric_valid``, once per symbol, and the tag of that
symbol on ``vit_metric_sym_id``.

7. Resolver
===========

The resolver pairs the growths of the two hypotheses of one symbol by their
tag. A growth waits in a holding register until the other hypothesis's
growth of the same tag arrives, and a growth that finds no partner replaces
the held one. Each pair gives d = G_B − G_A. For {9/16,10/16} (pair 2) d is
replaced by ⌊d / 4⌋, because the wrong hypothesis of that pair falls behind
about four times as fast as with the other pairs, and one switch margin in
``pcpm_sync`` then serves every pair. The result is added to a 24-bit
accumulator with saturation to −2^23 .. 2^23 − 1. The symbol count is raised
by one per pair. When the count reaches ``reg_res_window`` (0 acts as 1),
``vit_res_valid`` is raised with ``vit_res_margin`` equal to the saturated
sum including this pair and ``vit_res_winner`` = 1 when it is positive. The
accumulator and count then restart from zero. ``reg_commit_acq`` clears the
accumulator, the count and the holding register.

8. Restarts
===========

The events below restart the tentative trace and the traceback. Each one
raises ``vit_sym_restart`` for one clock, latches TB and the selected
hypothesis, and clears the reorder buffer.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event
     - Also
   * - First clock after reset
     - None
   * - ``reg_commit_acq``
     - Path metrics, survivor phases, growth and resolver restart
   * - ``reg_commit_trellis``
     - None
   * - Change of ``sync_hyp_sel``
     - None

A restart applies to every column produced after its clock. A set of
branch metrics already in the ACS when ``reg_commit_acq`` comes still
raises ``vit_acs_done`` but updates nothing and produces no column.

9. Tentative decision
=====================

The last five decision columns of the selected hypothesis are kept in
registers with their 4-bit label steps, their tags and the survivor phases
each column started from. When the best state of a new column n is known
and at least D + 1 columns have been kept since the last restart, the unit
traces D + 1 columns back from the best state, one column per clock.
Reading column m at state s gives the predecessor
{(s[3:2] − (k mod 4)·d) mod 4, d} with d the stored decision. The result is
the decision for symbol n − D:

* ``vit_tent_sym_id``: the tag of column n − D.
* ``vit_tent_pair``: {U(n−D−1), U(n−D)}, the low bits of the states at
  times n − D and n − D + 1.
* ``vit_tent_phase``: the survivor phase of the state at time n − D, the
  phase used in that branch's metric.
* ``vit_tent_hyp``: the selected hypothesis.

10. Block traceback
===================

10.1 Survivor memory
--------------------

Each column of the selected hypothesis (decision of state s in bits
``[2s +: 2]``) is written to the next address of the 256 x 32 memory one
clock after it is produced. Its label step k mod 4 is kept beside it in
flops at the same address. A write has priority over a traceback read.

10.2 Blocks
-----------

Counting columns from the last restart as c = 0, 1, 2, ..., a traceback
starts at every column e = TB + 31 + 32j. It starts from the best state of
column e and reads columns e, e − 1, ..., e − TB − 30, one per free clock,
TB + 31 reads in all. After reading column m the state at time m is known,
and its low bits are U(m − 1). The symbols U(e − TB − 31) to U(e − TB) are
kept in one 32-entry bank of the reorder buffer in time order. Block j thus
decodes the symbols of columns 32j to 32j + 31 after the restart, so the
decoded stream starts with the first symbol after the restart and no symbol
is repeated or lost while it lasts. Output starts after TB + 32 columns have
been written.

10.3 Output
-----------

The reorder buffer has two banks. A full bank gives one symbol on
``vit_sym_valid`` and ``vit_sym`` for every later column of the selected
hypothesis, from the oldest to the newest, and is then free. The decoded
stream thus runs at the symbol rate, TB to TB + 31 symbols behind the
trellis plus the traceback time. Symbols not yet sent when a restart comes
are dropped, which leaves the sent stream gap-free up to the restart.

10.4 Budget
-----------

A block uses TB + 31 reads and 32 writes over 32 symbols, at most 4 reads
and 1 write per symbol on average at TB = 96. The reads of one block finish
within 127 clocks plus one clock per write, well inside the 32 symbols to
the next block. The memory spans at most TB + 64 = 160 columns of its 256.

11. Timing
==========

The latencies are listed below, counted from the clock in which
``ssp_bm_valid`` is high.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Output
     - Clocks
   * - ``vit_acs_done``, survivor phases
     - 4
   * - Best state, ``vit_metric_valid``
     - 9
   * - ``vit_tent_valid`` at depth D
     - 11 + D
   * - ``vit_res_valid`` after the second hypothesis of a symbol
     - 12

12. Assertions
==============

The bound checkers in ``pcpm_vit_chk`` assert the following:

* The spread of each hypothesis's path metrics, taken modulo 2^22 against
  state 0, never exceeds (d + 2)·R with d the run of even label steps that
  ends with its last column, and d never exceeds 5.
* The two low bits of every survivor phase equal the label.
* Every new survivor phase equals its chosen predecessor's plus k·a modulo
  16.
* ``vit_acs_done`` four clocks after each set of branch metrics, and no
  hypothesis enters the ACS twice before its result.
* No traceback starts while one is running, no reorder bank is filled
  before it has been emptied and no column arrives before the previous one
  is written.
* No tentative trace is running when a new column arrives.
* The premises of the traceback proof, as the unit drives its traceback:
  a restart in the first clock after reset, the columns of one hypothesis
  at least 12 clocks apart, and the best state of each column 5 clocks
  after it, unless a restart in those 5 clocks cancels it.
