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
 (bytes)
 APB4 <---> pcpm_reg (registers, commit, interrupt, counters)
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

The quality monitor (Eb/N0 estimate, PN tester) and the capture memory are
not built yet.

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
| `make lint` | Verilator `-Wall` and slang on the top at sample widths 16 and 12 |
| `make test` | register header check, model self-test, every simulation in `dv/tests.list`, then `ber-hw` and `acq-trials` |
| `make elab` | synthesis front end: no latch, loop, undriven or multiply driven net |
| `make mutants` | one-line RTL faults of `dv/mutants/mutants.tsv` on copies of the tree |
| `make model` | self-test of the NumPy reference model |
| `make ber-model` | float BER references of the model, 200,000 bits per point |
| `make analysis` | model analyses of the FLL, phase search, Farrow folding and the trellis-scored acquisition |
| `make ber-hw` | top-level BER at the float model's 1e-3 point and 0.4 dB above, per index pair |
| `make acq-trials` | seeded cold starts at 30 dB and at the threshold Eb/N0, dropouts, noise alone and corner cases at the top level (sets in `doc/verification.rst`) |
| `make synth` | synthesis of the top, or of one unit with `UNIT=name`, at the ASAP7 slow corner |

## Measured results

Each figure below names the make target that measured it. The requirements'
target for the Eb/N0 estimate is not measured by any target yet.

| Result | Value | Target |
|---|---|---|
| Simulations, unit, model cross-check and top level | every test passes except the listed known issues (`dv/known_issues.txt`) | `make test` |
| Mutants drawn so far (28 of 30) | killed or proved equal but for two waived and one listed as a known issue | `make mutants` |
| Lint at sample widths 16 and 12, elaboration | clean | `make lint`, `make elab` |
| Float 16-state detector, Eb/N0 at BER 1e-3, pairs {4,5}, {5,6}, {9,10}/16 | 9.13, 8.00, 5.78 dB | `make ber-model` |
| Gap of that detector to 256-state MLSD (printed, not enforced) | 0.58, 1.28, 2.01 dB | `make ber-model` |
| Fixed-point MF, SSP and trellis models against the float detector at BER 1e-3 | -0.10, 0.12, 0.19 dB | `make ber-model` |
| Implementation loss at BER 1e-3 with all loops closed, 1% offset, 100 ppm, 200,384 bits per point, one seed (target under 0.4 dB) | about 0.19, -0.04 and 0.39 dB; BER at the float point + 0.4 dB is 6.9e-4, 8.0e-4 and 9.9e-4 | `make ber-hw` |
| Cold starts framed within 6,000 symbols, 40 seeds per index pair, 2% offset with a Doppler ramp, 100 ppm, 30 dB Eb/N0 (target 38 of 40) | 40, 40 and 40 of 40 | `make acq-trials` |
| Cold starts with frame-synced data within 6,000 symbols at the float model's BER 1e-3 Eb/N0 (9.13, 8.00, 5.78 dB), 40 seeds per pair, offset within 2% with a Doppler ramp, +-100 ppm, random timing and phase (target 38 of 40) | 38, 39 and 39 of 40; frame lock at symbol 3,193 to 3,200 median, 5,755 worst | `make acq-trials` |
| The same with the FLL on at gain shift 12 | 37, 40 and 40 of 40 (known issue) | `make acq-trials ACQ_SETS=threshold_fll_on` |
| 500-symbol dropouts in TRACK at the same Eb/N0, 40 per pair: loss flagged within 256 symbols and frame-synced data within 3,000 symbols of the return (target every trial) | 40, 40 and 40 of 40; loss flagged at worst after 132, 127 and 127 symbols; data back at worst after 1,753, 1,534 and 1,247 symbols | `make acq-trials` |
| The same dropouts with the FLL on at gain shift 12 | 39, 40 and 40 of 40 (known issue); loss flagged at worst after 127 symbols; data back at worst after 2,319, 1,534 and 1,247 symbols | `make acq-trials ACQ_SETS=relock_fll_on` |
| Noise alone, 200,000 symbols, AGC running, 3 seeds per pair (target no TRACK, frame lock or byte) | none on any of the 9 runs | `make acq-trials` |
| First round on noise alone (signal off for 2,400 symbols), 4 per pair | 12 of 12 framed within 6,000 symbols, latest frame lock at symbol 5,755 | `make acq-trials` |
| Search started on the wrong hypothesis, 2 per pair | 6 of 6 framed, 3 of them in the second round | `make acq-trials` |
| Offset of 2.5%, past the coarse grid, 2 per pair (target found or no wrong data) | 6 of 6 found | `make acq-trials` |
| Threshold cold starts at tentative depths 1 and 4, 4 per pair | 3, 3, 4 and 3, 4, 4 of 4 (known issues) | `make acq-trials` |
| Threshold cold start at 0.5 Msym/s through CIC 5 and the half-band, 1 per pair | 0 of 3, verify below its thresholds (known issue) | `make acq-trials` |
| Synthesis of the top at the ASAP7 slow corner | 307,068 cells, 75,180 registers, 47,202 um2 | `make synth` |
| Timing at 1739 ps, the synthesis tool's layout estimate | met with 7 ps to spare | `make synth` |
| Timing at 1739 ps, ideal clock before any buffering | worst slack -272 ps | `make synth` |

The design has not been placed or routed, and no equivalence check of the
whole top has been run.

## Known limits

- At the threshold Eb/N0 acquisition meets its targets only narrowly, and
  it misses at 0.5 Msym/s, where the AGC levels the wideband input and the
  verify statistics fall below their fixed thresholds.
- The growth FLL is built and resets disabled, because the threshold
  trials showed no gain from it.
- The BER margin is thin: on a second seed, frames right after frame lock
  carry errors and pair {4/16,5/16} misses the 0.4 dB figure.
- The quality monitor and the capture memory are not built.
