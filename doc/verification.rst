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
late history bound, input pacing and the resampler's output limit. At the
top level every symbol that the resampler frames must reach the trellis,
except next to a slip of the acquisition controller, which breaks a symbol
on purpose, and next to a commit, which flushes the resampler. The
premises of the traceback memory proof are asserted as well, so a run that
breaks one fails.

Every test is a row of ``dv/tests.list``, run by ``make test`` on a fixed
seed. The runner passes that seed to the top-level testbench as ``+SEED``
unless the row sets its own, and the testbench draws every random value
from generators seeded by it, so the simulator and Verilator see the same
stimulus. A test passes when the simulator exits 0 and its log closes with
``N passed, 0 failed``. A row with ``random-init:MODULE`` starts that
module from a random register state. The runner starts the rows it expects
to take longest first, by the times it saved in ``build/test/times.txt`` on
its last run, else by their wall-clock limits, and the acquisition trials
do the same from their own build folder. Both run each simulation pinned
to a core of its own, where the simulator starts a single thread. The
simulator keeps the compiled image of a unit testbench and option set in
``build/sim-cache`` and checks it against the text of every source before
it uses it. It keeps none of the top-level testbench, which is built anew
for every run in about 0.7 CPU-seconds.

``make ci`` runs its targets in turn and writes one line per target, and
one per part of ``make test``, with its wall time and the CPU time of all
its processes to ``build/ci_times.txt`` (``scripts/timed.py``), which it
prints at the end. ``make ber-impair`` takes its clean runs from the
identical runs of ``make ber-hw`` at the float point when their command
and sources match, and simulates them itself otherwise.

Every testbench, at unit and top level and in the model cross-checks, has a
cycle watchdog of its own. It ends a stalled run as a failure at a clock
count at least four times the test's normal length (the unit and
cross-check logs print that length before their closing line), so a stall
never runs into the wall-clock limit of its row.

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
   * - ``unit_in``, ``unit_in_w14``, ``unit_in_w12``
     - input pacing, DC removal and freeze, AGC, blanking, level steps after
       noise and after zero input, with and without bursts, AGC settling
       after a -20 dB step with the reset settings, and clipped runs
       (run lengths N − 1 and N on both rails at each rail code, 0x7FF0
       and the 14-bit top code, I or Q alone starting no run, one code
       short of full scale, either rail continuing a run, gaps of H and
       H + 1, N of 0, 1 and 255, both enables, both rails and one rail
       held with no run after the lockout, DC estimate and gain held), at
       sample widths 16, 14 and 12. The testbench's reference is written from the
       input chapter
   * - ``unit_rsmp``
     - CIC factors 1, 2, 37 and 64, the three half-band modes, Farrow steps
       at both ends, 4.0 samples per symbol at +100 and -100 ppm over 20,000
       symbols, slip, flush, reset in traffic, and the blank flag of every
       output against the span rules for R of 1, 2, 3, 5, 37 and 64 in
       each half-band mode with blanked runs of 1 to 64 samples
   * - ``unit_nco``
     - derotation, tilt ramp per index pair, frequency loads, PLL step
       response, FLL increments exact at three gain shifts with both
       enables and with a PLL increment in the same clock, hold and clear,
       outputs quiet after reset
   * - ``unit_mf``
     - noise-free CPM for each index pair, random samples bit-exact,
       16-clock symbols with 15-clock intervals, overload, decisions at
       D = 1 and 4 at the top rate and with 14 samples queued in the
       input buffer, hypothesis B selected at D = 4 with the result
       latency, a waiting and a dropped request, selection changes in
       traffic, reset and commit in traffic, requests in and around the
       commit clock, commits inside bursts with the tags that follow, and
       the symbol and decided-pair blank marks with blanked runs of 1 to 12
       samples, also at overload
   * - ``unit_det``
     - partition unit and trellis: all index pairs, traceback depth 32, 64
       and 96, tentative depth 1 to 4, constant, alternating and random
       data, noise, wrong index phase, early and late rotation per index
       pair, traceback depth commits, reset in traffic
   * - ``unit_sync``
     - acquisition state walk, phase and hypothesis choice, hypothesis
       switch with a verify grid start (and a window restart in VERIFY),
       verify window means at and one LSB below each threshold, the
       verify tail at its boundary and across a window restart, LOST
       retries and timeout, timing integrator kept or cleared on a retry,
       restart by ACQ_RESTART and by commit in PLL and in TRACK,
       loops and frequency loaded on entry to LOST and TRACK, FLL enable,
       timing step (both steps, their lengths and loads, the measured end
       of the second step, two per round, the end on a frame lock, the
       enable), timing loop sign and saturation, lock hysteresis,
       first window
       after reset, a dropout of marked symbols that moves no loop and
       drops no lock, and the mean of the timing integrator in the loop
       history
   * - ``unit_fs``
     - frame sync at both bit alignments, bit errors, pattern emulation,
       the search length of the timing step (symbols of TRACK only) with
       and without a STEP hold and its flag kept low by frames, every bit
       map, overflow at frame start, mid-frame and last byte,
       cuts by loss of lock, commit and soft reset, restart, each cut right
       after a frame's last bit at a 64-bit pattern, frames held back on
       constant and alternating payloads until the delivery release, a
       payload a quarter varying and one bit less, fill 0x40 (period four
       without a step) held and fill 0x1B released, a payload an eighth
       stepping and four bits less, a payload that turns
       periodic after the release and is delivered, a cold start on a
       periodic payload released when it varies, a dropout that withdraws
       the release, the shortest frame that the registers accept and one
       with no payload span, the frames-held flag, a lock without checks
       taken on a copy of the pattern that returns to SEARCH on its first
       miss and delivers nothing until a check confirms an alignment, a
       dropout with a two-symbol drift that returns to SEARCH on its first
       miss and delivers nothing misframed, a sync found while the
       acquisition searches followed by a one-symbol slip, and a sync early
       in PLL followed by a one-symbol slip, which frame search skips
   * - ``unit_reg``
     - every field's reset value and access, byte strobes, error responses,
       the frame length rule in both orders of writes and with byte
       strobes, W1C, shadow and commit, commit timeout, every collision of
       the interface specification, counters and snapshots, interrupt
   * - ``unit_srch``
     - frequency search: coarse, fine and verify grids for each index pair,
       the verify and FLL increments, metric wrap, dwell restart, reset in
       mid-dwell
   * - ``unit_cap``
     - capture memory against a cycle model: every tap with every trigger,
       post-trigger counts 0, 1, 4,095, 4,096 and above, wrap, readback of
       all 4,096 words, STOP, every collision of the interface
       specification, strobes 2 clocks apart, reads in the first cycle of
       DONE, reset in mid-capture with a read in the first cycle after it
   * - ``unit_qm``
     - every PN length from 2 to 31 on a maximal-length tap set, PN9,
       PN15, PN23 and PN31, inverted data and every bit map, planted
       errors, loss and resync, RESYNC, CLEAR, snapshot and configuration
       writes in every cycle of a symbol, CLEAR and RESYNC after a false
       sync on random bits at a sync count of 0, forced counter saturation, Eb/N0
       window rules and arithmetic on synthetic Y_on, with and without
       marked results that the window must skip, reset in traffic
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
   * - ``top_e2e_idx0_w14``, ``top_e2e_idx0_w12``
     - the cold start of ``top_e2e_idx0`` at sample widths 14 and 12
   * - ``top_bound_frame_longest``, ``top_bound_frame_default``
     - cold start at 30 dB, 1% offset and 100 ppm on random frames, with
       the symbol timing, carrier phase, index phase and payload start
       drawn from the seed and the first sync pattern sent at the enable,
       with FRAME_LEN written as 0xFFFF (65,528 bits) and at its reset
       value. Frame LOCK with TRACK, polled every 40 clocks, must come
       within the bound of the interface specification (section Data
       patterns) for the frame, pattern and traceback depth in use (101,350
       and 4,594 symbols), the frame accepted then must come out right
       within F/2 + 1,000 symbols, and every delivered frame must equal the
       start of a sent frame
   * - ``accept_cold_fill_bound_idx0``, ``accept_cold_fill_bound_idx1``,
       ``accept_cold_fill_bound_idx2``
     - the test of ``top_bound_frame_default`` on the fill sequence (+1,
       +3, -1, -3), every payload byte 0xB4, at zero carrier offset and
       100 ppm under the reset registers, one row per index pair. Frame
       LOCK with TRACK must come within 4,594 symbols of the enable, the
       frame accepted then must come out right, and every delivered frame
       must be framed and right (interface specification, section Data
       patterns, where acquisition on this fill is specified). The option
       ``+DC_OFF`` clears IN_DC ``[8]`` after the setup, which judges the
       acquisition apart from the DC estimate and is not used in the rows
   * - ``accept_random_no_step_idx0``, ``accept_random_no_step_idx1_low``,
       ``accept_random_no_step_idx2_low``
     - the test of ``top_bound_frame_default`` on random frames, at 30 dB
       on pair {4/16,5/16} and at the float model's 1e-3 point on the
       other two. No timing step may be taken (interface specification,
       section Timing step), and TRACK with frame LOCK or FLYWHEEL must
       hold for 4,000 symbols after the frame LOCK. At the 1e-3 point
       (``+BIT_ERRORS_OK``) delivered frames may carry bit errors, and only
       their framing is checked
   * - ``accept_unframed_one_step``, ``accept_unframed_step_off``
     - random frames at 30 dB on pair {4/16,5/16} under a sync pattern
       that the receiver is not given (SYNC_PAT_LO inverted), a link
       without sync patterns, for 6,000 symbols. With TIM_INFO ``[12]`` at
       reset exactly one timing step must be taken (the second is
       skipped), and with it cleared none, and in both TRACK must be
       reached and held from symbol 3,500 on
       patterns, where acquisition on this fill is specified)
   * - ``accept_cold_fill_bound_idx0_n1p9`` to
       ``accept_cold_fill_bound_idx2_p1p9``
     - the same cold start on the fill at carrier offsets of -1.9%, -Rs/64,
       +0.7%, +Rs/64 and +1.9% of the symbol rate, five rows per index
       pair (suffixes ``n1p9``, ``n1p56``, ``p0p7``, ``p1p56`` and
       ``p1p9``). After the first right frame, eight more frame periods
       follow (``+HOLD_FRAMES=8``), in which every poll must read frame
       LOCK with TRACK and seven more right frames must come out
   * - ``accept_cold_fill_alias_idx1_n0p61_seed5``,
       ``accept_cold_fill_alias_idx1_n0p61_seed8``,
       ``accept_cold_fill_alias_idx1_n0p67_clean_seed5``,
       ``accept_cold_fill_alias_idx1_n1p31_clean_seed5``,
       ``accept_cold_fill_alias_short_idx1_seed8``
     - the cold start on the fill of ``accept_cold`` on pair {5/16,6/16},
       with the start drawn from the seed, at offsets (−0.61% at 30 dB,
       −0.67% and −1.31% without noise) and seeds at which the carrier
       locks Rs/64 off the channel, where the fill decodes as 0xE4 and
       each sync pattern with 2 bit errors. The last row uses a frame of
       184 bits (``+FRAME_LEN_REG=B8``), too short for the alias mark. No
       frame may be wrongly framed or carry a wrong byte in 20,000
       symbols
   * - ``accept_cold_fill_bound_alias_idx1_seed5``
     - the test of ``accept_cold_fill_bound_idx1`` at −0.61% of Rs on
       seed 5, whose first TRACK locks at that alias, with eight frame
       periods held after the first right frame
   * - ``top_bound_dc_offset_idx0``, ``top_bound_dc_offset_idx1``,
       ``top_bound_dc_offset_idx2``
     - the test of ``top_bound_frame_default`` on random frames at zero
       carrier offset with a converter offset of +800 LSB on I and -800
       LSB on Q (16-bit scale, ``+DC_I`` and ``+DC_Q``), one row per index
       pair, with the eight frame periods held as above
   * - ``top_bound_hold_idx0``, ``top_bound_hold_idx2``
     - the test of ``top_bound_frame_default`` on random frames with pairs
       {4/16,5/16} and {9/16,10/16}, then 60 frame periods (30,720
       symbols) held as above with TIM_INFO at its reset value, so that
       a lock that has found its sync pattern must never be stepped
       (interface specification, section Timing step)
   * - ``top_ber_idx0``, ``top_ber_idx0_w14``, ``top_ber_idx0_w12``
     - pair {4/16,5/16} at the float model's 1e-3 point plus 0.4 dB, BER at
       most 1e-3 over 200,000 bits, at sample widths 16, 14 and 12
   * - ``top_w12_ber_idx1``
     - pair {5/16,6/16} at the float model's 1e-3 point plus 0.4 dB
       (8.27 dB), −1% offset and +100 ppm, BER at most 1e-3 over 200,000
       bits at 12-bit samples
   * - ``top_e2e_top_rate``, ``top_e2e_low_rate``
     - cold start at 20 clocks per symbol, and at 100 samples per symbol
       through the CIC and half-band
   * - ``top_ratio288_idx0``, ``top_ratio288_idx1``, ``top_ratio288_idx2``,
       ``top_ratio160_idx2``, ``top_ratio288_30db_idx0``
     - cold starts at 288 and 160 input samples per symbol, one sample per
       4 clocks, through the CIC (36 and 20) and the half-band, at +1% of
       Rs and +100 ppm, at 9.54, 8.27 and 6.25 dB for the three pairs and
       at 30 dB (``+TEST=ratio``). RATE, FARROW_STEP, IN_DC and the four
       loop shift registers must read the values of the rate plan. Frame LOCK with TRACK and a
       frame-synced frame must come within 6,000 symbols, no delivered
       frame may fail the frame-synced rule of the acquisition trials, and
       at 30 dB every byte must be right
   * - ``top_in_dc_off_track``, ``top_in_dc_on_track``,
       ``top_in_dc_off_pll``, ``top_in_dc_off_verify``,
       ``top_in_dc_on_verify``
     - IN_DC written at 30 dB with no converter offset, DC removal turned
       off at the first read of TRACK, PLL or VERIFY and, in the ``on``
       rows, back on 500 symbols later in TRACK or at the first read of
       VERIFY (``+TEST=in_dc_write``). No assertion may fire, frame LOCK
       with TRACK must come within 6,000 symbols, and TRACK (from a write
       in TRACK) and frame LOCK must hold for 2,000 symbols after the last
       write with every byte right
   * - ``top_relock_early_s1``, ``top_relock_early_s2``,
       ``top_relock_early_s3``, ``top_relock_early_s4``,
       ``top_relock_early_s48``
     - draws of the ``relock_early`` acquisition trial set: a 500-symbol
       dropout 185 to 426 symbols after TRACK is first read at the ports
       (``+DROP_AFTER_TRACK``), judged as the ``relock`` set
   * - ``top_e2e_d1``, ``top_e2e_d4``, ``top_e2e_d4_hyp_b``
     - the top rate at tentative depths 1 and 4, and at depth 4 with
       hypothesis B selected at the end (``+HYP=1``)
   * - ``top_e2e_gaps``, ``top_e2e_hold``
     - valid gaps of 200 and 1,000 clocks with catch-up, and 20,000 symbols
       at 4.0 samples per symbol and +-100 ppm
   * - ``top_limits_plus``, ``top_limits_minus``, ``top_limits_idx2``
     - the input at its limits: the top rate at exactly 4.0 samples per
       symbol with valid gaps of 200 and 1,000 clocks from the first sample
       on, at +100 ppm with a +2% offset, at -100 ppm with -2%, and pair
       {9/16,10/16} at -100 ppm with +2%. Ten good frames, no matched-filter
       overrun and no symbol lost before the trellis (``pcpm_top_symbol_chk``)
   * - ``top_e2e_impair``
     - 10% clipping at the converter's top code, DC offset ahead of the
       clip, 20 dB 50-sample impulse bursts every 5,000 symbols
   * - ``top_e2e_noise``
     - no lock and no byte in 200,000 symbols of noise alone
   * - ``top_e2e_stall``, ``top_e2e_resets``, ``top_e2e_dropout``,
       ``top_e2e_reconfig``, ``top_e2e_trellis``, ``top_e2e_level``
     - consumer stalls and a commit right after a frame's last bit, soft
       reset mid-frame, 500-symbol dropout, index pair and sync pattern
       commits, traceback depth commits, input level steps with the AGC
       gain within 10% of its settled value 3,000 symbols after the -20 dB
       step, each after lock
   * - ``top_relock_early_s5``, ``top_relock_early_s14``,
       ``top_relock_early_s27``, ``top_relock_early_s35``
     - draws of the ``relock_early`` acquisition trial set: a 500-symbol
       dropout 185 to 426 symbols after TRACK is first read at the ports
       (``+DROP_AFTER_TRACK``), judged as the ``relock`` set
   * - ``top_relock_early_idx1_s4``, ``top_relock_early_idx1_s15``,
       ``top_relock_early_idx1_s16``
     - draws of the ``relock_early`` acquisition trial set on pair
       {5/16,6/16} at its float 1e-3 Eb/N0 (8.00 dB), judged as the
       ``relock`` set
   * - ``top_relock30_idx1_s17``, ``top_relock30_idx2_s18``,
       ``top_relock30_idx2_s19``, ``top_relock30_idx2_s30``,
       ``top_relock30_w12_idx0_s11``
     - draws of the ``relock30`` and ``relock30_w12`` acquisition trial
       sets: a 500-symbol dropout at 30 dB Eb/N0 set after TRACK is first
       read at the ports, judged as the ``relock`` set, the last row on
       12-bit samples
   * - ``top_relock30_idx2_report_s1``, ``top_relock30_idx2_report_s4``,
       ``top_relock30_idx2_report_late``
     - pair {9/16,10/16} at 30 dB, −1.62% of Rs and +73 ppm, with the
       dropout 1,139 symbols after TRACK is first read on seeds 1 and 4,
       and 2,833 symbols after it on seed 1, judged as the ``relock`` set
   * - ``top_relock_30db_pair2_w12``
     - ``top_relock30_idx2_report_s4`` on 12-bit samples
   * - ``top_relock_very_early_s28``, ``top_relock_very_early_s37``,
       ``top_relock_very_early_s42``, ``top_relock_very_early_s46``,
       ``top_relock_very_early_p1_s41``, ``top_relock_very_early_p2_s44``
     - draws of the ``relock_very_early`` set, a 500-symbol dropout 0 to
       185 symbols after TRACK is first read, each pair at its float 1e-3
       point
   * - ``top_relock_30db_young_pair0``, ``top_relock_30db_young_pair2``
     - the same at 30 dB for young locks, dropouts 655 and 853 symbols
       after TRACK is first read
   * - ``top_qm_pn9``, ``top_qm_pn15``, ``top_qm_pn23``, ``top_qm_pn31``
     - unframed PN stream of each length at 30 dB: PN sync and its
       interrupt, bits counted against the symbols sent, no error and no
       loss
   * - ``top_qm_pn_invert``
     - inverted PN15 with and without PN_CFG invert, a PN_CFG write and
       RESYNC returning to search without a loss, no count in search,
       ENABLE cleared
   * - ``top_qm_pn_loss``
     - a one-bit slip and a 500-symbol dropout: sync-loss count, PN_LOSS,
       resync and an error-free count after it
   * - ``top_qm_pn_threshold``
     - bits sent inverted on an error-free link: a window with exactly the
       PN_LOSS threshold of errors keeps sync, one with one more loses it,
       and every inverted bit is counted once
   * - ``top_qm_pn_resync_count0``, ``top_qm_pn_resync_count1``,
       ``top_qm_pn_resync_count2``, ``top_qm_pn_resync_count4_seed18``
     - PN15 on the reset taps at 30 dB, with the symbol timing, carrier
       phase, index phase and PN start drawn from the seed, the tester
       enabled before ENABLE with a sync count of 0, 1, 2 and 4 (the last
       on testbench seed 18). 500 symbols into TRACK, CLEAR and RESYNC are
       written together, and in the next 1,000 symbols the tester must
       count no error and no sync loss, count the bits sent to within 64
       and be in sync at the end
   * - ``top_pn_hold_idx0``, ``top_pn_hold_idx1``, ``top_pn_hold_idx2``
     - unframed PN23 at 30 dB, 1% offset and 100 ppm, one row per index
       pair, with the symbol timing, carrier phase, index phase and PN
       start drawn from the seed, and TIM_INFO ``[12]`` cleared by a
       read-modify-write before ENABLE, as a link without sync patterns
       does to keep its lock. After PN sync, 2,000 symbols and a RESYNC,
       30,000 symbols follow in which every STATUS poll (each 40 clocks)
       must read TRACK, IRQ_STATUS.LOCK and LOST must stay clear, CNT_LOSS
       must not move, and the PN tester must count every bit with no error
       and no loss of sync (interface specification, section Timing step)
   * - ``top_qm_pn_ber_idx0`` to ``top_qm_pn_ber_idx2``
     - at the float model's BER 1e-3 point of each index pair, the tester's
       error count equals the testbench's own count on the same bits
       (section 2.4)
   * - ``top_qm_ebn0``, ``top_qm_ebn0_level``, ``top_qm_ebn0_k8``,
       ``top_qm_ebn0_k16``
     - one Eb/N0 point each, at the reset window, at a quarter of the
       input level, and with windows of 2^8 and 2^16 symbols, each window
       within 1 dB, or 2.5 dB for the 2^8 window (interface specification,
       section Eb/N0 estimate). The first
       also checks that a QM_CFG write and a commit cut the running
       window and that a write with no strobe does not, and the VALID
       rules of a restart and a soft reset
   * - ``top_cap_post``
     - SYMBOLS tap with post-trigger counts 4,096, 0, 1 and 4,095, wrap,
       CAP_STATUS oldest address, the 4,096 words read back in order from
       the oldest
   * - ``top_cap_trig_soft``, ``top_cap_trig_lock``,
       ``top_cap_trig_loss``, ``top_cap_trig_frame``,
       ``top_cap_trig_impulse``
     - every tap (0 to 6) with one trigger, 2,048 post-trigger words
   * - ``top_cap_rsmp``, ``top_cap_rsmp_idx2``
     - RSMP and DEROT taps with acquisition off, 4,096 words each against
       the resampler chapter's Farrow and the NCO chapter's tilt rotation
       applied to the sent samples, at 5 samples per symbol for
       {4/16, 5/16} and 6.5 for {9/16, 10/16}
   * - ``top_cap_reads``
     - CAP_DATA refused in ARMED, TRIGGERED, the soft reset and cycle A+1
       of an ARM write, two wait states when stopped, the ARM, TRIGGER and
       STOP collisions, chip and soft reset in mid-capture with an access
       in the first cycle after each

Quality monitor and capture at the top level
--------------------------------------------

For the PN tests the testbench's PN source replaces the frame generator,
so the transmitter sends the PN sequence alone, mapped by its own dibit map.
The source uses the tester's recurrence, so one length and tap word
program both.

The error count at BER 1e-3 cannot be read from the tester's bits
directly, because the output stream carries only framed bytes. The test
therefore sends PN9 with a frame length of 4,088 bits, eight periods, and
gives the frame synchronizer the first 32 bits of the sequence as its
pattern. Every frame then carries the same known bits, and the whole
decided stream reaches the output once the frame synchronizer is locked.
The testbench marks each output bit that differs from the frame content.
Every 1,500 clocks it reads PN_BITS_LO, which takes the snapshot, together
with the number of output bits received before that setup cycle. The
tester's bit of a snapshot lies within the packer and FIFO delay of that
output position, so the test keeps the first and the last snapshot whose
output bits from 64 before to 320 after hold no error. Between those two
snapshots the tester's error count must equal the testbench's count
exactly. The test also requires no frame loss, loss of lock, PN loss or
truncated frame, and that the tester's bit count and the output bit count
drift apart by no more than 64 bits over the run.

The Eb/N0 test acquires at 15 dB with a carrier offset of 1% of the symbol
rate and a 100 ppm clock error, then steps the channel to the point. The
window running across the step is discarded, and the following estimates
are compared with the channel's own Eb/N0. ``make ebn0`` runs this test
once per point, from the float model's BER 1e-2 edge to its 1e-6 edge in
0.5 dB steps, with two estimates of the reset window (2^12 symbols) per
point. The edges are read from ``dv/model/ebn0_range.txt``, which
``make ebn0-range`` writes. The 1e-2 edge is interpolated between measured
points and the 1e-6 edge is extrapolated from a fit to points down to
about 1e-5, because a direct count at 1e-6 is out of reach.

The results of ``make ebn0`` on seed 1 are listed below. Every point of
every index pair is within 1 dB of the channel, and the worst error of a
pair is the largest of its two estimates at any point.

.. list-table::
   :header-rows: 1
   :widths: 22 26 14 38

   * - Index pair
     - Span swept (dB)
     - Points
     - Worst error (dB)
   * - {4/16, 5/16}
     - 7.43 to 12.15
     - 11
     - -0.56 at 11.93
   * - {5/16, 6/16}
     - 6.31 to 10.81
     - 10
     - -0.33 at 10.31
   * - {9/16, 10/16}
     - 4.15 to 9.33
     - 12
     - -0.56 at 4.15

A second run with ``--seed 2`` of ``scripts/ebn0_sweep.py`` also kept
every point within 1 dB, with a worst error of -0.73 dB for
{4/16, 5/16} at 7.43 dB.

At the BER 1e-3 points of ``top_qm_pn_ber_idx0`` to ``top_qm_pn_ber_idx2``
the tester and the testbench counted 106, 179 and 109 errors on about
100,000 bits on seed 1, equal in each case.

The capture tests turn AGC and DC removal off, so the INPUT tap must carry
the sent samples unchanged. Its words are compared exactly with the
samples taken at the input port, and blanked words must read zero. SYMBOLS
words must carry consecutive counts, and their symbol indices must equal
the sent symbols at one offset. Their state fields must change at the
trigger word for the lock, loss and frame-lock triggers, and the symbol of
that word must have been sent at most 200 symbols before the event seen on
``irq``. The trigger word of the INPUT tap must be a sample taken within 64 clocks before the event
seen on ``irq``, and for the impulse trigger a blanked sample inside the
burst. With acquisition off the timing loop is cleared, so the Farrow step
is FARROW_STEP alone, and the NCO turns each sample by the tilt ramp of
the index pair alone. ``top_cap_rsmp`` therefore compares RSMP words
exactly with the Farrow control and Catmull-Rom kernel of the resampler
chapter, and DEROT words with the phase accumulator, quarter-wave table
and rotation of the NCO chapter, both written out in the testbench and
applied to the sent samples. On a running link the taps are checked for
plausibility only. RSMP and DEROT words must keep a steady magnitude and phase steps below the largest CPM
step of a quarter symbol, Y_on must lie near the positive real axis,
the loop errors must scatter around zero, and NCO_FREQ words must be
within 5% of the channel's carrier offset.

The top-level tests of periodic payloads, commits in traffic, pattern
emulation and the interface rules are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Scope
   * - ``top_e2e_fill``, ``top_e2e_alt``, ``top_e2e_zero``,
       ``top_e2e_alt_symbols``
     - cold start on fill (+1, +3, -1, -3) at zero offset, alternating bits
       and alternating symbols (+1, -1) at an offset of Rs/64, and constant
       data. No frame may be delivered wrongly framed or with a wrong byte.
   * - ``top_e2e_low_rate_fill``, ``top_e2e_low_rate_fill_offset``
     - cold start on fill (+1, +3, -1, -3) at 0.5 Msym/s, at zero offset
       and at 0.4% of Rs, where the DC estimate has the fewest symbols to
       learn the payload's carrier line. Every frame must arrive right.
   * - ``accept_commit_rate``
     - commits in TRACK of the CIC factor (1 to 3), the half-band mode
       (bypass to decimate by 2), the Farrow step alone (1.25 to 1.5) and a
       rate change in mid-frame, each with the transmitter's own change.
       Each is timed from the COMMIT write to frame LOCK (6,000 symbols
       allowed), and every frame sent after the change must arrive right.
   * - ``accept_commit_index``, ``accept_commit_bit_map``,
       ``accept_commit_sync``
     - the same for index pair commits (0 to 2 to 1), bit map commits
       (0x1B, 0x4E) and sync pattern commits (24 and 48 bits)
   * - ``accept_patterns``, ``accept_patterns_dc``, ``accept_patterns_line``,
       ``accept_patterns_slow``
     - lock on PN data, then 20,000 symbols each of constant, alternating
       bit, alternating symbol and fill payload at offsets of 1%, zero and
       Rs/64 with the clock error at 100 ppm, and at 1% with -100 ppm. No
       loss of lock, every byte right and STATUS.FRM_HELD clear at every
       poll. Each payload must deliver 38 or more right frames of the 39
       frame periods, and no frame may go missing: the count of frames
       built and not yet delivered, sampled as each frame is built, must
       keep the value it had at the first pattern frame.
   * - ``accept_patterns_ramp``, ``accept_patterns_ramp_down``
     - as ``accept_patterns`` at an offset of Rs/64 with a Doppler ramp of
       +1e-7 and -1e-7 Rs per symbol per symbol
   * - ``accept_cold_fill``, ``accept_cold_alt``, ``accept_cold_zero``,
       ``accept_cold_alt_symbols``, ``accept_cold_alt_symbols_idx1``,
       ``accept_cold_alt_symbols_idx2``, ``accept_cold_fill40_idx2``,
       ``accept_cold_fill_word``, ``accept_cold_word5108_idx2``,
       ``accept_cold_word1442_idx2``, ``accept_cold_fill02_idx0_seed2``
     - 20,000 symbols from a cold start on the payloads of the
       ``top_e2e`` rows above, and on alternating symbols with pairs
       {5/16,6/16} at -Rs/64 and {9/16,10/16} at Rs/64, lock not required.
       ``accept_cold_fill40_idx2`` runs the same on the byte 0x40 (symbols
       -1, -3, -3, -3), a period-four payload without a step and with one
       of the weakest timing detector slopes of pair {9/16,10/16} in the
       model, which the payload judgement must hold back.
       ``accept_cold_fill_word`` runs alternating symbols (0x99) with one
       0x6969 word at the midpoint of every frame at Rs/64, a payload of
       16 varying bits per frame that the payload judgement must hold back.
       ``accept_cold_word5108_idx2`` and ``accept_cold_word1442_idx2``
       repeat the 16-bit word 0x5108 (symbols -1, -1, -3, -1, -3, -3, +1,
       -3) under both alignments to the index phase with pair {9/16,10/16}
       at Rs/64. It is the released 16-bit fill word with the weakest timing
       detector slope in the model (13.6% of random data), so the payload
       judgement releases these cold starts.
       ``accept_cold_fill02_idx0_seed2`` runs the fill 0x02 (symbols -3,
       -3, -3, +1), a released period-four payload, with pair
       {4/16,5/16} at Rs/64 on testbench seed 2, where the timing cycled
       after the release while the DC removal took the input mean and
       followed the fill's line.
       The rows ``accept_cold_line<byte>_idx<pair>_<sign>`` run released
       fills of period four symbols at the carrier offset that puts one of
       their spectral lines at zero frequency, with the symbol timing,
       carrier phase, index phase and payload start drawn from the seed
       (``+SEEDED_START``). A byte of symbols (a0, a1, a2, a3) sent with
       indices k0/16 on a0 and a2 and k1/16 on a1 and a3 has lines at
       (k0 (a0 + a2) + k1 (a1 + a3)) / 128 Rs + m Rs/4, so within 2% of
       Rs a line falls at zero frequency only at offsets of 0 and
       +-Rs/64. With ``+LINE_AT_DC`` the index phase is turned from its
       draw when only the other one puts a line there. The bytes are 0x02
       (-3, -3, -3, +1) with pair {4/16,5/16} at +Rs/64, the only pair and
       offset at which it has a line at zero frequency, and for every pair
       0x2A (-3, +1, +1, +1) at -Rs/64, its mirror 0xD5 at +Rs/64, 0x1B
       (-3, -1, +1, +3) and 0xE4 (+3, +1, -1, -3) at -Rs/64, and 0xF0 (+3,
       +3, -3, -3) with pair {9/16,10/16} at zero offset. 0x2A and 0xD5
       carry the strongest such line of every pair at +-Rs/64 (0.88, 0.82
       and 0.48 of the envelope), and 0xF0 the strongest at zero offset
       for pair {9/16,10/16} (0.39). Each of these rows was run by hand on
       testbench seeds 1 to 4, and ``accept_cold_lineE4_idx0_neg_seed4``
       keeps the one seed that failed where seed 1 passes.
       Each delivered frame is checked on its own: tuser on its first byte,
       tlast on its last, the full length unless a poll saw a loss or an
       overflow, its bits aligned with a frame start of the sent stream and
       every byte right (interface specification, section Data patterns).
       No frame at all also passes. STATUS, NCO_FREQ, RES_MARGIN,
       TIMING_INT and CNT_SYNC_ERR are logged at each frame LOCK.
   * - ``accept_cold_fill_alias_idx1_n0p61``,
       ``accept_cold_fill_alias_idx1_n0p67_clean``,
       ``accept_cold_fill_alias_idx1_p0p67_clean``,
       ``accept_cold_fill_alias_idx1_p0p67_step_clean``,
       ``accept_cold_fill_alias_idx1_n1p31_clean``,
       ``accept_cold_fill_alias_idx1_n1p31``
     - the check of ``accept_cold_fill`` on the fill (+1, +3, -1, -3)
       with pair {5/16,6/16}, no clock error and the symbol timing, carrier
       phase, index phase and payload start drawn from the seed, at carrier
       offsets of -0.61%, -0.67%, +0.67% and -1.31% of the symbol rate.
       The suffix ``_clean`` marks a run without noise (``+NO_NOISE``), the
       others run at 30 dB. On these draws the carrier can settle at an
       alias Rs/64 from the channel, where the fill decodes as another
       payload of period four while the sync patterns pass within their
       tolerance. The row at -0.61% is testbench seed 1 at 30 dB, and
       ``_step`` marks a draw that takes several frequency steps of the
       acquisition. No frame may be delivered wrong or wrongly framed
       in 20,000 symbols (interface specification, section Data patterns)
   * - ``accept_cold_fill_alias_idx1_zero_s13``,
       ``accept_cold_fill_alias_idx1_p1p9_s25``,
       ``accept_cold_fill_alias_idx0_sync16t2_n1p31_s11``,
       ``accept_cold_fill_alias_idx0_sync16t2_p0p67_clean_s18``,
       ``accept_cold_fill_alias_idx0_sync16t0_n1p31_clean_s2``,
       ``accept_cold_fill_alias_idx0_sync32t4_p0p67_clean_s38``,
       ``accept_cold_fill_alias_idx1_sync32t4_n1p31_s31``,
       ``accept_cold_fill_alias_idx1_sync32t4_p0p67_s37``,
       ``accept_cold_fill_alias_idx2_sync64t15_n0p67_s63``
     - draws of the ``fill_alias`` and ``fill_alias_sync`` acquisition
       trial sets with the check of the rows above, run for 20,000
       symbols. The name gives the pair, the sync length and tolerance
       where they differ from the reset (``sync16t2`` is a 16-bit pattern
       with 2 errors tolerated), the offset, ``_clean`` for a run without
       noise and the testbench seed
   * - ``accept_cold_fill_bound_clean_idx0_s1``,
       ``accept_cold_fill_bound_clean_idx0_s2``,
       ``accept_cold_fill_bound_clean_idx1_s10``,
       ``accept_cold_fill_bound_idx1_s13``,
       ``accept_cold_fill_bound_clean_idx2_s2``
     - draws of the ``fill_bound`` and ``fill_bound_clean`` acquisition
       trial sets with the check of ``accept_cold_fill_bound_idx0``, no
       clock error and four frame periods held after the first right frame
   * - ``top_e2e_emulate``, ``accept_emulate``
     - every frame carries a copy of the sync pattern at its midpoint, at 25
       and 20 clocks per symbol, checked against the rule of the interface
       specification (section Frame synchronization). The alignment taken
       must be the first candidate found in SEARCH that passes CHECK, worked
       out from the poll of STATUS at the CHECK entry, and frames are then
       compared at that alignment.
   * - ``accept_emulate_random``, ``accept_emulate_random2``
     - copies of the sync pattern at random payload positions in every
       other frame, from frame 1 on seed 1 (a copy is taken in SEARCH and
       fails CHECK) and from frame 0 on seed 2. At most one failed CHECK
       before LOCK, LOCK within four frame periods of the first CHECK, and
       30 good frames with no loss of lock after it.

   * - ``top_blank_dropout_p10``, ``top_blank_dropout_p12``,
       ``top_blank_dropout_p24``, ``top_blank_dropout_p48``
     - pair {4/16,5/16} at its float 1e-3 Eb/N0 at the top rate, then a
       500-symbol dropout in TRACK under 20 dB impulse bursts of 40 samples
       every 10, 12, 24 and 48 symbols, from the dropout start to its end.
       Each run ends by the hold below RMAX, so no lockout follows it.
       Loss of lock must be flagged within 256 symbols of the dropout
       start, and TRACK must not return while the signal is off. The
       relock is printed, not judged.
   * - ``top_badin_loss_idx1_seed14``
     - pair {5/16,6/16} at 7.87 dB on the bad-input channel of
       ``make ber-impair`` (``+IMPAIR``, burst seed 1,014), seed 14, counted
       to 30,000 bits after frame LOCK. No loss of lock is allowed
       (``+MAX_LOSSES=0``). The burst at symbol 18,000 leaves the verify
       increments at −L for tens of symbols, which dropped this lock
       before the settling guard of the loss statistic.
   * - ``top_badin_filed_idx1_s1``, ``top_badin_filed_idx2_s1``,
       ``top_badin_filed_idx1_s11``, ``top_badin_filed_idx1_s11_clip``,
       ``top_badin_filed_idx1_s74``, ``top_badin_filed_idx1_s103``,
       ``top_badin_filed_idx1_s103_clean``, ``top_badin_filed_idx1_s109``,
       ``top_badin_filed_idx1_s121``, ``top_badin_filed_idx1_s177``,
       ``top_badin_filed_idx1_s1_long``, ``top_badin_filed_idx2_s1_long``,
       ``top_badin_filed_idx2_s174_long``
     - cold start at the top rate, +1% of Rs and +100 ppm, pair
       {5/16,6/16} at 7.87 dB and pair {9/16,10/16} at 5.85 dB, with the
       symbol timing, carrier phase, index phase and payload start drawn
       from the seed, on a bad-input channel of its own: a gain that puts
       10% of samples at the rail, a DC offset of (+800, −800) LSB added
       before that gain, and 50-sample bursts at ten times the signal
       amplitude every 5,000 symbols from symbol 2,500, drawn on a
       generator of their own (``+TEST=badin_filed``). TRACK must be
       reached within 12,000 symbols, and no loss of lock may follow it
       (each rise of ``irq`` with only IRQ_STATUS.LOST enabled, and
       CNT_LOSS must agree). ``+BADIN`` keeps one impairment (the
       ``_clip`` row keeps the clipping) and ``+CLEAN`` none. The
       ``_long`` rows run 60,000 symbols (``+SYMBOLS``)
   * - ``top_ratio288_ber_idx2`` (``make test``), and
       ``top_ratio288_ber_idx0``, ``top_ratio288_ber_idx1`` and the ``_s2``
       rows of all three (``make test-ratio``, outside CI)
     - cold start at 288 input samples per symbol (the rate plan's
       registers read back as in ``top_ratio288_idx0``), +1% of Rs and
       +100 ppm, at the float model's 1e-3 point plus 0.4 dB (9.53, 8.40
       and 6.18 dB), testbench seeds 1 and 2. From frame LOCK 20,000
       payload bits are counted, with no loss of lock (``+MAX_LOSSES=0``)
       and a BER of at most 5e-3. Errors come in long events, so a
       20,000-bit count spreads widely. The float model's 16-state
       detector at its 1e-3 point stands for a design at the 0.4 dB limit.
       On pair {9/16,10/16} it exceeds 5e-3 in 4 of 1,000 counts of
       20,120 bits and 2e-3 in 17% of them
       (``python3 dv/model/analysis_ber_spread.py --pair 2``), and on the
       other pairs it exceeds 5e-3 in none of 500 (``--pair 0 --counts 500
       --seed 21``, ``--pair 1 --counts 500 --seed 31``). One skipped frame
       (992 bits counted as errors) fails the bound alone
   * - ``top_badin_filed_idx1_seed3``, ``top_badin_filed_idx1_seed4``,
       ``top_badin_filed_idx1_seed24``
     - pair {5/16,6/16} at 7.87 dB on the bad-input channel with its first
       burst at symbol 2,500 (``+BURST_FROM=2500``), the bursts drawn from
       the noise generator and a converter offset of (+800, −800) LSB ahead
       of the gain (``+DC_I``, ``+DC_Q``), counted past symbols 27,657,
       78,961 and 71,523, where the lock was dropped. No loss of lock is
       allowed (``+MAX_LOSSES=0``).
   * - ``top_coast_fill00_hold_seed3``
     - pair {4/16,5/16} at its float 1e-3 Eb/N0 (9.13 dB) at the top rate,
       1% offset and 100 ppm, with the symbol timing, carrier phase, index
       phase and payload start drawn from testbench seed 3. Random frames
       until frame LOCK in TRACK is released (STATUS.FRM_HELD clear and a
       frame out), then 16 frames (8,192 symbols) of fill 0x00 and random
       frames again. Polled every 40 clocks, the acquisition state must
       stay in TRACK and the frame state in LOCK or FLYWHEEL, LOST and
       FRAME_LOSS must stay clear, CNT_LOSS must read 0, and every frame of
       the stretch must come out (interface specification, section Data
       patterns)
   * - ``top_state_commit``, ``top_state_soft``,
       ``top_state_commit_soft``, ``top_state_restart``
     - a cold start at 30 dB held in each acquisition state from IDLE to
       LOST (LOST through a dropout after frame LOCK), where one action is
       taken. The commit carries an acquisition and a frame change
       (FARROW_STEP one LSB up, SYNC_CFG tolerance 3). COMMIT must read 1
       in cycle A+1, and 0 from A+3 in IDLE or within three symbols
       otherwise, and both searches must restart with COMMIT_DONE set.
       The soft reset must show STATUS.SOFT_RST 0 and 1 at A+1 and A+3 of
       the setting write and 1 and 0 at A+1 and A+3 of the clearing one,
       with the states at IDLE and SEARCH, the measurements at their reset
       values, ``s_axis_tready`` low, the output drained and the counters
       and CTRL kept. The third row holds a commit pending by stopping the
       source, then sets SOFT_RST, and the commit must be taken by A+3.
       The fourth writes CTRL.ACQ_RESTART (with ENABLE clear in IDLE), and
       the state must read SEARCH (IDLE) at A+3 with the bit not stored. In
       TRACK it waits for a valid Eb/N0 estimate first, and EBN0_VALID must
       then be clear with the value field kept.
       Two good frames must follow each action within 6,000 symbols plus
       1,100 for the release.
   * - ``top_fifo_edges``
     - after lock, single stalls of the byte sink that start as byte 125,
       126, 127, 0, 1, 2 or 3 of a frame waits. Stalls of three frame
       times fill the FIFO, so that a later frame start finds it full or
       one to three entries short of full, and stalls of 1 to 240 clocks
       hold a frame's last or first byte across the boundary. Every byte of
       a locked frame that does not come out must be counted in
       CNT_DROP_BYTES, CNT_TRUNC must count at least the cut frames and at
       most those and the frames lost whole, CNT_FRAMES must count the
       whole frames that came out, every frame out must be
       framed and right and at least two bytes long, OVERFLOW must be set
       when bytes were dropped, short stalls must lose nothing, and the
       lock must hold.
   * - ``top_frame_short24``, ``top_frame_short64``
     - 300 writes of SYNC_CFG and FRAME_LEN drawn next to the frame length
       rule, with random strobes, each judged on the shadow it would leave
       and read back. Then a cold start at 30 dB on the shortest frames
       accepted: a 24-bit pattern in frames written as 0x41 (64 bits), and
       a 64-bit pattern in frames written as 0x6F (104 bits). The first
       good frame must come within 6,000 symbols, followed by 40 good
       frames and none wrong or cut.
   * - ``top_commit_timeout``
     - with the source stopped in SEARCH, so that no symbol boundary
       comes, COMMIT must read 1 in cycle A+N and 0 in A+N+1 for timeouts
       N of 0 (taken as 1), 1, 2, 3, 37 and 300. A second COMMIT written
       before cycle L, or in cycle L itself, must leave the expiry at A+40
       and arm no second load, and a COMMIT_TIMEOUT write while a commit is
       pending must apply to the next commit only. The link must then lock.
   * - ``top_soft_stall``
     - after lock, the byte sink stalls as byte 0, 1, 64 or 127 of a frame
       waits, and the soft reset is set 20, about 9,000 and about 26,000
       clocks into the stall (before a frame has gathered, with about a
       frame in the FIFO, and with it full), the stall running on for 3,000
       clocks. The waiting byte must stay on the port unchanged (checker),
       and once the stall ends the output must drain and fall with every
       started frame closed by ``m_axis_tlast`` and no wrong byte. Two good
       frames must follow each release of the soft reset.
   * - ``top_sync_errors``
     - after lock at 30 dB, 26 frames with 0 to 3 bit errors at seeded
       positions of their sync pattern under the reset SYNC_CFG: syncs
       with 1 or 2 errors found, single and triple misses carried by
       FLYWHEEL, the fourth miss in a row ending in SEARCH with
       FRAME_LOSS, and syncs with one error through SEARCH, CHECK and LOCK
       again. CNT_SYNC_ERR must count every check in LOCK or FLYWHEEL at
       which the pattern differs in at least one bit, misses included, and
       none in SEARCH or CHECK (13 of the 26), and every frame up to the
       loss must come out right.
   * - ``top_frame_nocheck_copy``
     - random frames at 30 dB under SYNC_CFG tolerance 1, no checks and 3
       flywheel misses, with the symbol timing, carrier phase, index phase
       and payload start drawn from the seed. Once two right frames are out, one frame
       carries a copy of the sync pattern at a seeded payload bit from 256
       to 960, and a frame commit (flywheel 3 to 2) restarts frame search
       as that frame's eighth byte leaves the port, after its pattern and
       before its copy. No delivered frame may be misframed against the
       sent frames (each must equal the start of a sent frame, and one
       that does not is placed at its best bit alignment and reported with
       its distance from the nearest frame start) or carry a wrong byte,
       and two right frames sent after the copy must come out within
       6,000 symbols of the commit.
   * - ``top_cap_soft``
     - capture on the INPUT tap next to the soft reset: an ARM followed at
       once by SOFT_RST and an ARM written while the datapath is held in
       reset must leave the capture IDLE after the release, and an ARM
       written in the first write after SOFT_RST is cleared, whose pulse
       falls in the first cycle out of reset, must arm it. A software
       trigger must then end in DONE with CAP_DATA served.

Every top-level test runs the top checker, which asserts that every output
port is known in every clock out of reset.

The measurement targets below run with ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target
     - Scope
   * - ``make ber-hw``
     - cold start at the top rate with all loops closed, 1% offset and
       100 ppm, 200,000 bits per point at the float model's 1e-3 point and
       0.4 dB above, three seeds per index pair. Each seed passes when its
       BER at the upper point is at most 1e-3, and every row, the reference
       row at the float point included, must reach frame lock and lose no
       lock. The loss per seed, the bit errors in frames within 3,000
       symbols of frame LOCK and the worst frame are printed, with the
       256-state MLSD gap.
   * - ``make ber-impair``
     - the same link at the float model's 1e-3 point per index pair, clean
       and with 10% of samples clipped, a DC offset and 20 dB 50-sample
       impulse bursts every 5,000 symbols, on the same seed and bits, on
       seeds 1, 2 and 3. The clip sits on the converter's top code and the
       DC offset is added ahead of it, as in a converter. A pair passes
       with no loss of lock in the bad-input runs or in the clean runs and
       at most twice the clean BER over the three seeds together. The
       per-seed ratios, burst counts and losses of both runs are printed.
       A ratio above twice is printed with the float erasure bound of the
       pair, read from the file that ``make analysis`` writes. The bursts
       draw on a generator of their own, seeded with the seed plus 1,000,
       so both runs see the same channel noise. Each pair's line also
       gives the bursts counted against the channel's one per 5,000
       symbols over the counted symbols, and the bit errors added per
       burst. The count starts at frame LOCK, shortly before the first
       burst at symbol 3,000, so a count much shorter than 200,000 bits
       holds more bursts than the channel's rate and reads a higher
       ratio. ``scripts/ber_impair.py --impair`` with ``clip``, ``dc`` or
       ``bursts`` runs one impairment alone (``+IMPAIR=clip`` and so on)
       against the same clean runs.
   * - ``make acq-trials``
     - 40 seeded cold starts per index pair at 2% offset with a Doppler
       ramp

Four targets stay out of ``make test`` for their run time.
``make ber-hw-long`` runs ``make ber-hw`` on seeds 4, 5 and 6 against the
same target and the same loss-of-lock rule. ``make ber-impair-mid`` runs
the bad-input comparison at 16 samples per symbol through CIC 2 and the
half-band (64 clocks per symbol), where a burst spans about 3 symbols, on
seeds 1 to 3 with the same rules. ``make ber-impair-long`` runs the
bad-input link alone at the top rate on seeds 1 to 24 and passes a pair
with no loss of lock over at least 480 bursts. Fewer bursts counted fail
the pair. ``make hold-hw`` traces the loss increments of the top level
(``+TRACE_HOLD``) in a BER run at the float 1e-3 point, 200,000 symbols of
noise alone and a relock trial, on seeds 1 to 3 of every pair. A row
passes when the good-lock and noise increments lie within 10% of the
model's table (written by ``make analysis``), the run loses no lock, the
relock trial flags within 256 symbols, and the rates computed from the
row's own increments meet the goals of the loops chapter, section 4.6.

``make ber-coast`` runs the link of ``make ber-hw`` at the float model's
1e-3 point on seeds 1 to 3 per pair (``+TEST=coast``). It acquires on
random data, and once frame LOCK is seen it sends four cycles of four
random frames followed by eight frames (4,096 symbols) of each fill byte
0x00, 0xFF, 0x55 and 0x33, in an order drawn from the seed per cycle. The
fill bytes give payloads of period one or two symbols under the default
bit map, so the timing loop coasts on the mean of its integrator through
each stretch, with only the sync patterns open. The bit errors of every frame,
and whole frames lost, are tallied by payload. The script runs the float
16-state detector with ideal synchronization on each payload, random data
included, at the same point and 0.4 dB lower, 200,000 bits each. A payload
passes when its top-level BER is at most the float BER of the same payload
0.4 dB lower, and a pair and seed pass when every payload passes with no
loss of lock or frame lock.

The model analysis of periodic payloads (``make analysis``, not part of
``make test``) gives the rule for cold starts on them. It is described in
the interface specification, section Data patterns. The same target runs
the float detector with ideal synchronization on the bad-input channel of
the top-level runs (``analysis_bursts.py``): 5 samples per symbol, the
same DC offset, bursts and tracked clip level as the testbench, with ideal
DC removal and the burst samples set to zero. The ratio of its BER to the
clean BER on the same noise is the part of the bad-input BER that no
receiver of this kind avoids, and it is written to
``dv/model/bursts_bound.txt`` for ``make ber-impair``. The bit errors the
bad input adds per burst are printed beside it, and ``--impair`` applies
the clip, the DC offset or the bursts alone.

Collisions, counters and interrupts at the top level
----------------------------------------------------

The ``top_collide_*`` rows (``+TEST=collide``, one ``+PART`` each) check
the rules of the interface specification's sections Shadow registers and
commit, Collisions, Counters, Interrupts and the collisions of the capture
memory through the ports, to the cycle where the ports allow it. Each
access is placed at a stated offset from cycle A, the access phase of the
write that starts the action, and the testbench checks that it landed
there. A shadowed value that the datapath uses cannot be read back, so the
CIC factor in force is measured instead: a capture of 64 words on the RSMP
tap takes about 80 input samples at a factor of 1 and about 640 at a
factor of 8. The counters are checked by sending the same seeded input
twice from the chip reset, once with SNAPSHOT and CLEAR written together
every 6 to 11 cycles through 20 impulse bursts and once with no counter
write until the input has stopped. The snapshots of the first run must add
up exactly to the single snapshot of the second, which holds whatever cycle
an event meets a write. The rows are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Scope
   * - ``top_collide_commit``
     - with ENABLE set and no samples, a RATE write in cycle L-1 of a seeded
       timeout is loaded and one in cycle L is not, the shadow keeping it for
       the next commit. COMMIT and STATUS.COMMIT_PEND read 1 in A+1 and 0 in
       A+2 in IDLE and in soft reset, and COMMIT_PEND 1 in A+N and 0 in A+N+1
       by timeout. A COMMIT written two cycles after SOFT_RST is done in A+2, a
       commit pending when SOFT_RST is written is done in A+3, and a RATE
       committed in the soft reset is in force after the release. A COMMIT with
       its byte strobe low arms nothing. The cycle in which ACQ_STATE follows
       CTRL.ENABLE is printed.
   * - ``top_collide_irq``
     - ``irq`` one cycle after COMMIT_DONE first reads 1, and COMMIT_DONE first
       read at the same offset from L by a seeded timeout as in IDLE. ``irq``
       high in A+1 and low from A+2 after the W1C or the IRQ_ENABLE write that
       clears the last pair, high after one that leaves a pair or has its
       strobe low, unchanged through the soft reset, low in the chip reset
   * - ``top_collide_counters``
     - the two runs above on CNT_IMPULSE and CNT_BLANKED (over 7,000 writes),
       snapshot reads constant while the counters run, CLEAR and SNAPSHOT with
       their strobe low, CLEAR leaving the snapshots, the chip reset clearing
       live counters and snapshots, and a read set up in A+1 of SNAPSHOT
       returning the new snapshot
   * - ``top_collide_cap``
     - every CAP_CTRL action and pair of actions of sections States and trigger
       and Collisions of the capture memory from each state where the
       specification gives an outcome, with CAP_STATUS read in A+1 (old state)
       and A+2 (new state) on a tap with no strobe, IRQ_STATUS.CAP_DONE 0 in
       A+1 and A+2 and 1 in A+3 and A+4 of STOP, a W1C of it in A+2 meeting
       the event and one in A+3 clearing it, and ``irq`` one cycle after
       the bit against back-to-back CAP_STATUS polls after 8 post-trigger
       words. Also STOP with TRIGGER keeping CAP_TRIG_ADDR,
       post-trigger count 0, ARM in ARMED keeping WRAPPED and ARM in DONE clearing
       it, and a tap change in ARMED stopping and resuming the writes
   * - ``top_collide_pn``
     - ``irq`` (LOCK) against back-to-back STATUS polls through a cold start,
       then PN15 at 30 dB from a seeded start: PN_BITS_LO set up in A+1 of
       CLEAR returns the count from before it and in A+2 the cleared one, CLEAR
       and RESYNC together act in A+1 with no loss and nothing counted in
       search, writes with every strobe low to QM_CFG, PN_CFG, PN_TAPS and
       PN_LOSS change nothing, a write with its strobes to the last three
       returns the tester to search without a loss (SYNC 1 in A+1, 0 in
       A+2), and ``irq`` (PN_SYNC) against back-to-back PN_STATUS polls
       after 12 RESYNC writes. LOCK and PN_SYNC are judged one cycle after
       their fields
   * - ``top_collide_link``
     - after lock at 30 dB, ``irq`` (FRAME_LOCK, one cycle after the field)
       against back-to-back STATUS polls after a SYNC_CFG commit restarts
       frame search, and ``irq`` (OVERFLOW, with the field) against
       STATUS.OVERFLOW with the byte sink stopped until the output FIFO
       overflows

The six rows were run on seed 1 with
``scripts/run_tests.py --only '^top_collide_'``, each in under 16 s of wall
time, and pass. ``top_collide_cap``, ``top_collide_pn`` and
``top_collide_link``, which judge IRQ_STATUS.CAP_DONE, PN_SYNC, LOCK and
FRAME_LOCK one cycle after the state they report, also pass on seeds 2
and 3. At 30 dB the acquisition and frame search take the same number of
cycles on every seed, so the seeds vary the payload, noise and gaps but
not the cycles of these events.

The rules of these sections that no top-level row checks to the cycle,
and the test that does check them, are listed below.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Rule
     - Checked by
   * - Commit at a symbol boundary, in the first cycle from A+1 on
     - ``unit_reg`` and the ``reg_commit`` proof. The boundary is not
       visible at the ports.
   * - An event and a W1C of its IRQ_STATUS bit in one cycle, for the
       quality monitor and capture sources
     - ``unit_reg``, ``unit_qm``, ``unit_cap`` and the ``reg_apb`` proof.
       Only COMMIT_DONE can be placed to the cycle at the ports
       (``top_regs``).
   * - A counter at saturation
     - ``unit_reg``
   * - Software and hardware trigger in one cycle, and a tap strobe in the
       cycle of a trigger or of STOP
     - ``unit_cap``. The strobe and trigger cycles are not visible at the
       ports.
   * - A PN bit counted in the setup cycle of a PN_BITS_LO read
     - ``unit_qm``

Long runs and periodic payloads
-------------------------------

The long targets were run once at 2 jobs. ``make ber-hw-long`` (seeds 4
to 6) on the design of commit 12b5c00 gave the losses below at BER 1e-3,
read from the two points of each seed. No row of the 18 loses lock.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Index pair
     - Loss, seeds 4, 5, 6 (dB)
     - Lock and result
   * - {4/16,5/16}
     - 0.28, 0.32, 0.24
     - pass
   * - {5/16,6/16}
     - 0.12, -0.08, -0.07
     - pass
   * - {9/16,10/16}
     - 1.03, -0.01, 0.44
     - seeds 4 and 6 read 1.42e-3 and 1.08e-3 at 6.18 dB and fail
       (Known issues, ``ber-hw:pair2:seed4`` and ``ber-hw:pair2:seed6``)

``make ber-impair-long`` counted 486, 480 and 480 bursts for the three
pairs and lost lock 1, 3 and 1 times (pair {4/16,5/16} seed 3, pair
{5/16,6/16} seeds 8 and 17, pair {9/16,10/16} seed 14), so every pair
misses the target of no loss. One loss comes within 160 symbols of a
burst, and the others 1,656 to 3,818 symbols after the last one, with
every lock flag high. The bad-input BER per seed lies between 2.08e-3 and
3.86e-3 on the seeds that hold lock.

``make ber-coast`` on the design of commit 12b5c00 gave the results
below, as the range over seeds 1 to 3 of the per-payload BER. Lost frames
count as bit errors. Pair {4/16,5/16} passes on every seed. Pair
{5/16,6/16} fails on seed 2 (fill 0x55 above its line) and seed 3 (one
loss of lock), and pair {9/16,10/16} loses lock once on every seed (Known
issues, ``coast:*``).

.. list-table::
   :header-rows: 1
   :widths: 20 16 22 22 20

   * - Index pair
     - Losses of lock
     - Random frames, BER
     - Fill frames, BER
     - Float, random data
   * - {4/16,5/16}
     - 0, 0, 0
     - 9.5e-4 to 1.8e-3
     - 1.3e-4 to 4.3e-3
     - 1.06e-3
   * - {5/16,6/16}
     - 0, 0, 1
     - 2.5e-4 to 1.7e-2
     - 0 to 0.10
     - 1.00e-3
   * - {9/16,10/16}
     - 1, 1, 1
     - 1.8e-3 to 1.7e-2
     - 0 to 8.7e-2
     - 0.98e-3

The highest figures of the last two pairs come from the runs that lost
lock. Each loss falls in a stretch of fill 0x00 or 0x55, with every lock
flag set but on seed 3 of pair {9/16,10/16}, where the trellis flag is
low.

The rows ``top_blank_dropout_p10`` to ``top_blank_dropout_p48`` on seed 1
flag the loss at 199, 199, 163 and 163 symbols for bursts every 10, 12, 24
and 48 symbols. Run by hand on seeds 2 to 6 (``+SEED``), bursts every 10
symbols are never flagged in the dropout, where nearly every symbol is
marked and TRACK holds through it, and bursts every 12 and 24 symbols are
flagged at 193 to 229 and 153 to 194 symbols. The settling guard of the
loss statistic moves these flags by 0 to 35 symbols.

Acquisition trials
------------------

``make acq-trials`` runs the seeded trial sets below through the top-level
testbench (``+TEST=acq``, ``relock`` and ``acq_noise``) and judges each
against the use case 2 targets. Threshold sets run at 9.13, 8.00 and 5.78
dB Eb/N0 for the three pairs, the float model's BER 1e-3 points, with an
offset drawn uniformly within ±2% of the symbol rate, a Doppler ramp of
±1e-7 of the symbol rate per symbol, ±100 ppm on odd and even seeds, and a
random symbol timing and carrier phase. Each trial draws its channel, symbol
timing, carrier phase and the start of the payload PN23 from its seed, and
the seeded runs of ``make ber-hw`` and ``make ber-impair`` draw the payload
start the same way. A directed test can keep the all-ones start with
``+PN_FIXED``. A frame counts as frame-synced data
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
   * - ``fail_first_long``
     - 4
     - as ``fail_first`` at traceback depth 96 with a 64-bit sync pattern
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
   * - ``relock_early``
     - 48
     - as ``relock`` with the dropout 185 to 426 symbols after TRACK is
       first read, the offset within ±2% and the clock error within ±100
       ppm both drawn uniformly, run by ``scripts/acq_trials.py --sets
       relock_early`` and not by ``make test``
   * - ``relock30_early``
     - 40
     - as ``relock_early`` at 30 dB with the dropout 185 to 1,100 symbols
       after TRACK is first read, run by ``scripts/acq_trials.py --sets
       relock30_early`` and not by ``make test``
   * - ``relock_very_early``, ``relock30_very_early``
     - 48
     - as ``relock_early`` with the dropout 0 to 185 symbols after TRACK is
       first read, at each pair's float 1e-3 point and at 30 dB, run by
       ``scripts/acq_trials.py --sets relock_very_early
       relock30_very_early`` and not by ``make test``
   * - ``threshold_fll_on``, ``relock_fll_on``
     - 40
     - the threshold and relock sets with the FLL on at gain shift 12, run
       by ``make acq-trials ACQ_SETS=...`` and not by ``make test``
   * - ``fill_alias``
     - 26
     - cold starts on the fill (+1, +3, -1, -3) through ``+TEST=accept_cold``
       for 8,000 symbols, no clock error, at 13 carrier offsets (0,
       +-0.61%, +-0.67%, +-Rs/128, +-1.31%, +-Rs/64 and +-1.9% of the
       symbol rate), each at 30 dB and without noise, under the reset sync
       pattern: no frame delivered wrong or wrongly framed in any trial.
       The offsets place an alias Rs/64 from the channel above it, below
       it or on both sides within the acquisition range. Offsets of
       +-3 Rs/128 lie outside it and are not run. The four fill sets run
       by ``make acq-trials ACQ_SETS=...`` and not by ``make test``
   * - ``fill_alias_sync``
     - 70
     - as ``fill_alias`` at -1.31%, -0.67%, 0, +0.67% and +1.31%, with the
       sync patterns of 16, 32 and 64 bits at tolerances of 0 and 2 errors
       and the most that keeps the chance match of random data at 2e-5
       per bit (0, 4 and 15 errors), ``+SYNC_BITS`` and ``+SYNC_TOL``. The
       patterns are 0xEB90, 0xFE6B2840 and 0x95D483A6086D1EC5, each at
       least 6 bits from every other window of a frame of the fill
   * - ``fill_bound``, ``fill_bound_clean``
     - 20
     - cold starts on the fill through ``+TEST=frame_bound`` at an offset
       drawn uniformly within +-2% of the symbol rate, no clock error and
       a random symbol timing, carrier phase, index phase and payload
       start, at 30 dB and without noise on the same draws. Frame LOCK with
       TRACK within 4,594 symbols, the first frame right and four frame
       periods held in lock, at least 38 of 40 as for random payload, and
       no wrong or wrongly framed frame in any trial
   * - ``relock30``, ``relock30_w12``
     - 32
     - as ``relock`` at 30 dB Eb/N0 with the dropout 185 to 600 symbols
       after TRACK is first read on odd seeds and 600 to 4,000 symbols on
       even seeds, the offset within ±2% and the clock error within ±100
       ppm both drawn uniformly. ``relock30_w12`` runs the same draws on
       12-bit samples. Run by ``scripts/acq_trials.py --sets relock30
       relock30_w12`` and not by ``make test``
   * - ``badin``
     - 40
     - cold starts of pairs {5/16,6/16} at 7.87 dB and {9/16,10/16} at
       5.85 dB on the bad-input channel of the ``top_badin_filed`` rows,
       seeds 151 to 190: TRACK within 12,000 symbols and no loss of lock
       after it in every trial. The losses of lock are counted. Run by
       ``scripts/acq_trials.py --sets badin --pairs 1 2`` and not by
       ``make test``

Formal proofs of the detector and loops
=======================================

The properties below are those that simulation reaches least easily in the
trellis, the matched filter and the two loops. Each is checked by
SymbiYosys on one unit inside a formal wrapper, and each is written again
as concurrent SVA in the unit's bound checker, which runs in every unit and
top-level simulation that holds the unit. A proof folder
``dv/formal/<name>`` holds ``<name>.sby`` and the wrapper
``<name>_formal.sv``. Its file paths are relative to the repository root,
where it runs as ``sby -f -d build/formal/<name> dv/formal/<name>/<name>.sby``.
Only the proof's own PASS counts. The wrappers keep their model registers
to themselves and read unit internals only where the ports cannot show
the property.

The proofs and their results are listed below. Induction is k-induction
of the stated depth unless the row names PDR, which proves without a depth.

.. list-table::
   :header-rows: 1
   :widths: 30 12 16 24 18

   * - Property
     - Unit
     - Proof
     - SVA twin
     - Result
   * - Every decision column is written in the clock after it is taken,
       with its data. Every traceback read finds the column it is for,
       never a later or older one, and every block is read out before the
       next is due, at any depth from 32 to 96
     - ``pcpm_vit_tb``
     - ``vit_tb``, induction, depth 3
     - ``pcpm_vit_tb_sched_chk``
     - proved
   * - At the specified input rate the input buffer never overruns,
       holds at most 4 samples and issues each sample within 14 clocks
     - ``pcpm_mf``
     - ``mf_buffer``, PDR
     - ``pcpm_mf_buf_chk``
     - proved
   * - The spread of the modulo path metrics stays within 3R for any
       branch metrics of range R while the symbols of each hypothesis
       alternate in parity, at reduced width
     - ``pcpm_vit_acs``
     - ``vit_acs``, bounded, depth 18
     - ``pcpm_vit_acs_chk`` (``a_spread_a``, ``a_spread_b``)
     - no failure to depth 18; the induction does not close (section
       below)
   * - Over one lost symbol the spread stays within (d + 2)R, d the run of
       even label steps, at reduced width
     - ``pcpm_vit_acs``
     - ``vit_acs_lost``, bounded, depth 18
     - ``pcpm_vit_acs_chk`` (``a_spread_a``, ``a_spread_b``,
       ``a_even_run``)
     - no failure to depth 18
   * - The NCO frequency integrator is zero after a clear, the word after
       a load, and otherwise its saturated sum with the PLL and FLL
       increments of the loop chapter, so it never wraps
     - ``pcpm_nco``
     - ``nco_freq``, induction, depth 6
     - ``pcpm_nco_freq_chk``
     - proved
   * - The timing integrator moves only by the saturated sum with the
       increment of the last error handed on by the detector, applies it
       three clocks after that error and nine after the strobe, and never
       leaves its 26-bit range. The detector's reference and gate state
       follow the ports, an error comes only six clocks after a strobe, and
       a closed gate hands on zero. The products themselves are checked by
       the unit testbench and the bound checker, not by the proof. The
       coasting mean of the tracking gear copies I while the gear is low,
       stays within 2^6 times that range, and a pending difference or
       step lands inside it; its shift stays within 6 and 12, and the
       flag that hands it to the loop history is high exactly from shift
       10 on; p is zero whenever the base of the step is not I
     - ``pcpm_sync_tloop``
     - ``sync_tloop``, induction, depth 24
     - ``pcpm_sync_tloop_int_chk`` (from the ports, products included),
       ``pcpm_sync_tloop_chk`` (``a_mean_range``, ``a_mean_copy``,
       ``a_mean_shift``, ``a_mean_add``, ``a_coast_base``,
       ``a_open_base``, ``a_base_prop``, ``a_step``)
     - proved

Traceback memory
----------------

The wrapper leaves ``reg_tb_depth`` free on every clock, so one proof
covers every value, the clamped ones included, as latched at each restart.
The columns of one hypothesis come at least 12 clocks apart, the best
state of each column follows it by 5 clocks unless a restart in those 5
clocks cancels it, and ``tb_restart`` is high in the first clock after
reset, as ``pcpm_vit`` drives it. The matched filter takes one sample
every 4 clocks, so its symbols come at least 16 clocks apart, and the
branch-metric unit issues the two hypotheses of a symbol 12 and 16 clocks
after its first beat, so a change of the selected hypothesis brings one
hypothesis's columns 12 clocks together. The same
change restarts the traceback. A commit of the acquisition settings
cancels the best state of every column in the 5 clocks before it, and
restarts the traceback too. The twin asserts these premises in every
simulation that holds the unit (``a_premise_column_gap``,
``a_premise_best_source``, ``a_premise_best_delay``,
``a_premise_restart_first``), so a top-level run that breaks one fails. The wrapper numbers
the columns modulo 512 from reset, keeps the number last written at one
watched address (free, then held), and follows the blocks and reads of the
trellis chapter's section 10.2. Lemmas tie this model to the unit's
counters, so that the induction closes within 3 clocks although a block
spans about 2,000 clocks.

Matched-filter input buffer
---------------------------

The premise is the input rate of the matched-filter chapter's section
6.1, with samples at least two clocks apart and one credit every 5 clocks,
at most 4 of them banked. One watched sample (free) is followed from its push to its
issue. Both bounds are exact, because the proof fails with a bound of 3
samples or 13 clocks. The SVA twin checks every sample and applies while
the input has kept to the rate since the last reset or commit.

Path metrics
------------

Both wrappers set the metric width to 5 bits and the branch-metric width to
2 (R = 3), in place of 22 and 18, through the unit's width parameters. The
index pair is held, ``acs_restart`` and the branch metrics are free, and a
restart writes zeros. The spread of every metric set written back is
checked.

In ``vit_acs`` each hypothesis enters again in the clock of its
``vit_acs_done``, which is the densest schedule allowed. Gaps between
entries only hold the metrics and add no reachable value. The symbols of
one hypothesis alternate in parity, as the 3-step argument of the trellis
chapter's section 5.1 needs, and the bound checked is 3R = 9. The
candidate difference 4R = 12 lies 4 below half the metric range.

In ``vit_acs_lost`` hypothesis B alone enters, on the same schedule, and
one of its symbols may be lost anywhere in the run, after which one label
step is taken twice. The bound checked is (d + 2)R, with d the run of even
label steps that ends with the set (trellis chapter, section 5.1). The
candidate difference after one lost symbol, 5R = 15, lies 1 below half the
metric range.

Both proofs are bounded, from reset to depth 18. That depth covers three
updates of hypothesis A and four of B in ``vit_acs`` and four of B in
``vit_acs_lost``. Three are the least that reach the alternating bound
from reset, and the fourth catches a trellis whose label step never
alternates (such a fault, planted on a copy of the unit, fails
``vit_acs`` at step 17). The bounds are therefore not proved for
unbounded time, and runs of several lost symbols, which need more updates
than the depth holds, rest on the argument of the trellis chapter and on
the simulation checker (``a_spread_a``, ``a_spread_b``, ``a_even_run``).
An induction was tried with lemmas carried by the wrapper. Because the
states of one label share their predecessors, every stored set is a base
per label plus a branch metric, and the bases lie within R after an odd
label step and within 2R after an even one. Further lemmas tied each
pipeline stage to the stored set. The induction step did not finish within
5 minutes at depths 1 to 3, so the lemmas are not part of the proof.
Without the parity premise ``vit_acs`` fails within depth 18, which is why
``vit_acs_lost`` bounds the lost symbols to one.

Loop integrators
----------------

Both wrappers compute the increments from the ports as the loop chapters
give them and compare the integrator with the saturated sum. The timing
loop's strobes come at least 15 clocks apart. The NCO chapter does not
name the clock in which the FLL shift is taken, so an FLL update is not
checked while ``reg_fll_shift`` has moved in the two clocks before it. The
frequency word W wraps modulo 2^32 by design and is not part of the proof.

Cover points
============

The cover points below are what the tests must reach. Each one is written
as one or more cover properties in the unit's bound checker, and
``dv/coverage/cover_points.txt`` maps each point of this table to its
property labels. ``make coverage`` counts them with Verilator's
``--coverage-user`` and reports each point as hit or missed. A point is hit
when every one of its properties matched at least once in some test.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Cover point
   * - ``pcpm_in``
     - pacing with a held ``tvalid``, a blanking run ending at its maximum,
       detection lockout, AGC gain at both limits, DC freeze, a run started
       by a clipped run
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
       hypothesis switch, a restart while output is suppressed, an even
       label step taken twice after a lost symbol
   * - ``pcpm_top``
     - a symbol lost in a slip of the acquisition controller or at a commit
   * - ``pcpm_srch``
     - each grid mode, a dwell restarted in mid-dwell, a tie
   * - ``pcpm_sync``
     - every state transition of the acquisition controller, a restart from
       FINE, PLL and TRACK, a hypothesis switch in FINE, PLL and VERIFY,
       each lock flag rising and falling
   * - ``pcpm_fs``
     - every frame state transition, overflow at frame start, mid-frame and
       last byte, each kind of cut, both bit alignments, frames held back on
       the entry to LOCK, withdrawn by a dropout in LOCK and released
   * - ``pcpm_reg``
     - commit at a boundary, in IDLE, in soft reset and by timeout, a W1C
       write racing an event, a counter at saturation, a snapshot racing an
       increment
   * - ``pcpm_qm``
     - each PN length from 2 to 31, invert, a sync loss at the window
       threshold, RESYNC, an Eb/N0 window cut by a commit, a state change
       and a QM_CFG write, K at 8 and 16
   * - ``pcpm_cap``
     - every tap with every trigger, post-trigger counts 0, 1, 4,095 and
       4,096, a wrap before and after the trigger, a strobe in the cycle of
       the trigger and of STOP, each CAP_DATA refusal

Coverage
========

``make coverage`` measures line and branch coverage of the RTL in
Verilator, because the simulator counts neither. Each testbench of
``dv/tests.list`` is built once with ``--coverage-line`` and
``--coverage-user``: the top-level testbench once for all its rows, and
each unit and cross-check testbench once per set of ``+define+`` arguments.
Every row then runs with its plusargs on the seed ``SEED``. A row with
``random-init:MODULE`` runs with ``+verilator+rand+reset+2``, which
randomizes the initial state of the whole model rather than of one module.
The runs write one data file each, ``verilator_coverage`` merges them, and
``scripts/coverage.py`` sums the merged points per unit and in total. The
builds and logs are in ``build/coverage``, with the merged data, an lcov
file of the lines and sources annotated with their counts.

The unit and cross-check testbenches are compiled without C++ optimization,
because their compile takes far longer than their runs, and the top-level
testbench keeps Verilator's default optimization, because its rows run for
minutes. Verilator writes that testbench's test sequence as one coroutine
of about 107,000 lines in a fast-path file of its own, which the C++
compiler took about 17 CPU-minutes to compile at ``-Os`` against one
unoptimized. ``scripts/coverage.py`` therefore turns off Verilator's
grouping of the generated files for that testbench, runs the C++ build
itself and compiles every fast-path file over 4 MiB with the slow-path
files, without optimization. Every build starts ahead of every run, the
build with the most expected run time first, and the builds of the
top-level testbench share the jobs among them. The rows then start longest
first, by the times of the last coverage run in
``build/coverage/times.txt``, else by those of ``make test``, else by their
wall-clock limits. A row that fails here counts as a failure of the target
unless ``dv/known_issues.txt`` lists it under its own name or as
``coverage:NAME`` (a row that fails under Verilator alone). The data of a
failed row is merged when the run wrote it.

The measures are defined below.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Measure
     - Definition
   * - Line
     - Source lines of the statement blocks that ``--coverage-line``
       marks, as ``verilator_coverage --filter-type line --write-info``
       maps them. A line is covered when a block that contains it ran.
   * - Branch
     - Every arm of a decision: the ``if``, ``else if`` and ``else`` arms
       and the case items that ``--coverage-line`` marks, and both arms of
       each ``?:`` operator (Verilator's branch points). An ``if`` without
       ``else`` has no point for its fall-through, and a ``case`` without
       ``default`` none for values that no item names.
   * - Cover point
     - A cover property of a bound checker, counted by ``--coverage-user``

Expression and toggle coverage (``--coverage-expr``,
``--coverage-toggle``) are not counted. Only ``rtl/`` is measured, without
the macro models in ``rtl/sim``. The target is 90% of the lines and 90% of
the branches over the whole RTL, with every cover point above hit.
The target fails on a lower figure, a missed cover point, a build or run
that fails (other than a known issue), a missing data file, or an exclusion
that no longer matches its line.

Two cover points are measured in a form that differs from their wording
in the table above. The AGC floor is the gain reaching zero, because the
gain step can never pass the floor (see the exclusions), and the FINE
point is a strong resolver report seen in FINE, which by the
synchronization chapter (section Fine search and PLL) only clears the
resolver flag and keeps the hypothesis.

The acquisition controller has no transition from VERIFY to PLL. A strong
resolver report in VERIFY switches the hypothesis and starts the verify
window again in VERIFY (synchronization chapter, section Verify), so the
transition counted out of VERIFY besides TRACK and SEARCH is VERIFY to
VERIFY by a switch. The sync checker asserts that VERIFY is never left for
PLL.

Three cover points count a set within one run, because a cover property
has a single count: every PN length from 2 to 31 reaching PN sync, every
tap with every trigger source, and the four kinds of CAP_DATA refusal
(ARMED, TRIGGERED, soft reset and cycle A+1 of an ARM write). The first
two are reached by ``unit_qm`` and ``unit_cap``. The refusals are seen in
the register block, so their cover property is bound there by the
top-level testbench and is reached by ``top_cap_reads``. A post-trigger
count point is the entry to DONE by that count, not by STOP, and a window
cut point needs part of the window counted.

Exclusions
----------

``dv/coverage/exclusions.txt`` lists each excluded line as its file and
line number, the text on that line and the reason. An excluded line takes
every point on it and the lines of its block out of both measures. The
check fails when the text is no longer on that line, so a moved line must
be listed again. Only code that no input can reach is excluded: a defensive
``default`` of a case whose items already name every reachable value, and a
clamp that the arithmetic cannot trigger, with the bound in the reason. No
whole file is excluded, and the RTL carries no ``coverage_off`` pragma.

Results
-------

The figures below were measured by ``make coverage`` on seed 1 with the
four exclusions of ``dv/coverage/exclusions.txt``, on the design as it
stands. The builds and runs took 45 minutes on 3 jobs.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Unit
     - Lines
     - Branches
   * - ``pcpm_in``
     - 41 of 41 (100%)
     - 62 of 62 (100%)
   * - ``pcpm_rsmp``
     - 409 of 411 (99.5%)
     - 201 of 202 (99.5%)
   * - ``pcpm_nco``
     - 172 of 172 (100%)
     - 137 of 137 (100%)
   * - ``pcpm_mf``
     - 513 of 513 (100%)
     - 508 of 508 (100%)
   * - ``pcpm_ssp``
     - 213 of 213 (100%)
     - 75 of 75 (100%)
   * - ``pcpm_vit``
     - 176 of 176 (100%)
     - 149 of 149 (100%)
   * - ``pcpm_srch``
     - 205 of 205 (100%)
     - 130 of 130 (100%)
   * - ``pcpm_sync``
     - 174 of 174 (100%)
     - 189 of 189 (100%)
   * - ``pcpm_fs``
     - 209 of 209 (100%)
     - 104 of 104 (100%)
   * - ``pcpm_reg``
     - 259 of 259 (100%)
     - 139 of 140 (99.3%)
   * - ``pcpm_qm``
     - 148 of 148 (100%)
     - 105 of 105 (100%)
   * - ``pcpm_cap``
     - 62 of 62 (100%)
     - 61 of 61 (100%)
   * - ``pcpm_rst_sync``
     - 7 of 7 (100%)
     - 3 of 3 (100%)
   * - Total
     - 2,588 of 2,590 (99.9%)
     - 1,863 of 1,865 (99.9%)

``pcpm_top`` and ``pcpm_ram_sp`` hold only instances and continuous
assignments, which carry no line or branch points. All 67 cover points
were hit. Four rows failed: ``top_e2e_fill``, ``top_e2e_alt``,
``top_e2e_zero`` and ``top_e2e_alt_symbols``, the cold starts on periodic
payloads listed in ``dv/known_issues.txt`` under their own names. They
wrote no coverage data, so the figures come from the other rows. No row is
listed as failing under Verilator alone.

Remaining gaps
--------------

The points below were not reached and are not excluded, because no
bound was shown that makes them unreachable.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Line
     - Reason
   * - ``rtl/pcpm_rsmp_cic.v:216``
     - Positive clamp of the CIC output. The negative clamp is reached,
       but no test drives the scaled CIC output above full scale.
   * - ``rtl/pcpm_reg.v:609``
     - The ``else`` arm of the CAP_DATA wait state, taken only when the
       capture memory gives no word in the wait state, which would need
       its reset to come in the clock after the request. No test does
       that.

The cross-check stimulus writes each strobe at most once per time step.
Verilator 5.052 commits two nonblocking writes of one variable from one
process in the order of their text, not of their execution. A strobe
dropped at the end of a loop body and raised again at the top of the next
pass therefore stays low, and the words it carries are lost. This made
``xcheck_in`` at all three sample widths and ``xcheck_ssp`` fail under
Verilator alone. The RTL plays no part in it.

Formal proofs
=============

``make formal`` runs every proof in ``dv/formal``, one folder per proof
with its ``.sby`` file and a formal wrapper, through ``scripts/formal.py``,
with a wall-clock limit of 300 seconds per proof. The wrapper holds the
auxiliary registers of the proof and its assumptions about the unit's
neighbours, and is bound into the unit or instantiates it, so the RTL
carries nothing for the proofs. A proof passes only when its own status
reads PASS. A failed, unknown or timed-out proof, a missing status and an
elaboration error each fail the target, unless ``dv/known_issues.txt``
lists the proof as ``formal:NAME``, in which case it is printed with its
reason and not counted, as a known test failure is. The script prints one
line per proof with its mode, bound, result and run time, and closes with
``formal: N passed, N failed``.

Yosys accepts immediate assertions and single-expression clocked
assertions only, so each property is written in that form for the proof,
and again as a concurrent assertion in the unit's bound checker, which runs
in every simulation of the unit and of the top. Where a property needs the
history of a port, the wrapper keeps it in registers of its own.

Interfaces and memories
-----------------------

The proofs of the interfaces and memories are listed below. Each reads
the RTL with Yosys's SystemVerilog front end, models the asynchronous
resets with ``async2sync`` and runs k-induction in SymbiYosys with the
Yices solver. Every one is unbounded, and "induction, k = N" gives the
depth of the inductive step. Each
proves the unit at its full size. The FIFO and the capture memory follow
one symbolic word number or address, which the solver picks freely, so the
proof covers every word and every address at once.

.. list-table::
   :header-rows: 1
   :widths: 30 10 14 32 14

   * - Property
     - Unit
     - Proof
     - Concurrent twin in the bound checker
     - Result

   * - Every word written to the FIFO leaves it exactly once, whole and in
       write order, under any ``m_axis_tready`` pattern, overflow, cut and
       soft reset
     - ``pcpm_fs``
     - ``fs_fifo``, induction, k = 4
     - ``pcpm_fs_chk``: ``a_word_order``
     - proved
   * - The FIFO count equals the words written less the words sent and
       never exceeds 256, and no write meets a full store
     - ``pcpm_fs``
     - ``fs_fifo``
     - ``pcpm_fs_chk``: ``a_count_match``, ``a_count_bound``,
       ``a_write_has_room``
     - proved
   * - Every packer byte outside a cut is either held or counted by
       ``fs_ev_drop_byte``
     - ``pcpm_fs``
     - ``fs_fifo``
     - ``pcpm_fs_chk``: ``a_byte_kept_or_counted``
     - proved
   * - Every written frame opens with ``tuser`` right after a ``tlast``,
       and so does every frame on ``m_axis``
     - ``pcpm_fs``
     - ``fs_fifo``
     - ``pcpm_fs_chk``: ``a_frame_opens_closed``, ``a_user_opens``
     - proved
   * - A held frame always has its close pending. A cut writes the held
       byte with ``tlast``, and a held last byte is written with ``tlast``
       in the next clock
     - ``pcpm_fs``
     - ``fs_fifo``
     - ``pcpm_fs_chk``: ``a_close_pending``, ``a_cut_closes``,
       ``a_last_flushed``
     - proved
   * - The packer sends each frame as a first byte, later bytes and a last
       byte, stays busy until its last byte, and a frame that no cut ends
       holds exactly F/8 bytes
     - ``pcpm_fs``
     - ``fs_pack``, induction, k = 4
     - ``pcpm_fs_chk``: ``a_pack_first_opens``, ``a_pack_busy``,
       ``a_pack_frame_bytes``
     - proved
   * - ``m_axis_tvalid`` and the payload are held while stalled, and
       ``m_axis_tvalid`` is low in the chip reset
     - ``pcpm_fs``
     - ``fs_fifo``
     - ``pcpm_fs_chk``: ``a_valid_held``, ``a_payload_held``,
       ``a_idle_in_reset``
     - proved
   * - ``s_axis_tready`` is low in reset, low for exactly 3 clocks after
       each transfer and high otherwise, whatever ``s_axis_tvalid`` does
     - ``pcpm_in``
     - ``in_axis``, induction, k = 4
     - ``pcpm_in_chk``: ``a_ready_in_reset``, ``a_pace_hold``,
       ``a_ready_idle``
     - proved
   * - The APB response (``pready``, ``pslverr``, ``prdata``) is low in
       the chip reset and outside a completing access phase, ``pslverr``
       comes only with ``pready`` and an erroneous read returns zero
     - ``pcpm_reg``
     - ``reg_apb``, induction, k = 4
     - ``pcpm_reg_chk``: ``a_response_in_reset``, ``a_response_low``,
       ``a_ready_in_access``, ``a_error_on_completion``,
       ``a_error_reads_zero``
     - proved
   * - A transfer set up out of reset has no wait state but for a CAP_DATA
       read, which has at most two. No transfer has more than three
     - ``pcpm_reg``
     - ``reg_apb``
     - ``pcpm_reg_chk``: ``a_wait_only_at_release``, ``a_wait_bound``
     - proved
   * - IRQ_STATUS takes every event and every W1C write of the cycle
       before, and an event beats a W1C clear of the same bit
     - ``pcpm_reg``
     - ``reg_apb``
     - ``pcpm_reg_chk``: ``a_irq_status_next``, ``a_w1c_event_wins``
     - proved
   * - An armed commit is loaded at the end of the first cycle from A+1 on
       with a symbol boundary, the soft reset, IDLE or the expired timeout,
       and at no other time. A second COMMIT write while one is pending is
       absorbed
     - ``pcpm_reg``
     - ``reg_commit``, induction, k = 4
     - ``pcpm_reg_chk``: ``a_commit_at_boundary``, ``a_commit_pending``
     - proved
   * - Every active copy changes only with the commit strobe, and all of
       them then take the shadow values of the load cycle
     - ``pcpm_reg``
     - ``reg_commit``
     - ``pcpm_reg_chk``: ``a_active_held``, ``a_active_loaded``
     - proved
   * - A CAP_DATA read returns the last word taken for its address, also
       when that word still waits in the write register, and with a new
       strobe in any cycle after the read
     - ``pcpm_cap``
     - ``cap_port``, induction, k = 4
     - ``pcpm_cap_chk``: ``a_read_last_taken``
     - proved
   * - A word is never taken while the write register still waits, and a
       write waits at most one cycle behind a read
     - ``pcpm_cap``
     - ``cap_port``
     - ``pcpm_cap_chk``: ``a_no_overwrite``, ``a_take_reaches_ram``
     - proved
   * - A transfer set up in the chip reset completes in the first clock
       after the release, and a CAP_DATA read among them is refused
     - ``pcpm_reg``
     - ``reg_apb_release``, induction, k = 4
     - ``pcpm_reg_chk``: ``a_release_one_wait``,
       ``a_early_cap_read_refused``
     - proved
   * - The datapath reset is low while the chip reset is, and leaves it
       at the same edge, whichever way the first synchronizer stage
       resolves a release of ``rst_n``
     - ``pcpm_rst_sync``
     - ``reg_apb_release``, induction, k = 4
     - ``pcpm_rst_chk``: ``a_dp_in_chip_reset``, ``a_dp_release_with_chip``
     - proved

Each proof assumes only what the neighbouring unit or the host guarantees.
These assumptions are listed below.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Proof
     - Assumptions
   * - ``fs_fifo``
     - The packer sends a frame as a first byte, later bytes and a last
       byte, holds ``pack_busy_s8`` high until its last byte and forgets
       its frame at a cut. The next frame may start in the clock after a
       last byte, where the FIFO flushes the held last byte and takes the
       first byte of the next frame (``a_flush_takes_next`` of
       ``pcpm_fs_chk`` in simulation). ``fs_pack`` proves these rules. The
       chip reset is free after the first clock.
   * - ``fs_pack``
     - The frame state machine starts a frame on a bit while the packer
       holds no frame (``a_start_when_idle`` in simulation), keeps L
       between 16 and 64 and F a multiple of 8 of at least 64, and changes
       them only in the clock after a cut, since a commit is a cut.
   * - ``in_axis``
     - None but a reset in the first clock. ``s_axis_tvalid``, the data and
       every setting are free.
   * - ``reg_apb``, ``reg_commit``
     - The host keeps the APB4 requester rules: an access phase follows
       its setup phase and holds the request until ``pready``. The chip
       reset holds the datapath in reset. Events, the symbol boundary and
       the acquisition state are free.
   * - ``reg_apb_release``
     - As ``reg_apb``, with both resets taken from ``pcpm_rst_sync`` wired
       as in the top, from a free reset pin. The first synchronizer stage
       is a cut point: 0 while the pin is low, either value after the edge
       that ends the cycle of the release, and 1 from the next edge on. The
       proof asserts that the datapath reset is low with the chip reset and
       rises at the same edge; a copy with one synchronizer per reset, each
       with its own first stage, fails it at step 3.
   * - ``cap_port``
     - The register block raises ``reg_cap_rd_req`` only in IDLE or DONE
       and at least four cycles apart. The macros start with any contents,
       and their read register takes any value in a write cycle.

``make formal`` with ``JOBS=2`` proved the seven proofs above on the
design as it stands. ``reg_apb_release`` first failed on a CAP_DATA read
set up in the chip reset, which the register block served with three wait
states. It is now refused in the first clock after the release, and the
case stays in ``unit_reg_cap_reset``. The twins ran in the unit,
cross-check and top-level rows of ``dv/tests.list`` in the simulator and
in the unit testbenches of ``pcpm_reg``, ``pcpm_cap`` and ``pcpm_fs``
under Verilator.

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
   * - pcpm_qm
     - 1
     - yes
   * - pcpm_cap
     - 1
     - yes

Thirty faults are in the table. Rows M04 to M06 and M22 left it
because the lines they were drawn on were removed with the FLL and the
noncoherent search metric, M29 to M32 were drawn to make up the shares
of ``pcpm_nco`` and ``pcpm_ssp``, M33 is the share of ``pcpm_cap`` and M34
that of ``pcpm_qm``. M13 left it when the frame packer was rewritten to
follow the state machine, and M35 was drawn to make up the share of
``pcpm_fs``. M12 left it when the STATUS fill line changed for the new
bits, and M36 was drawn to make up the share of ``pcpm_reg``. M02 and M07
are waived. An unbounded proof of M07 from reset was tried and did not
close. Both change a reset value with no effect at
the unit's ports, but neither a kill nor a completed proof was found for
them.
The equivalence proof of the runner is Yosys's equivalence cells with
simple and inductive steps, which is sound but does not close when the
mutated state differs from the original for a while. ``pcpm_srch`` has no
share of the thirty yet.

Not run yet
===========

The following checks of the requirements are not run by any target yet:
place and route, equivalence of the whole top, and
gate-level simulation of the netlist. The Eb/N0 estimate of the hardware
chain is run by ``make ebn0`` on one seed only, and commits in TRACK are
timed at 30 dB Eb/N0 on one seed each. The floating-point
acquisition analysis of the model (``make analysis``) has no clock error
and no averaged frequency at TRACK, so it no longer describes the
design. The NCO cross-check streams carry no FLL increments.

Known issues
============

Failing tests and unmet checks are listed in ``dv/known_issues.txt``, one
line each: the name, the figure the check gives now, and the reason. A
simulation row of ``dv/tests.list`` is listed under its own name (a proof,
a mutant or a coverage row under its ``formal:``, ``mutant:`` or
``coverage:`` name) with the figure ``-``, and is reported but not counted
while it fails. The scripts of the use-case targets (``make acq-trials``,
``make ber-hw``, ``make ber-impair`` with its runs at other rates and
seeds, and ``make ber-coast``) name each judged set, for example
``acq:relock:pair0``, ``ber-hw:pair0:seed3`` (``:reference`` for the row
at the float point), ``ber-impair:pair1``, ``ber-impair:long:pair2`` or
``coast:pair0:seed1``, and waive a listed set only down to its figure:
``38/40`` (at least 38 passes of a set of exactly 40 trials), ``2.16x``
(the pooled bad-input BER at most 2.16 times clean), ``0.45dB`` (the loss
from the row's two points at most 0.45 dB) or ``lost<=3`` (at most three
losses of lock and no other failed check; the BER ratio of a bad-input
run that lost lock is not compared, and in ``make ber-coast`` a payload
may read above its line only where bits were missed while lock was lost).
A worse result, another kind of miss, or a figure of ``-`` on such a set
fails the target. A listed check that meets its target prints the note
"listed set passes", as a listed simulation row that passes does, and its
line is then taken out; a result better than the figure prints a note to
update the line. Each line states its figure once, as it stands now; how
it came about is in the history of the list. The shared reader of the list
has a self-test that feeds the judging made-up results (``--self-test``).
Lines of other names (``model:``, ``sync:``, ``fs:``, ``interface:`` and
the like) record weaknesses that no script judges.
Further weaknesses found by reasoning are listed below.

* On seed 2 of ``make ber-hw``, frames 6 to 10 after frame lock carry
  24 to 40 bit errors each and pair {4/16,5/16} reads 1.49e-3 at its float
  point + 0.4 dB. NCO_FREQ read during the count is 5.5e-4 cycles per
  symbol off the channel's offset at frame LOCK and takes about 3,000
  symbols to settle, and these frames carry half of the run's errors. The
  residual is above the pull-in range of the tracking PLL gains (about
  K_p/32, 3e-4 cycles per symbol). Counted from 3,000 symbols after lock,
  the same run reads 7.5e-4.
* Later in the BER runs single frames carry 36 to 54 bit errors, where the
  float detector's worst frame in 400 frames at the same points carries 15
  to 29. The fixed-point chain with ideal synchronization shows one such
  event (50 errors within 140 bits, pair {5/16,6/16}, seed 1), so part of
  it is the fixed-point detector's own. With one error event worth up to
  2.5e-4 of BER, 200,000 bits per point give a wide spread between seeds.
* The emulation tests learn the frame state by polling STATUS every 2
  symbols. A return from CHECK to SEARCH a whole frame after the CHECK
  entry is taken as a missed check, and any other return as a restart of
  the decoded stream, which the ports do not show.
* The bad-input target compares with the clean BER at the float model's
  1e-3 point, where the bad input adds 1.4e-3 to 1.5e-3 even with ideal
  DC removal and ideal blanking, 2.36, 2.95 and 2.16 times the clean BER
  over 400 bursts per pair (``analysis_bursts.py``), so no receiver of
  this kind stays within twice the clean BER there.
* A cut of an open frame acts at once while the byte packer runs 64 bits
  behind, so up to 8 bytes of a frame that has fully arrived are lost to a
  cut.
* The AGC needs over 4,000 symbols to settle from a -20 dB step at the
  default decay shift.
* The Eb/N0 estimate of pair {4/16, 5/16} falls further below the channel
  as Eb/N0 rises, from -0.1 dB at 7.43 dB to -0.56 dB at 11.93 dB, so the
  1 dB margin is thinnest at the top of the span.
* Consecutive Eb/N0 estimates often agree to the last Q8.8 step, and
  ``top_qm_ebn0_level`` gave the same three estimates on two seeds. The
  estimate may be coarser than its register format.
* With the shortest window (2^8 symbols) single estimates scatter beyond
  1 dB: ``top_qm_ebn0_k8`` (pair {9/16, 10/16} at 7.0 dB) read errors of
  -1.19 dB and +1.24 dB on seeds 4 and 5. The interface specification
  bounds a single window of 2^8 or 2^9 symbols to 2.5 dB, three standard
  deviations of the model's window error, and the row judges each window
  against that. One Eb/N0 point of one pair is a thin test of a bound
  taken from the model over every pair and the whole span.
* The YON, LOOP_ERR and NCO_FREQ taps, and the RSMP and DEROT taps with
  the loops running, are checked for plausibility only, not word by word
  against a model.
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
* The verify thresholds and the loss level follow the on-time amplitude
  learnt in TRACK (loops chapter, section 4.9), but the acquisition after
  IDLE, a restart or a commit verifies at the reference amplitude of the
  pair. The AGC levels the wideband input, so at high sample ratios the
  statistics of that first acquisition still shrink with the share of
  noise in the level (the 0.5 Msym/s trial).
* ``tb_x_mf`` drops ``vit_tent_valid`` at the end of a request row with no
  idle clock after it. Two adjacent request rows would lose the second
  request under Verilator (section Remaining gaps). The present streams
  hold no adjacent request rows.
