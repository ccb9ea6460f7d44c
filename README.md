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
  tentative decision at depth 1 to 4 for the loops.
- DC removal, digital AGC and impulse blanking with level-step detection;
  input pacing to one sample per 4 clocks.
- CIC decimation by 1 to 64, half-band filter (bypass, decimate by 2, or
  filter at the input rate) and a cubic Farrow interpolator that can emit two
  outputs for one input.
- Carrier NCO with a decision-directed PLL, early-late timing loop,
  carrier, timing and trellis lock detectors, and an acquisition controller
  whose coarse and fine frequency search runs 16 small trellises under a
  grid of frequency offsets (`pcpm_srch`).
- Programmable dibit map, 16- to 64-bit frame sync with error tolerance and
  flywheel, 256-entry output FIFO in which every started frame ends with
  `tlast`.
- Shadow registers committed at a symbol boundary, W1C interrupts, event
  counters with snapshots.
- Eb/N0 estimate from the moments of Y_on over 2^8 to 2^16 symbols, with
  a per-pair bias table and no divider, and a self-synchronizing PN tester
  with a programmable LFSR of up to 31 bits and 48-bit counters.
- 4,096 x 32 capture memory in two macros at one of seven taps, with
  software, lock, loss, frame-lock and impulse triggers, a post-trigger
  count and an indirect read port.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | ports, resets, registers, collision rules |
| `doc/architecture.rst` | microarchitecture, unit interfaces, per-unit chapters in `doc/arch/` |
| `doc/design_review.rst` | review findings, fixes and the tests that cover them |
| `doc/verification.rst` | test plan, cover points, mutation table, known issues |
| `sw/pcpm_regs.h` | register header for software |
| `tools/README.rst` | the simulator and synthesis tools, versions and steps |

## Build and test

The test command is `make ci`, which runs `lint`, `test`, `elab` and
`mutants`. The tool commands are in `tools/`, and `.ci/run` installs the
Python and Debian packages the checks use before running `make ci`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the top at sample widths 16, 14 and 12 |
| `make test` | register header check, model self-test, every simulation in `dv/tests.list`, then `ber-hw`, `ber-impair`, `acq-trials` and `ebn0` |
| `make elab` | synthesis front end: no latch, loop, undriven or multiply driven net |
| `make coverage` | every simulation of `dv/tests.list` in Verilator: line and branch coverage of `rtl/` against 90%, and the test plan's cover points |
| `make mutants` | one-line RTL faults of `dv/mutants/mutants.tsv` on copies of the tree |
| `make model` | self-test of the NumPy reference model |
| `make ber-model` | float BER references of the model, 200,000 bits per point |
| `make analysis` | model analyses of the FLL, phase search, Farrow folding, the trellis-scored acquisition, periodic payloads, blanked bursts and AGC settling |
| `make ber-hw` | top-level BER at the float model's 1e-3 point and 0.4 dB above, per index pair, on three seeds |
| `make ber-impair` | top-level BER at the float model's 1e-3 point, clean and with clipping, DC offset and impulse bursts |
| `make acq-trials` | seeded cold starts at 30 dB and at the threshold Eb/N0, dropouts, noise alone and corner cases at the top level (sets in `doc/verification.rst`) |
| `make ebn0` | top-level Eb/N0 estimate in 0.5 dB steps over each pair's float BER 1e-2 to 1e-6 span |
| `make synth` | synthesis of the top, or of one unit with `UNIT=name`, at the ASAP7 slow corner |
| `make synth-margin` | the same with the clock period cut by 10% (1565 ps), to show the margin kept for placement and wires |

## Measured results

Each figure below names the make target that measured it.

| Result | Value | Target |
|---|---|---|
| Simulations, unit, model cross-check and top level | every test passes except the listed known issues (`dv/known_issues.txt`) | `make test` |
| Line and branch coverage of `rtl/` in Verilator (target 90% each), and the test plan's cover points | 99.9% of lines and 99.9% of branches; 56 of 67 cover points hit, the 11 of the quality monitor and capture memory not written yet, so the target fails | `make coverage` |
| Mutants drawn so far (28 of 30) | killed or proved equal but for two waived | `make mutants` |
| Lint at sample widths 16, 14 and 12, elaboration | clean | `make lint`, `make elab` |
| Float 16-state detector, Eb/N0 at BER 1e-3, pairs {4,5}, {5,6}, {9,10}/16 | 9.13, 8.00, 5.78 dB | `make ber-model` |
| Gap of that detector to 256-state MLSD (printed, not enforced) | 0.58, 1.28, 2.01 dB | `make ber-model` |
| Fixed-point MF, SSP and trellis models against the float detector at BER 1e-3 | -0.10, 0.12, 0.19 dB | `make ber-model` |
| Implementation loss at BER 1e-3 with all loops closed, 1% offset, 100 ppm, 200,384 bits per point, seeds 1, 2 and 3 (target under 0.4 dB, BER at most 1e-3 at the float point + 0.4 dB) | pair {4/16,5/16}: 0.24 dB, fail (1.49e-3), 0.15 dB; pair {5/16,6/16}: -0.04, 0.16, 0.03 dB; pair {9/16,10/16}: 0.39, 0.18, 0.03 dB. 8 of 9 seeds pass | `make ber-hw` |
| Gap of the float 16-state detector to 256-state MLSD at BER 1e-3, seed 1 (printed, not enforced) | 0.60, 1.28, 1.93 dB | `make ber-hw` |
| BER with 10% clipping, DC offset and 20 dB 50-sample bursts every 5,000 symbols, against clean, same seed and bits at the float 1e-3 point (target at most twice, no loss of lock) | 1.89, 3.25 and 1.76 times, no loss of lock. Pair {5/16,6/16} misses | `make ber-impair` |
| Float 16-state detector with ideal synchronization and 10 blanked symbols per 5,000, BER against clean at the 1e-3 point, 1,000,000 bits | 2.28, 2.54 and 2.70 times | `make analysis` |
| Commits in TRACK, from the COMMIT write to frame LOCK (target 6,000 symbols) | CIC factor 1 to 3 in 2,978 symbols, half-band bypass to decimate by 2 in 3,055, Farrow step 1.25 to 1.5 in 3,060, rate in mid-frame 2,799, index pair 2,985 and 3,055, bit map 1,450 and 1,520, sync pattern 1,444 and 1,529, every frame sent after each change right | `make test` (`accept_commit_*`) |
| Constant, alternating bit, alternating symbol and fill payload held for 20,000 symbols each, at offsets of 1%, zero and Rs/64 | no loss of lock, every byte right | `make test` (`accept_patterns*`) |
| Sync pattern emulation, periodic and at random positions in every other frame | the alignment taken is the first candidate found in SEARCH that passes CHECK, at 20 and 25 clocks per symbol. A copy taken in SEARCH cost one failed CHECK, with LOCK 1,734 symbols after the first CHECK (2,068 allowed), and no locked frame moved | `make test` (`top_e2e_emulate`, `accept_emulate*`) |
| Cold starts framed within 6,000 symbols, 40 seeds per index pair, 2% offset with a Doppler ramp, 100 ppm, 30 dB Eb/N0 (target 38 of 40) | 40, 40 and 40 of 40 | `make acq-trials` |
| Cold starts with frame-synced data within 6,000 symbols at the float model's BER 1e-3 Eb/N0 (9.13, 8.00, 5.78 dB), 40 seeds per pair, offset within 2% with a Doppler ramp, +-100 ppm, random timing and phase (target 38 of 40) | 37 (known issue), 40 and 40 of 40; frame lock at symbol 3,193 median, 5,755 worst | `make acq-trials` |
| The same with the FLL on at gain shift 12 | 37, 40 and 40 of 40 (known issue) | `make acq-trials ACQ_SETS=threshold_fll_on` |
| 500-symbol dropouts in TRACK at the same Eb/N0, 40 per pair: loss flagged within 256 symbols and frame-synced data within 3,000 symbols of the return (target every trial) | 40, 32 and 8 of 40 (known issues); loss flagged at worst after 136, 560 and 1,702 symbols; data back at worst after 1,897 symbols for pair {4/16,5/16} | `make acq-trials` |
| The same dropouts with the FLL on at gain shift 12 | 39, 40 and 40 of 40 (known issue); loss flagged at worst after 127 symbols; data back at worst after 2,319, 1,534 and 1,247 symbols | `make acq-trials ACQ_SETS=relock_fll_on` |
| Noise alone, 200,000 symbols, AGC running, 3 seeds per pair (target no TRACK, frame lock or byte) | none on any of the 9 runs | `make acq-trials` |
| First round on noise alone (signal off for 2,400 symbols), 4 per pair | 9 of 12 framed within 6,000 symbols (known issues), latest frame lock at symbol 5,755 | `make acq-trials` |
| The same at traceback depth 96 with a 64-bit sync pattern, 4 per pair | 9 of 12 framed (known issues), latest frame lock at symbol 5,803 | `make acq-trials` |
| Search started on the wrong hypothesis, 2 per pair | 6 of 6 framed, latest frame lock at symbol 5,754 | `make acq-trials` |
| Offset of 2.5%, past the coarse grid, 2 per pair (target found or no wrong data) | 6 of 6 found | `make acq-trials` |
| Threshold cold starts at tentative depths 1 and 4, 40 per pair | 35, 36, 40 of 40 at depth 1 (known issues), 38, 40, 40 of 40 at depth 4 | `make acq-trials` script with `--trials 40` |
| Threshold cold start at 0.5 Msym/s through CIC 5 and the half-band, 1 per pair | 3 of 3 framed, latest frame lock at symbol 5,747 | `make acq-trials` |
| Synthesis of the top at the ASAP7 slow corner | 307,068 cells, 75,180 registers, 47,202 um2 | `make synth` |
| Timing at 1739 ps, the synthesis tool's layout estimate | met with 7 ps to spare | `make synth` |
| Timing at 1739 ps, ideal clock before any buffering | worst slack -192 ps, total -41.7 ns | `make synth` |

The design has not been placed or routed, and no equivalence check of the
whole top has been run.

## Known limits

- At the threshold Eb/N0 acquisition meets its targets only narrowly, and
  it misses at 0.5 Msym/s, where the AGC levels the wideband input and the
  verify statistics fall below their fixed thresholds.
- The growth FLL is built and resets disabled, because the threshold
  trials showed no gain from it.
- The BER margin is thin: on seed 2 the carrier frequency is still
  settling when frame lock is declared, the frames of the next 3,000
  symbols carry half the errors, and pair {4/16,5/16} misses the 0.4 dB
  figure.
- The bad-input BER target (twice the clean BER at the 1e-3 point) is
  missed by pair {5/16,6/16}. The float detector with ideal
  synchronization and ideal blanking already reads 2.3 to 2.7 times its
  clean BER there, because the blanked bursts alone add about 1.3e-3.
- Acquisition on a payload of alternating symbols is not specified at
  offsets where the other index phase, Rs/32 away, is also in range (the
  interface specification, section Data patterns). On it the block
  delivers frames with wrong bytes, which the specification forbids.
