============
Verification
============

.. sectnum::
   :depth: 2

Approach
========

The block is verified at two levels. The hardest units (the matched
filter, and the partition unit with the trellis) and every other unit have
self-checking testbenches of their own, whose expected values come from a
behavioral reference written from the unit's chapter of the
microarchitecture document. The top-level testbench drives ``pcpm_top``
through its ports only: a lookup-table transmitter with the full L=3 3RC
pulse, a channel model, an AXI4-Stream source and sink, an APB host with a
register model written from the interface specification, and a frame
scoreboard that compares received bytes with the transmitted frames. A
NumPy reference model (``dv/model``) gives the floating-point BER
references and bit-accurate models of the units, written from the same
documents by engineers who did not read the RTL.

Bound SystemVerilog checkers run in every simulation. They hold the
AXI4-Stream and APB4 rules at the ports, and the invariants of each unit:
the path-metric spread bound, the survivor-phase rule, saturation without
wrap of every loop integrator, FIFO and elastic-buffer bounds, the early and
late history bound, input pacing and the resampler's output limit.

Every test is a row of ``dv/tests.list``, run by ``make test`` on a fixed
seed. A test passes when the simulator exits 0 and its log closes with
``N passed, 0 failed``. A row with ``random-init:MODULE`` starts that
module from a random register state.

Tests
=====

Unit tests
----------

The unit tests are listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Scope
   * - ``unit_in``, ``unit_in_w12``
     - input pacing, DC removal and freeze, AGC, blanking, level steps after
       noise and after zero input, with and without bursts, at sample widths
       16 and 12
   * - ``unit_rsmp``
     - CIC factors 1, 2, 37 and 64, the three half-band modes, Farrow steps
       at both ends, 4.0 samples per symbol at +100 and -100 ppm over 20,000
       symbols, slip, flush, reset in traffic
   * - ``unit_nco``
     - derotation, tilt ramp per index pair, frequency loads, PLL step
       response, FLL increments exact at three gain shifts with both
       enables and with a PLL increment in the same clock, hold and clear,
       outputs quiet after reset
   * - ``unit_mf``
     - noise-free CPM for each index pair, random samples bit-exact,
       16-clock symbols with 15-clock intervals, overload, decisions at
       D = 1 and 4 at the top rate, reset and commit in traffic
   * - ``unit_det``
     - partition unit and trellis: all index pairs, traceback depth 32, 64
       and 96, tentative depth 1 to 4, constant, alternating and random
       data, noise, wrong index phase, early and late rotation per index
       pair, traceback depth commits, reset in traffic
   * - ``unit_sync``
     - acquisition state walk, phase and hypothesis choice, hypothesis
       switch with a verify grid start (and a window restart in VERIFY),
       verify window means at and one LSB below each threshold, LOST
       retries and timeout, timing integrator kept or cleared on a retry,
       loops and frequency loaded on entry to LOST and TRACK, FLL enable,
       timing loop sign and saturation, lock hysteresis, first window
       after reset
   * - ``unit_fs``
     - frame sync at both bit alignments, bit errors, pattern emulation,
       every bit map, overflow at frame start, mid-frame and last byte,
       cuts by loss of lock, commit and soft reset, restart
   * - ``unit_reg``
     - every field's reset value and access, byte strobes, error responses,
       W1C, shadow and commit, commit timeout, every collision of the
       interface specification, counters and snapshots, interrupt
   * - ``unit_srch``
     - frequency search: coarse, fine and verify grids for each index pair,
       the verify and FLL increments, metric wrap, dwell restart, reset in
       mid-dwell
   * - ``*_rand``
     - the same test from a random initial state of the unit

Model cross-checks
------------------

The ``xcheck_*`` tests drive a unit with an input stream written by the
reference model and compare every output with the model's expected stream.
The streams are in ``dv/tests/cases``, whose README gives the command that
wrote each folder. The matched filter, frame output, trellis and resampler
models are transaction-level, so their cross-checks compare values and order
but not clock timing. The NCO and loop models are clock-accurate.

Top-level tests
---------------

The top-level tests are listed below. The end-to-end tests need the whole
chain to acquire and hold lock.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Scope
   * - ``top_regs``
     - register map through the ports, soft reset, measurements
   * - ``top_commit``
     - shadow and commit at a symbol boundary, at once in IDLE and soft
       reset, commit timeout with the source stopped
   * - ``top_resets``, ``top_resets_rand``
     - each reset alone in traffic, an APB access and a stream transfer in
       the first cycle after each reset, ``s_axis_tready`` low in reset,
       input pacing
   * - ``top_e2e_idx0`` to ``top_e2e_idx2``
     - cold start per index pair at 30 dB Eb/N0, 1% carrier offset, 100 ppm,
       every byte checked
   * - ``top_e2e_top_rate``, ``top_e2e_low_rate``
     - cold start at 20 clocks per symbol, and at 100 samples per symbol
       through the CIC and half-band
   * - ``top_e2e_gaps``, ``top_e2e_hold``
     - valid gaps of 200 and 1,000 clocks with catch-up, and 20,000 symbols
       at 4.0 samples per symbol and +-100 ppm
   * - ``top_e2e_impair``
     - 10% clipping, DC offset, 20 dB 50-sample impulse bursts every 5,000
       symbols
   * - ``top_e2e_noise``
     - no lock and no byte in 200,000 symbols of noise alone
   * - ``top_e2e_stall``, ``top_e2e_resets``, ``top_e2e_dropout``,
       ``top_e2e_reconfig``, ``top_e2e_trellis``, ``top_e2e_level``
     - consumer stalls, soft reset mid-frame, 500-symbol dropout, index pair
       and sync pattern commits, traceback depth commits, input level
       steps, each after lock

Acquisition trials
------------------

``make acq-trials`` runs the seeded trial sets below through the top-level
testbench (``+TEST=acq``, ``relock`` and ``acq_noise``) and judges each
against the use case 2 targets. Threshold sets run at 9.13, 8.00 and 5.78
dB Eb/N0 for the three pairs, the float model's BER 1e-3 points, with an
offset drawn uniformly within ±2% of the symbol rate, a Doppler ramp of
±1e-7 of the symbol rate per symbol, ±100 ppm on odd and even seeds, and a
random symbol timing and carrier phase. A frame counts as frame-synced data
when it matches a transmitted frame with a payload bit error rate under
1e-2. A trial stops as soon as it is decided.

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Set
     - Trials per pair
     - Pass
   * - ``cold30``
     - 40
     - 2% offset at 30 dB Eb/N0, good frames within 6,000 symbols, at
       least 38 of 40
   * - ``threshold``
     - 40
     - frame lock in TRACK within 6,000 symbols and a frame-synced frame
       after it, at least 38 of 40
   * - ``relock``
     - 40
     - a 500-symbol dropout in TRACK at a random point of the frame: loss
       flagged within 256 symbols and a frame-synced frame, sent after the
       dropout began, within 3,000 symbols of the signal's return, in every
       trial
   * - ``noise``
     - 3
     - 200,000 symbols of noise alone with the AGC running: no TRACK, no
       frame lock, no byte
   * - ``fail_first``
     - 4
     - the signal off for the first 2,400 symbols, so the first round runs
       on noise, and still framed within 6,000 symbols of the start
   * - ``wrong_hyp``
     - 2
     - the hypothesis of every coarse result inverted on its way to the
       controller, so FINE starts on the wrong one, and still framed
   * - ``edge``
     - 2
     - a 2.5% offset, past the coarse grid: no wrong frame, found or not
   * - ``depth1``, ``depth4``
     - 4
     - threshold cold starts at tentative depth 1 and 4
   * - ``low_rate``
     - 1
     - a threshold cold start at 0.5 Msym/s, 40 samples per symbol through
       CIC 5 and the half-band
   * - ``threshold_fll_on``, ``relock_fll_on``
     - 40
     - the threshold and relock sets with the FLL on at gain shift 12, run
       by ``make acq-trials ACQ_SETS=...`` and not by ``make test``

Cover points
============

The cover points below are what the tests must reach. They are planned and
not yet collected, because coverage joins the checks once every unit runs
at the top level.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Cover point
   * - ``pcpm_in``
     - pacing with a held ``tvalid``, a blanking run ending at its maximum,
       detection lockout, AGC gain at both limits, DC freeze
   * - ``pcpm_rsmp``
     - CIC factors 1, 2, 37 and 64, each half-band mode, two outputs for one
       input, a slip, a flush by commit
   * - ``pcpm_nco``
     - a frequency load with and without hold, integrator at both limits,
       each index pair's ramp
   * - ``pcpm_mf``
     - a 15-clock symbol, two samples 2 clocks apart, the elastic buffer at
       its bound, a decision at D = 1 and D = 4 latency
   * - ``pcpm_ssp``, ``pcpm_vit``
     - metric wrap, each traceback depth class, a depth commit, a
       hypothesis switch, a restart while output is suppressed
   * - ``pcpm_srch``
     - each grid mode, a dwell restarted in mid-dwell, a tie
   * - ``pcpm_sync``
     - every state transition of the acquisition controller, a hypothesis
       switch in FINE, PLL and VERIFY, each lock flag rising and falling
   * - ``pcpm_fs``
     - every frame state transition, overflow at frame start, mid-frame and
       last byte, each kind of cut, both bit alignments
   * - ``pcpm_reg``
     - commit at a boundary, in IDLE, in soft reset and by timeout, a W1C
       write racing an event, a counter at saturation, a snapshot racing an
       increment

Mutation testing
================

Thirty one-line faults are drawn across the units by
``scripts/mutants.py``, half of them on control lines, from a fixed list of
operators. These are deliberate test bugs. Each is applied to a copy of the
tree and run against the test named in its row of
``dv/mutants/mutants.tsv``. A build error or a wall-clock limit is not a
kill, and the testbench's cycle watchdog is. A survivor needs a new test or
a proof of equivalence (``equivalence-proof`` in the test column), and at
most two are waived in ``dv/mutants/waivers.txt``. A unit's rows are drawn,
and join ``make mutants``, when its own tests first pass. The share of each
unit is fixed below.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Unit
     - Share
     - Drawn
   * - pcpm_in, pcpm_rsmp, pcpm_nco, pcpm_mf, pcpm_sync, pcpm_fs, pcpm_reg
     - 3 each
     - yes
   * - pcpm_ssp
     - 3
     - yes
   * - pcpm_vit
     - 4
     - yes
   * - pcpm_qm, pcpm_cap
     - 1 each
     - not built

Twenty-eight faults are in the table. Rows M04 to M06 and M22 left it
because the lines they were drawn on were removed with the FLL and the
noncoherent search metric, and M29 to M32 were drawn to make up the shares
of ``pcpm_nco`` and ``pcpm_ssp``. M02 and M07 are waived and M13 is listed
as a known issue. All three change a reset value with no effect at the
unit's ports, but neither a kill nor a completed proof was found for them.
The equivalence proof of the runner is Yosys's equivalence cells with
simple and inductive steps, which is sound but does not close when the
mutated state differs from the original for a while. ``pcpm_srch`` has no
share of the thirty yet.

Not run yet
===========

The following checks of the requirements are not run by any target yet:
line and branch coverage and the cover points, formal proofs, the Eb/N0
estimate, place and route, and gate-level simulation of the netlist. The
floating-point acquisition analysis of the model (``make analysis``) has no
clock error and no averaged frequency at TRACK, so it no longer describes
the design. The NCO cross-check streams carry no FLL increments.

Known issues
============

Failing tests and unmet checks are listed in ``dv/known_issues.txt`` with a
reason each. They are reported by ``make test`` and ``make mutants`` but do
not fail them. Further weaknesses found by reasoning are listed below.

* ``make ber-hw`` runs one seed. On seed 2, frames 6 to 10 after frame
  lock carry 8 to 13 wrong bytes each and pair {4/16,5/16} reads 1.49e-3
  at its float point + 0.4 dB, so the link is not settled when frame lock
  is declared. Counting from 3,000 symbols after lock passes on that seed.
* The matched filter always sends hypothesis A's beats first, so when B is
  selected its tentative decision comes 4 clocks later than the trellis
  chapter's "selected hypothesis first" rule intends. The two chapters
  disagree on this point.
* A cut of an open frame acts at once while the byte packer runs 64 bits
  behind, so up to 8 bytes of a frame that has fully arrived are lost to a
  cut.
* The AGC needs over 4,000 symbols to settle from a -20 dB step at the
  default decay shift.
* The matched filter keeps the on-time correlations of 16 symbols (18.4
  kbit of flops) to avoid recomputing the decided one.
* The testbench's own stand-in checks (a behavioral top and transmitter
  self-checks) are kept out of the tree.
* The acquisition PLL can settle a few hundredths of a percent of the
  symbol rate off the carrier at the threshold Eb/N0, where the trellis
  absorbs the slips in survivor-phase steps and the phase detector sees no
  mean error. The averaged frequency loaded at TRACK removes most of these,
  but some threshold starts still lock with frames above a 1e-2 bit error
  rate for the first thousand symbols or more.
* At the threshold Eb/N0 the coarse search of pair {4/16,5/16} can pick a
  wrong cell at offsets above 1.5% of the symbol rate, so such starts lean
  on the retry.
* The timing loop runs in FINE on the hypothesis of the coarse search. On
  the wrong hypothesis it walks its integrator by over ten times the 100
  ppm value until the resolver switches, and PLL must pull it back.
* The symbol phase is not searched again after FINE, which the review of
  the acquisition redesign proposed for the drift at 100 ppm.
* The verify thresholds are fixed numbers of branch-metric LSBs. The AGC
  levels the wideband input, so at high sample ratios the statistics shrink
  with the share of noise in that level and verify fails at the threshold
  Eb/N0 (the 0.5 Msym/s trial).
