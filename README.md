# Phecda-CPM

Phecda-CPM is a single-channel multi-h CPM telemetry demodulator IP block in
Verilog-2005. It takes complex baseband samples on an AXI4-Stream port and
delivers frame-synchronized bytes on another, with an APB4 register port and
a level interrupt. It handles quaternary 3RC signals with the index pairs
{4/16,5/16}, {5/16,6/16} and {9/16,10/16} and runs from one 575 MHz clock
(ASAP7), with samples, symbols and bits on enables.

```
             +---------+   +-----------+   +----------+   +---------+
 s_axis ---->| pcpm_in |-->| pcpm_rsmp |-->| pcpm_nco |-->| pcpm_mf |--+
 (I/Q)       | DC, AGC,|   | CIC, HB,  |   | NCO, PLL,|   | 32 corr.|  |
             | blanker |   | Farrow    |   | tilt     |   | + E/L   |  |
             +---------+   +-----------+   +----------+   +---------+  |
                  ^             ^  timing      ^ phase,        ^        v
                  | DC freeze   |  corr.       | frequency     | tent. +----------+
             +-----------------------------------------+   +---------+ | pcpm_ssp |
             |               pcpm_sync                 |<--| pcpm_vit|<| rotations|
             | timing loop, lock detectors, acquisition|   | 2 x 16- | | branch   |
             +-----------------------------------------+   | state   |>| metrics  |
                  ^ dwell results                          | ACS, TB | +----------+
             +-----------+                                 +---------+      |
             | pcpm_srch |<------------- rotation banks ---------|------------+
             +-----------+                                       |
                                                                 v
 m_axis <------------------ pcpm_fs (dibit map, frame sync, FIFO)
 (bytes)                    pcpm_qm (Eb/N0 estimate, PN tester) <-- Y_on, symbols
                            pcpm_cap (4,096-word capture at a selected tap)
 APB4 <---> pcpm_reg (registers, commit, interrupt, counters, capture port)
```

## Features

- Tilted-phase detector with frequency-pulse truncation to L'=2 and a
  four-way state-space partition: 16 states, 32 matched filters on 8
  time-shared complex multipliers, survivor phase fed back into the branch
  metrics, two index-phase hypotheses resolved by metric.
- Block traceback of depth 32 to 96 in a one-port 256 x 32 RAM, with a
  tentative decision at depth 1 to 4 for the loops. Path metrics of 22
  bits keep the modulo compare exact over the symbols that a timing slip
  of the acquisition leaves out.
- DC removal by the input mean, or by a constant-modulus estimate while
  the two differ by more than 1/8 of the rms level, held from PLL on,
  digital AGC and impulse blanking with level-step detection and a
  clipped-run detector on the converter's rail (a run of samples with I
  and Q both at full scale starts a blanking run, the DC estimate and gain
  held across it); input pacing to one sample per 4 clocks. The blank flag
  travels with each sample through the resampler, and a symbol whose
  matched-filter span holds a blanked sample updates no loop, lock
  detector, acquisition statistic or Eb/N0 moment. After a blanking run
  the loss statistic floors the next verify increments at its level while
  the verify trellises find the phase again.
- CIC decimation by 1 to 64, half-band filter (bypass, decimate by 2, or
  filter at the input rate) and a cubic Farrow interpolator that can emit two
  outputs for one input.
- Carrier NCO with a decision-directed PLL whose shifts narrow in steps
  in TRACK, and an early-late timing loop whose error is taken along a
  running mean of the on-time correlations, so that a carrier phase error
  does not read as timing error. An information gate on the decided
  symbols lets the timing loop coast through periodic payloads on a long
  mean of its integrator, and while it is closed the lock detectors and the resolver
  reports hold their state.
- Carrier, timing and trellis lock detectors, and an acquisition
  controller whose coarse and fine frequency search runs 16 small trellises
  under a grid of frequency offsets (`pcpm_srch`), with coarse and fine
  dwells of 160 and 128 symbols. Loss of lock in TRACK is judged by a
  clipped mean of the search unit's verify increments against thresholds
  scaled to the signal amplitude learnt in TRACK, whose late-flag and
  false-loss rates are computed from measured increment laws. The mean
  over 192 symbols counts only while a 64-symbol mean of the on-time
  magnitude shows the signal gone, and the mean over 512 symbols counts
  whatever the magnitude, so a stretch of poor decisions on a held lock
  is not taken for a dropout. Outside
  TRACK the verify windows and the lock thresholds follow the signal's
  share of the AGC level, clamped to a floor set by the committed input
  ratio, and equal their registers at 5 input samples per symbol and
  below. Frequency and timing checks at the end of VERIFY restart a
  drifting window once, and a window after a restart that moved the
  frequency four times the limit ends the round. A loss restores a
  64-symbol mean of the timing integrator, whose loop runs in LOST only
  for a young lock still pulling in its acquisition error, and a LOST
  timeout of a young lock clears the loop for the next search. The PLL narrows in
  gear steps from the first update in TRACK, ki by one on the first two
  steps and by two after. When frame sync has searched a whole frame of
  TRACK without finding its pattern, the controller steps the symbol
  timing 1.5 samples later and settles again through PLL and VERIFY, and
  if that fails moves it to a third of a symbol before the first step's
  start, which takes a lock on the fill (+1, +3, -1, -3) off its false
  timing points (TIM_INFO bit 12, off while the PN tester runs). When the
  decided stream shows that the lock is a whole multiple of Rs/128 off the
  carrier, the first such step moves the NCO by that error instead, and
  so does a frame lock held back at such an alias whose last two sync
  matches carried bit errors. PLL and VERIFY after that step hold the new
  word.
- Programmable dibit map, 16- to 64-bit frame sync with error tolerance and
  flywheel, 256-entry output FIFO in which every started frame ends with
  `tlast`. After a cold start or a relock the first frame is delivered once
  the payload is seen to fix the symbol timing (a quarter of its bits
  differ from those two symbols earlier, and an eighth lie on symbols that
  step by two indices or more), is not read as a carrier alias, and, when
  it repeats every eight symbols, after an exact sync match that no other
  window of its frame equals. A window that matches the pattern with
  fewer bit errors than the lock's own matches replaces the candidate.
  From then on every frame in LOCK
  and FLYWHEEL is delivered, whatever its payload, once a sync check at
  the lock's position has matched (a lock without checks, or after a
  dropout, waits for one). Writes that would leave
  a frame shorter than the sync pattern plus 40 bits are refused with
  PSLVERR.
- Shadow registers committed at a symbol boundary, W1C interrupts, event
  counters with snapshots.
- Eb/N0 estimate from the moments of Y_on over 2^8 to 2^16 symbols, with
  a per-pair bias table and no divider, and a self-synchronizing PN tester
  with a programmable LFSR of up to 31 bits and 48-bit counters, whose
  search counts matches only after a full LFSR length of received bits.
- One reset synchronizer for the chip reset, with the datapath reset
  derived from it and the soft reset.
- 4,096 x 32 capture memory in two macros at one of seven taps, with
  software, lock, loss, frame-lock and impulse triggers, a post-trigger
  count and an indirect read port.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | ports, resets, registers, collision rules |
| `doc/architecture.rst` | microarchitecture, unit interfaces, per-unit chapters in `doc/arch/` |
| `doc/design_review.rst` | review findings, fixes and the tests that cover them |
| `doc/verification.rst` | test plan, formal proofs, cover points, mutation table, known issues |
| `doc/signoff.rst` | layout, equivalence and netlist test flow and results |
| `sw/pcpm_regs.h` | register header for software |
| `tools/README.rst` | the simulator and synthesis tools, versions and steps |

## Build and test

The test command is `make ci`, which runs `lint`, `test`, `elab`,
`formal`, `mutants` and `coverage`. The tool commands are in `tools/`, and `.ci/run`
installs the Python and Debian packages the checks use before running
`make ci`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the top at sample widths 16, 14 and 12 |
| `make test` | register header check, model self-test, every simulation in `dv/tests.list`, then `ber-hw`, `ber-impair`, `acq-trials` and `ebn0` |
| `make elab` | synthesis front end: no latch, loop, undriven or multiply driven net |
| `make formal` | every SymbiYosys proof in `dv/formal/`, one folder each, by k-induction, PDR or a stated bounded depth |
| `make coverage` | every simulation of `dv/tests.list` in Verilator: line and branch coverage of `rtl/` against 90%, and the test plan's cover points |
| `make mutants` | one-line RTL faults of `dv/mutants/mutants.tsv` on copies of the tree |
| `make model` | self-test of the NumPy reference model |
| `make ber-model` | float BER references of the model, 200,000 bits per point |
| `make analysis` | model analyses of the FLL, phase search, Farrow folding, the trellis-scored acquisition and its clock-error drift, periodic and framed payloads, blanked and clipped bursts, AGC settling and the hold test |
| `make ber-hw` | top-level BER at the float model's 1e-3 point and 0.4 dB above, per index pair, on seeds 1 to 3, with the loss of lock of every row judged |
| `make ber-hw-long` | the same on seeds 4 to 6; outside CI |
| `make test-ratio` | the long BER rows at 288 input samples per symbol (dv/tests_ratio.list); outside CI |
| `make ber-impair` | top-level BER at the float model's 1e-3 point on seeds 1 to 3, clean and with clipping at the converter's rail, DC offset and impulse bursts, with the losses of lock over all bursts |
| `make ber-impair-mid`, `make ber-impair-long` | the same at 16 samples per symbol, and over seeds 1 to 24 (at least 480 bursts per pair); outside CI |
| `make ber-coast` | top-level BER and losses of lock at the float model's 1e-3 point on random frames alternating with long stretches of fill bytes 0x00, 0xFF, 0x55 and 0x33, seeds 1 to 3; outside CI |
| `make hold-hw` | top-level increments of the loss statistic against the model's laws, and the late-flag and false-loss rates computed from them; outside CI |
| `make ted-periodic` | model S-curves and closed-loop hold of the timing detector on the periodic payloads that frame sync releases; outside CI |
| `make acq-trials` | seeded cold starts at 30 dB and at the threshold Eb/N0, dropouts, noise alone and corner cases at the top level (sets in `doc/verification.rst`) |
| `make ebn0` | top-level Eb/N0 estimate in 0.5 dB steps over each pair's float BER 1e-2 to 1e-6 span |
| `make synth` | synthesis of the top, or of one unit with `UNIT=name`, at the ASAP7 slow corner |
| `make synth-margin` | the same with the clock period cut by 10% (1565 ps), to show the margin kept for placement and wires |
| `make pnr` | synthesis with the units kept as modules, then place and route of the whole top under the stock OpenROAD flow on ASAP7 at both corners, and the report check (cells, area, utilization, slack and total negative slack per corner, hold buffers, DRC, unrouted nets); outside CI |
| `make equiv` | equivalence of each routed unit with its RTL, and of the top with its units as boxes; outside CI |
| `make gate-sim` | one top-level end-to-end test on the routed netlist with the kit's cell models, started from X; outside CI |

## Measured results

Each figure below names the make target that measured it. The figures of
`make ci` were taken by one run of `.ci/run` on the design as it stands, in
a fresh clone with an empty HOME on an otherwise idle 8-core machine, at
seed 1 unless the row says otherwise, and that run passed. Rows that name
another run or an earlier design say so.

| Result | Value | Target |
|---|---|---|
| Simulations, unit, model cross-check and top level | 259 rows pass; 25 listed known issues (dv/known_issues.txt): the fill cold starts that miss the bound (accept_cold_fill_bound_idx0 and idx2 at zero offset, 9 of the 15 rows at -1.9%, -Rs/64, +0.7%, +Rs/64 and +1.9% of Rs, and three draws of the fill_bound_clean set), the periodic cold starts that the specification does not deliver (top_e2e_alt, top_e2e_zero, top_e2e_alt_symbols), top_e2e_dropout, top_e2e_d4_hyp_b, four early dropouts that relock late (top_relock_early_idx1_s15, top_relock_very_early_s42, _s46 and _p2_s44) and two cold starts on the bad-input channel that lose lock (top_badin_filed_idx1_s109 and _s121) | `make test` |
| Formal proofs, each with its SVA twin in a bound checker | 13 pass: 11 unbounded by k-induction (output FIFO and packer, sample-input handshake, APB4 rules and W1C race, commit, reset release with the synchronizer's first stage free to resolve either way, capture port, traceback RAM schedule at every depth, matched-filter buffer, NCO and timing integrators); the path-metric spread with alternating and with one lost symbol bounded to depth 18 only | `make formal` |
| Mutants, 30 drawn across the units | 27 killed, 1 proved equivalent, 2 waived with their reasons | `make mutants` |
| Lint at sample widths 16, 14 and 12, elaboration | clean | `make lint`, `make elab` |
| Line and branch coverage of `rtl/` (target 90% each, and every cover point) | 99.8% of lines (3,223 of 3,231) and 99.4% of branches (2,486 of 2,501), 4 exclusions with their reasons, 73 of 73 cover points (12.5 minutes on 8 jobs) | `make coverage` |
| `.ci/run` time (targets: half an hour on 8 cores, 150 CPU-minutes, under 100 minutes on 2 cores) | 24.4 minutes of wall time and 168 CPU-minutes in a fresh clone with an empty HOME on an 8-core machine idle but for two documentation edits (test 9.9 minutes and 64.9 CPU-minutes, coverage 12.5 and 97.8, formal 1.7 and 4.3); over the aim of 150 CPU-minutes; the 2-core time was not measured (at 168 CPU-minutes it cannot be under 84 minutes) | `.ci/run` |
| Float 16-state detector, Eb/N0 at BER 1e-3, pairs {4,5}, {5,6}, {9,10}/16 | 9.13, 8.00, 5.78 dB (earlier run, model unchanged) | `make ber-model` |
| Gap of that detector to 256-state MLSD at BER 1e-3 (printed, not enforced) | 0.60, 1.28, 1.93 dB | `make ber-hw` |
| Implementation loss at BER 1e-3, all loops closed, 1% offset, 100 ppm, 200,384 bits per point, seeds 1, 2, 3 (target under 0.4 dB, no loss of lock in any row) | {4/16,5/16}: 0.09, 0.03, 0.41 dB (seed 3 misses, known issue); {5/16,6/16}: -0.04, 0.04, 0.20 dB; {9/16,10/16}: 0.26, 0.36, 0.39 dB; no loss of lock in any of the 18 rows, reference rows included | `make ber-hw` |
| The same on seeds 4 to 6 | {4/16,5/16}: 0.28, 0.32, 0.24 dB. {5/16,6/16}: 0.12, -0.08, -0.07 dB. {9/16,10/16}: 1.03, -0.01, 0.44 dB (seeds 4 and 6 are known issues). No loss of lock in any of the 18 rows. Run on the design of commit 12b5c00. Seed 7 of the last pair read 0.46 dB on an earlier design and was not run again | `make ber-hw-long` |
| BER with 10% clipping at the converter's rail, DC offset and 20 dB 50-sample bursts every 5,000 symbols, against clean, same seed, bits and noise, seeds 1 to 3 pooled (target at most twice, no loss of lock) | 2.16, 2.78 and 1.86 times, no loss of lock over 188 bursts; 14.1, 18.3 and 13.2 bit errors added per burst; the first two pairs are known issues | `make ber-impair` |
| Float 16-state detector with ideal synchronization and ideal blanking of the same bursts, on the top-level channel, 400 bursts per pair | 2.36, 2.95 and 2.16 times clean | `make analysis` |
| The same over seeds 1 to 24 (target no loss of lock) | not run on this design; on the design at the start of this version 1, 3 and 1 losses of lock over 486, 480 and 480 bursts (known issues) | `make ber-impair-long` |
| Random frames alternating with 4,096-symbol stretches of fill bytes 0x00, 0xFF, 0x55 and 0x33 at the float 1e-3 point, seeds 1 to 3 (target no loss of lock, BER within the loss target) | {4/16,5/16}: no loss of lock in 3 runs, every class under its line. {5/16,6/16}: 1 loss of lock on seed 3 in fill 0x55, and fill 0x55 of seed 2 above its line. {9/16,10/16}: 1 loss of lock on each seed, at the symbols of the design before (known issues). Run on the design of commit 12b5c00 | `make ber-coast` |
| Cold starts framed within 6,000 symbols at 30 dB, 40 per pair, 2% offset with a Doppler ramp, 100 ppm (target 38 of 40) | 40, 40 and 40 of 40 | `make acq-trials` |
| Cold starts with frame-synced data within 6,000 symbols at the float BER 1e-3 Eb/N0, 40 per pair, offset within 2% with a ramp, +-100 ppm, random timing, phase and payload start (target 38 of 40) | 40, 40 and 40 of 40; frame lock median 2,175 symbols on each pair, worst 4,220, 4,729 and 3,193 | `make acq-trials` |
| The reference model on the same channel, 200 seeds per pair (target 98%) | 189, 196 and 199 of 200 at the dwells of the design with the gear steps before their last change (known issue) | `make analysis` |
| 500-symbol dropouts in TRACK at the same Eb/N0, 40 per pair (target every trial: loss flagged within 256 symbols, frame-synced data within 3,000 of the return) | 40, 40 and 40 of 40; loss flagged at worst after 183, 190 and 202 symbols, frame-synced data at worst 2,180, 2,145 and 2,137 symbols after the return | `make acq-trials` |
| The same with the dropout 185 to 426 symbols after the entry into TRACK, 48 per pair | 48, 47 and 48 of 48 (seed 15 of pair {5/16,6/16} misses, known issue), every loss flagged within 207 symbols, frame-synced data at worst 2,387, 2,859 and 2,168 symbols after the return | `scripts/acq_trials.py --sets relock_early` |
| The same with the dropout 0 to 185 symbols after the entry into TRACK, 48 per pair | 46, 48 and 47 of 48 (seeds 42 and 46 of pair {4/16,5/16} and 44 of pair {9/16,10/16} miss, known issues), every loss flagged within 205 symbols, frame-synced data at worst 2,864, 2,807 and 2,344 symbols after the return; 48 of 48 on each pair at 30 dB | `scripts/acq_trials.py --sets relock_very_early relock30_very_early` |
| The same at 30 dB with the dropout 185 to 1,100 symbols after the entry into TRACK, 40 per pair | 40, 40 and 40 of 40, every loss flagged within 163 symbols, frame-synced data at worst 2,161, 2,207 and 1,635 symbols after the return; with 12-bit samples 40, 40 and 40 of 40 on the design before the timeout clear of every young lock and the frequency bound after a verify restart, not run again | `scripts/acq_trials.py --sets relock30_early`, with `--extra +define+SAMPLE_W=12` for 12 bits |
| 500-symbol dropouts at 30 dB, 32 per pair, 185 to 600 or 600 to 4,000 symbols after the entry into TRACK, offset within 2%, clock error within 100 ppm, on 16-bit and on 12-bit samples (target every trial) | 16 bits: 32, 32 and 32 of 32, frame-synced data at worst 1,350, 1,643 and 2,655 symbols after the return; 12 bits: 32, 32 and 32 of 32, at worst 2,279, 1,643 and 2,655; every loss flagged within 196 symbols | `scripts/acq_trials.py --sets relock30 relock30_w12` |
| Cold starts on the bad-input channel of the `top_badin_filed` rows, pair {5/16,6/16} at 7.87 dB and pair {9/16,10/16} at 5.85 dB, +1% offset, +100 ppm, seeds 151 to 190, 12,000 symbols each (target no loss of lock) | 40 and 40 of 40 hold lock, no loss of lock | `scripts/acq_trials.py --sets badin --pairs 1 2` |
| Cold starts at 160 and 288 input samples per symbol (CIC 20 and 36, half-band decimating, reset tracking shifts, DC estimator shift of the rate plan), each pair's float 1e-3 point + 0.4 dB as 9.54, 8.27 and 6.25 dB, +1% offset, +100 ppm, seeds 1 to 3 (target frame-synced data within 6,000 symbols) | 18 of 18 frame in time, the first good frame at 2,658 to 4,195 symbols; 4 starts deliver one frame with more than 1% of its bits wrong before the lock settles (known issue) | `top_ratio*` rows of `make test` with `--seed` (loops chapter, section 4.9) |
| BER at those ratios at the float 1e-3 point + 0.4 dB, 200,384 bits, seed 1 (target under 1e-3, 200 errors) | 160: 110, 58 and 94 errors; 288: 112, 56 and 388 errors, the last a miss (known issue); no loss of lock | top-level `+TEST=ber` runs of the loops chapter, section 4.9 |
| Loss statistic, late flag (over 256 symbols) per 500-symbol dropout and false loss of a good lock at the float 1e-3 Eb/N0 per hour at 28.75 Msym/s, from measured increment laws of 3 seeds per pair (design figures 0.1% and a few per day) | Default link: pair {4/16,5/16} 3.4e-4 to 6.6e-4 late and 0.038 to 0.225 false losses per hour (seed 3 misses, known issue), the other pairs at most 1.6e-4 late and 1.4e-4 false; the quiet flag adds under 6e-11 per dropout and the 512-symbol span under 2e-16 false losses per hour. At 4, 7.9 and 16 input samples per symbol with the rate plan: every late rate at most 5.8e-4, pair {4/16,5/16} at most 0.058, 0.084 and 0.048 false losses per hour (0.018, 0.018 and 0.0087 pooled), the other pairs at most 8.1e-5, every dropout flagged within 194 symbols (on the design of commit 12b5c00, before the quiet flag). At 16 a BER run of {5/16,6/16} loses lock once and a relock of {4/16,5/16} misses the relock bound (known issues). The model reads up to 1.04e-3 late on one seed of the first pair (known issue) | `make hold-hw`, `make hold-hw-ratios`, `make analysis` |
| Noise alone, 200,000 symbols, AGC running, 3 seeds per pair (target no TRACK, frame lock or byte) | none on any of the 9 runs | `make acq-trials` |
| First round failed on purpose (signal off for 2,400 symbols), 4 per pair, and the same at traceback depth 96 with a 64-bit pattern (target every trial) | 3, 4, 3 of 4 and 3, 3, 4 of 4 (known issues) | `make acq-trials` |
| Search started on the wrong hypothesis, 2 per pair; offset of 2.5%, 2 per pair | 6 of 6; 6 of 6 found | `make acq-trials` |
| Threshold cold starts at tentative depths 1 and 4, 4 per pair; at 0.5 Msym/s, 1 per pair | every trial | `make acq-trials` |
| Commits in TRACK (CIC factor, half-band mode, Farrow step, rate in mid-frame, index pair, bit map, sync pattern), from the COMMIT write to frame LOCK (target 6,000 symbols) | every `accept_commit_*` row relocks within the bound with every frame after the change right | `make test` |
| Periodic payloads (constant, alternating bit, alternating symbol) and fill after lock, 20,000 symbols each at offsets of 1%, zero and Rs/64, at +100 and -100 ppm and on a Doppler ramp, 30 dB | every frame delivered with every byte right, at least 38 per payload, no loss of lock | `make test` (`accept_patterns*`) |
| Cold starts on periodic payloads, every pair, 30 dB | no wrong byte; the fills with a line at zero frequency (0x02 at +Rs/64, 0x2A at -Rs/64, 0xD5 at +Rs/64 and the fill at zero offset, also at 0.5 Msym/s) are delivered right with the DC selection; the fill frames within the bound on 7 of the 18 fill rows across the acquisition range (known issues) | `make test` (`accept_cold_*`, `top_e2e_*fill*`) |
| Cold starts on the fill (+1, +3, -1, -3) without clock error at 13 offsets within 2%, 30 dB and no noise, each pair, under the reset sync pattern, and at 5 offsets with 16, 32 and 64-bit patterns at 0, 2 and the most allowed tolerated errors (target no frame wrong or wrongly framed) | 26, 26 and 26 of 26 under the reset pattern; 70, 70 and 70 of 70 over the patterns | `make acq-trials ACQ_SETS="fill_alias fill_alias_sync"` |
| Cold starts on the fill at an offset drawn within 2%, no clock error, random timing, phase and payload start, 20 per pair at 30 dB and the same draws without noise (target frame LOCK with TRACK within 4,594 symbols in 38 of 40, no wrong frame) | 13, 14 and 8 of 20 at 30 dB and 11, 13 and 6 of 20 without noise, no wrong frame (known issues) | `make acq-trials ACQ_SETS="fill_bound fill_bound_clean"` |
| Sync pattern emulation, periodic and at random positions | every frame delivered right; a candidate that passes CHECK is kept unless a window of its frames matches the pattern with fewer bit errors (interface specification, section 11.1) | `make test` (`top_e2e_emulate`, `accept_emulate*`) |
| Eb/N0 estimate against the channel, 0.5 dB steps over each pair's float BER 1e-2 to 1e-6 span, loops closed, offset and 100 ppm (target within 1 dB) | 33 of 33 points; worst -0.16, -0.29 and +0.20 dB | `make ebn0` |
| PN tester against the testbench's own error count at the BER 1e-3 points, 100,124 bits | equal on every pair | `make test` (`top_qm_pn_ber_*`) |
| Synthesis of the top at the ASAP7 slow corner | 280,557 cells, 68,741 registers, 51,007 um2, layout estimate met at 1739 ps with 6 ps and at 1565 ps with 13 ps to spare, on the RTL of commit 4172b0e | `make synth`, `make synth-margin` |
| Layout of the whole top with the units kept as modules, ASAP7, 1739 ps at the slow (WC) and fast (BC) corners, port delays on each corner's own tree, 50 ps hold margin, port drive and load (target every net routed, no router DRC violation, no negative setup or hold slack) | met on the RTL of commit 4172b0e: WC setup +50.8 ps, WC hold +69.4 ps, BC setup +550.8 ps, BC hold +4.8 ps, no negative total; 470,934 cells (62,299 um2, 50.8% of the core) with 140,289 hold buffers (hold repair capped at 60% of the cells), 0 router violations, 0 unrouted nets | `make pnr` |
| Equivalence of the routed netlist with the RTL, unit by unit | all 12 units, `pcpm_ssp` included, and the top with its units as boxes proved, on the layout above (RTL of commit 4172b0e) | `make equiv` |
| The routed netlist in the simulator from X with the kit's cell models, `e2e_idx0` | pass on the layout above (RTL of commit 4172b0e): every control output known at the reset release, 4 good frames and every byte right | `make gate-sim` |

The synthesis tool spends any spare time on area, so the slack at the real
period stays near zero and the margin is read from `make synth-margin`.
The sign-off flow and its settings are described in `doc/signoff.rst`.

## Known limits

The lines of `dv/known_issues.txt` give each item below in full.

- The input conditioning removes the input mean, and a constant-modulus
  DC estimate, which does not follow the spectral line that a periodic
  payload puts at zero frequency, while the two differ by more than 1/8 of
  the rms level after the gain. At the threshold Eb/N0, and more at high
  input ratios, noise still carries the constant-modulus estimate part of
  the way along such a line, and at 16 and 40 input samples per symbol the
  two follow it about as far, so the input mean stays selected. A line
  followed before PLL stays in the held estimate for the whole lock. The
  selection has no hysteresis, and on random data a large converter
  offset, a low DC shift or the wander of the input mean at high input
  ratios can change it, so such runs are not those of the input mean
  alone (design review, section 1.31).
- A cold start on the fill (+1, +3, -1, -3) does not always frame within
  the bound. The search cannot tell the right symbol timing from a
  period-four payload a third of a symbol away, nor the right frequency
  from one 1.56% of the symbol rate or more away. The frequency step
  corrects the second case within the bound. The timing step corrects the
  first from the early false point, and only by 4,992 symbols from the
  late one, but a lock whose first timing step the loop undoes keeps the
  false point, and a lock off in both frequency and timing can take more
  than 6,000 symbols. On pair {9/16,10/16} the index-phase resolver fails
  verify on this fill. Of the 18 fill rows across the acquisition range, 7
  frame within the bound at seed 1. A fill lock at a carrier alias, where
  the fill decodes as another payload of period four and the sync
  patterns within the tolerance, delivers nothing, and so does a payload
  that reads as such an alias at the right frequency (0xE4 on pair
  {5/16,6/16}) after a cold start or relock. No run delivered a wrong
  byte or a wrongly framed frame, also with a pattern that a fill window
  copies within the tolerance (`make test`, the `accept_cold_fill_alias_*`
  and `accept_cold_fill_copy*` rows, and the fill sets of the
  acquisition trials). By the design review's model, not run, a sync
  pattern that is itself a slice of the fill can still be delivered
  wrongly framed in frames of about 72 to 160 bits at 30 dB, and a fill
  copy can be locked and then flywheel wrongly framed frames about 1.5e-3
  of cold starts at a BER of 1e-2 (design review, section 1.44). Frames
  with fewer than 160 bits between sync patterns take no frequency step,
  and a lock held there at an alias keeps TRACK without frames. A dropout
  during a step is not flagged as a loss, and the link then relocks by a
  cold start.
- Twice the clean BER on the bad-input channel is out of reach at the
  float 1e-3 point for any receiver of this kind: the float detector with
  ideal synchronization, ideal DC removal and ideal blanking reads 2.36,
  2.95 and 2.16 times clean over 400 bursts per pair, because one blanked
  burst of 10 symbols adds 14 to 15 bit errors on average, more than the
  clean link makes in the 5,000 symbols between bursts. On pair
  {4/16,5/16} a DC offset costs more than ideal removal (1.18 times clean
  with the offset alone).
- A verify span whose symbols are all marked by the blanker sums to zero
  and passes, so impulse bursts repeated closer than one blanking run's
  marks can hide a dropout (the rows of bursts every 10 and 12 symbols
  pass at seed 1, and fail on other seeds). The frame open
  when a dropout starts is cut with wrong bytes decided in the dropout
  before the loss is flagged, as the interface specification allows.
- At the float 1e-3 point pair {9/16,10/16} loses lock once in each of
  its 3 runs of `make ber-coast`, with the sampling instant on its lock
  point, not by coasting drift, and pair {5/16,6/16} loses it once in 3
  runs (not traced). A gated stretch that starts within about
  2,000 symbols of TRACK entry can drift beyond the loop's budget of 0.15
  symbol (model).
- Above 5 input samples per symbol the verify and lock thresholds are
  scaled to the signal's share of the AGC level, clamped to a floor set by
  the committed input ratio, the timing and PLL errors are scaled by a
  short mean of the signal amplitude, so the tracking shifts keep their
  reset values at every rate, and the 5-bit DC estimator shift keeps the
  held average near its span in symbols up to 640 input samples per
  symbol. At 288 input samples per symbol pair {9/16,10/16} holds lock
  over 200,384 bits but reads 388 errors against the 200 of use case 1,
  and 4 of 18 cold starts at 160 and 288 deliver one wrong frame before
  the lock settles (loops chapter, section 4.9, and known issues). The
  FLL is not scaled, and the held DC estimate keeps 0.25 to 0.50 of a
  converter offset that has not settled by PLL (known issues).
- A retry after a failed first round does not always fit in 6,000
  symbols (fail_first and fail_first_long miss one trial on two pairs
  each), and the reference model frames 189 of 200 on pair {4/16,5/16}
  against the 98% target. The late flag of the loss statistic is computed
  at 1.04e-3 per dropout on one model seed of that pair, against the 0.1%
  it is designed for.
- A dropout early in TRACK can still miss the 3,000-symbol relock. Of
  the dropouts in the first 185 symbols of TRACK at the threshold, 46, 48
  and 47 of 48 relock in time (the `relock_very_early` set of the
  acquisition trials, run by name). A lock whose acquisition left the
  timing integrator far off, or whose carrier lock stays high on noise,
  can time out of LOST. Of the dropouts 185 to 426 symbols after the
  entry, 47 of 48 of pair {5/16,6/16} relock in time (the `relock_early`
  set), and in the miss frame search locks late.
- On the bad-input channel of use case 3 the loss rule alone held 147 of
  150 cold starts of pair {5/16,6/16} at 7.87 dB (`+TEST=badin_filed`,
  seeds 1 to 150, against 145 before the quiet flag of the loss
  statistic) and all 150 of pair {9/16,10/16} at 5.85 dB. On the
  integrated design seed 74 holds as well, and seeds 109 and 121 still
  lose lock, one on the 512-symbol span of a lock whose verify increments
  never lead the level and one on its trellis lock flag (known issues).
  The other seeds of that sweep were not run again, and seeds 151 to 190
  of both pairs hold lock (`scripts/acq_trials.py --sets badin`).
- After a blanking run the loss statistic's guard covers 32 increments
  from the run's first mark, so a long run leaves few guarded increments,
  and a second run within 513 increments gets no guard. No loss came in
  96 bad-input cold starts, but the false-loss rate per hour on that
  channel is not computed and by the review's model is near the goal.
- Pair {5/16,6/16} at 12-bit samples reads 1.04e-3 on one of 14 seeds at
  its float 1e-3 point + 0.4 dB, with the same error bursts at 16 bits
  (pooled 6.4e-4 over the 14 seeds).
- Payloads with a period of one or two symbols carry no timing
  information, so after a cold start or a relock their first frame waits
  for a payload that fixes the timing (a limit of the specification).
- The clipped-run detector sees only a clip at the converter's own rail
  (|v| of 0x7FF0 or more with I and Q both there), so a clip inside the
  code range ahead of the input port is passed. An input with one half
  held at full scale turns a run on the other half into a level step.
- The layout meets the 50 ps hold margin with 140,289 hold buffers, 30%
  of its cells, and the fast corner keeps only +4.8 ps of hold slack, on
  a write-data bit of the capture memory into its macro.
- Pair {9/16,10/16} sits at the edge of the implementation-loss target:
  over seeds 1 to 7 its loss averages about 0.42 dB, with single seeds
  from -0.01 to 1.03 dB.
- The path-metric spread is proved only to depth 18.
