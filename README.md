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
- DC removal, digital AGC and impulse blanking with level-step detection
  and a clipped-run detector on the converter's rail (a run of samples with
  I and Q both at full scale starts a blanking run, the DC estimate and gain
  held across it); input pacing to one sample per 4 clocks.
- CIC decimation by 1 to 64, half-band filter (bypass, decimate by 2, or
  filter at the input rate) and a cubic Farrow interpolator that can emit two
  outputs for one input.
- Carrier NCO with a decision-directed PLL, early-late timing loop,
  carrier, timing and trellis lock detectors, and an acquisition controller
  whose coarse and fine frequency search runs 16 small trellises under a
  grid of frequency offsets (`pcpm_srch`).
- Programmable dibit map, 16- to 64-bit frame sync with error tolerance and
  flywheel, 256-entry output FIFO in which every started frame ends with
  `tlast`. Frames are delivered only while the payload is seen to fix the
  symbol timing (a quarter of its bits differ from those two symbols
  earlier), so a periodic payload is held back instead of being delivered
  with wrong bytes, and a status bit shows frames held back.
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
| `make ber-hw` | top-level BER at the float model's 1e-3 point and 0.4 dB above, per index pair, on three seeds |
| `make ber-impair` | top-level BER at the float model's 1e-3 point on seeds 1 to 3, clean and with clipping at the converter's rail, DC offset and impulse bursts, with the losses of lock over all bursts |
| `make ber-impair-mid`, `make ber-impair-long` | the same at 16 samples per symbol, and over seeds 1 to 24 (at least 480 bursts per pair); outside CI |
| `make acq-trials` | seeded cold starts at 30 dB and at the threshold Eb/N0, dropouts, noise alone and corner cases at the top level (sets in `doc/verification.rst`) |
| `make ebn0` | top-level Eb/N0 estimate in 0.5 dB steps over each pair's float BER 1e-2 to 1e-6 span |
| `make synth` | synthesis of the top, or of one unit with `UNIT=name`, at the ASAP7 slow corner |
| `make synth-margin` | the same with the clock period cut by 10% (1565 ps), to show the margin kept for placement and wires |
| `make pnr` | synthesis, then place and route of the whole top under the stock OpenROAD flow on ASAP7 at both corners, and the report check; outside CI |
| `make equiv` | equivalence of the routed netlist with the RTL; outside CI |
| `make gate-sim` | one top-level end-to-end test on the synthesized netlist with the kit's cell models, started from X; outside CI |

## Measured results

Each figure below names the make target that measured it. The figures of
`make ci` were taken by one run of `.ci/run` on the design as it stands, in
a fresh clone with an empty HOME, at seed 1 unless the row says otherwise.
Rows that name another run say so.

| Result | Value | Target |
|---|---|---|
| Simulations, unit, model cross-check and top level | 102 rows pass, the rest are listed known issues (`dv/known_issues.txt`) | `make test` |
| Formal proofs, each with its SVA twin in a bound checker | 11 unbounded (k-induction or PDR): output FIFO and packer, sample-input handshake, APB4 rules and W1C race, commit, reset release, capture port, traceback RAM schedule at every depth, matched-filter buffer, NCO and timing integrators; the path-metric spread bounded to depth 18 only | `make formal` |
| Mutants, 30 drawn across the units | 27 killed, 1 proved equivalent, 2 waived with their reasons | `make mutants` |
| Lint at sample widths 16, 14 and 12, elaboration | clean | `make lint`, `make elab` |
| Line and branch coverage of `rtl/`, 4 reasoned exclusions (target 90% each, and every cover point) | 99.9% of lines (2,665 of 2,667), 99.9% of branches (1,903 of 1,905); 69 of 69 cover points hit | `make coverage` |
| `.ci/run` time (targets: half an hour on 8 cores, under 100 minutes on 2) | 38.5 minutes on 8 cores with 209 CPU-minutes, so at least 105 minutes on 2 cores (both missed); an earlier tree, before the formal step, the three-seed bad-input runs and the clipped-run detector, took 78.7 minutes on 2 cores (`taskset -c 0,1`, other work on the machine) | `.ci/run` |
| Float 16-state detector, Eb/N0 at BER 1e-3, pairs {4,5}, {5,6}, {9,10}/16 | 9.13, 8.00, 5.78 dB | `make ber-model` |
| Gap of that detector to 256-state MLSD at BER 1e-3 (printed, not enforced) | 0.60, 1.28, 1.93 dB | `make ber-hw` |
| Fixed-point MF, SSP and trellis models against the float detector at BER 1e-3 | -0.10, 0.12, 0.19 dB | `make ber-model` |
| Implementation loss at BER 1e-3, all loops closed, 1% offset, 100 ppm, 200,384 bits per point, seeds 1, 2, 3 (target under 0.4 dB) | {4/16,5/16}: 0.18, 0.10, 0.20 dB; {5/16,6/16}: 0.20, -0.05, 0.14 dB; {9/16,10/16}: 0.32, 0.39, 0.26 dB; the reference row of {5/16,6/16} seed 1 at the float point loses lock once (known issue) | `make ber-hw` |
| BER with 10% clipping at the converter's rail, DC offset and 20 dB 50-sample bursts every 5,000 symbols, against clean, same seed, bits and noise, seeds 1 to 3 pooled (target at most twice, no loss of lock) | 2.05, 1.94 and 1.88 times; no loss of lock over 181 bursts, but the {5/16,6/16} seed 1 run loses lock once away from any burst, as its clean run does; the first two pairs are known issues | `make ber-impair` |
| The same at 16 samples per symbol, and over seeds 1 to 24 | 1.37, 3.24 and 1.27 times, one loss of lock on pair {5/16,6/16}, measured with the final detector on its own branch; over 484, 480 and 481 bursts 0, 0 and 1 losses, measured with an earlier rule of the detector (either rail, run of 8) and not rerun | `make ber-impair-mid`, `make ber-impair-long` |
| Float 16-state detector with ideal synchronization and 10 blanked symbols per 5,000, BER against clean at the 1e-3 point, on the earlier bad-input channel | 2.28, 2.54 and 2.70 times | `make analysis` |
| Cold starts framed within 6,000 symbols at 30 dB, 40 per pair, 2% offset with a Doppler ramp, 100 ppm (target 38 of 40) | 40, 40 and 40 of 40 | `make acq-trials` |
| Cold starts with frame-synced data within 6,000 symbols at the float BER 1e-3 Eb/N0, 40 per pair, offset within 2% with a ramp, +-100 ppm, random timing, phase and payload start (target 38 of 40) | 34 (known issue), 39 and 39 of 40; frame lock median 3,193 symbols | `make acq-trials` |
| 500-symbol dropouts in TRACK at the same Eb/N0, 40 per pair (target every trial: loss flagged within 256 symbols, frame-synced data within 3,000 of the return) | 40, 40 and 39 of 40 (known issue); loss flagged at worst after 206, 218 and 216 symbols, frame-synced data at worst 2,223 and 1,705 symbols after the return for the first two pairs | `make acq-trials` |
| Noise alone, 200,000 symbols, AGC running, 3 seeds per pair (target no TRACK, frame lock or byte) | none on any of the 9 runs | `make acq-trials` |
| First round failed on purpose (signal off for 2,400 symbols), 4 per pair, and the same at traceback depth 96 with a 64-bit pattern | 2, 4, 4 of 4 and 3, 3, 4 of 4 (known issues) | `make acq-trials` |
| Search started on the wrong hypothesis, 2 per pair; offset of 2.5%, 2 per pair | 6 of 6; 6 of 6 found | `make acq-trials` |
| Threshold cold starts at tentative depths 1 and 4, 4 per pair | 4, 4, 4 of 4 and 3, 4, 4 of 4 (known issue) | `make acq-trials` |
| Threshold cold start at 0.5 Msym/s through the CIC and half-band, 1 per pair | 3 of 3 | `make acq-trials` |
| Commits in TRACK, from the COMMIT write to frame LOCK (target 6,000 symbols) | CIC factor 3,080, half-band mode 3,088, Farrow step 3,093, rate in mid-frame 2,831, index pair 3,596 and 3,088, bit map 1,549 and 1,553, sync pattern 1,543 and 1,560 symbols; every frame after each change right | `make test` (`accept_commit_*`) |
| Periodic payloads (constant, alternating bit, alternating symbol) after lock, 20,000 symbols each at offsets of 1%, zero and Rs/64, then fill | no loss of lock, every delivered byte right; the periodic payloads are held back from their second frame, and 37 fill frames arrive where the rows ask 38 (known issue) | `make test` (`accept_patterns*`) |
| Cold starts on periodic payloads, every pair | no frame delivered, so no wrong byte | `make test` (`accept_cold_*`) |
| Sync pattern emulation, periodic and at random positions | the first candidate found in SEARCH that passes CHECK is taken; a copy taken in SEARCH cost one failed CHECK and no locked frame moved | `make test` (`top_e2e_emulate`, `accept_emulate*`) |
| Eb/N0 estimate against the channel, 0.5 dB steps over each pair's float BER 1e-2 to 1e-6 span, loops closed, offset and 100 ppm (target within 1 dB) | 33 of 33 points; worst -0.59, -0.33 and -0.48 dB | `make ebn0` |
| PN tester against the testbench's own error count at the BER 1e-3 points, 100,124 bits | equal: 95, 158 and 89 errors | `make test` (`top_qm_pn_ber_*`) |
| Synthesis of the top at the ASAP7 slow corner | 248,946 cells, 62,939 registers, 45,952 um2 | `make synth` |
| Timing at 1739 ps, the synthesis tool's layout estimate; ideal clock before buffering | met with 5 ps to spare, latest path in the Farrow interpolator; ideal clock worst -268 ps, total -34.9 ns | `make synth` |
| Timing at 1565 ps (1739 ps less the 10% kept for placement and wires), layout estimate (target met) | met with 1 ps to spare, latest path the matched filter's lane multiply; ideal clock worst -189 ps | `make synth-margin` |
| Layout of the whole top, ASAP7, 1739 ps at the slow (WC) and fast (BC) corners, on the netlist of the design before the clipped-run detector and the payload timing rule were added | every net routed and no router DRC violation in each of three runs, 343 x 343 um die, 3 macros, 46 to 48% utilization, 325,000 to 348,000 cells with 60,000 to 82,000 hold buffers; setup and hold never both met: WC setup +13.9 ps with BC hold -2.4 ps, or WC setup -5.1 ps (paddr to prdata) with BC hold +3.0 ps (target: no negative slack) | `make pnr` |
| Equivalence of the routed netlist with the RTL | no answer within budgets of 3,600 and 1,800 s | `make equiv` |
| Netlists in the simulator from X with the kit's cell models, `e2e_idx0` | pass on the synthesized netlist of the design as it stands: every control output known at the reset release, no X at an output afterward, 4 good frames and every byte right in 132,191 clocks; the routed netlist of the earlier design of the layout row passes the same test | `make gate-sim` |

The synthesis tool spends any spare time on area, so the slack at the real
period stays near zero and the margin is read from `make synth-margin`.
The sign-off flow and its settings are described in `doc/signoff.rst`.

## Known limits

- Loss of lock in TRACK is also judged by a hold test on the search
  unit's verify increments, because the AGC levels the noise inside a
  dropout and the lock detectors stay set on it. Its level rests on
  top-level statistics only. By a Gaussian estimate on those figures a
  dropout is flagged later than 256 symbols in about 1.6% and 0.8% of
  trials of pairs {5/16,6/16} and {9/16,10/16}, and a deep phase slip can
  drop a good lock; the design review lists these as open findings. A
  count of positive increments with binomial rates was built and measured
  but not adopted, because loop excursions took its count below the limit
  and dropped good locks at the threshold Eb/N0.
- At the threshold Eb/N0, with the payload start drawn from each trial's
  seed, cold starts of pair {4/16,5/16} frame 34 of 40 against the 38 of
  the target, and a retry after a failed first round does not always fit
  in 6,000 symbols. One of the 40 dropouts of pair {9/16,10/16} does not
  relock within 3,000 symbols, because none of its LOST verify windows
  passes and SEARCH starts only when the LOST timeout ends.
- The growth FLL is built and resets disabled, because the threshold
  trials showed no gain from it.
- The early-late detector reads a carrier phase error of the decided
  branch as timing error, so a burst of wrong tentative decisions followed
  by a run of equal symbols can push the sampling instant by a good part
  of a symbol. At the float 1e-3 point of pair {5/16,6/16} this dropped the
  lock once in `make ber-hw` (seed 1, the reference row) and in the
  bad-input run of the same seed. A tracking limit of the error removed it
  but made dropouts relock late, and was withdrawn.
- The bad-input BER target (twice the clean BER at the 1e-3 point) is
  missed by some pairs. The float detector with ideal synchronization and
  ideal blanking already reads 2.3 to 2.7 times its clean BER there,
  because the blanked bursts alone add about 1.3e-3. At 16 samples per
  symbol pair {5/16,6/16} lost lock once in 62 bursts.
- The clipped-run detector sees only a clip at the converter's own rail
  (|v| of 0x7FF0 or more with I and Q both there), so a clip inside the
  code range ahead of the input port is passed. An input with one half
  held at full scale turns a run on the other half into a level step.
- Payloads with a period of one or two symbols (constant, alternating)
  carry almost no timing information, so frames of them are held back:
  never delivered on a cold start or a relock, and withdrawn from their
  second frame in TRACK. Cold starts on the fill sequence do not acquire,
  because the search settles on a timing point about 0.6 symbol off.
- Layout timing is not closed: the hold buffers that the flow puts behind
  the APB inputs lengthen the read path from `paddr` to `prdata`. The
  routed netlist has not been proved equal to the RTL, and the layout was
  run on the design before its last two features.
- `.ci/run` takes 38.5 minutes on 8 cores and needs 209 CPU-minutes, more
  than the half hour on 8 cores and the 100 minutes on 2 cores that it aims
  at.
- The path-metric spread bound is proved only to depth 18, and it breaks
  after a dropped symbol, which the matched-filter buffer proof excludes at
  the specified input rates.
