#!/usr/bin/env python3
# ============================================================================
# analysis_threshold.py : seeded cold starts through the acquisition controller
# ============================================================================

import argparse
import os
import sys
from concurrent.futures import ProcessPoolExecutor

import numpy as np

import analysis_acq as acq
from analysis_clock import INPUT_SPS, THRESHOLD_EBN0, Y_ON_LSB, agc_level
from pcpm_model import channel, cpm, detect, sync

# ----------------------------------------------------------------------------
# Channel of the top-level threshold set
# ----------------------------------------------------------------------------
MAX_OFFSET      = 0.02           # fraction of the symbol rate
RAMP            = 1e-7           # fraction of the symbol rate per symbol
PPM             = 100.0          # + for odd seeds, - for even ones
BUDGET          = 6000           # symbols to frame lock
FADE            = 0              # symbols of noise alone before the signal
KEEP_TIMING     = False          # a retry keeps the timing integrator
GOOD_WAIT       = 1200           # symbols after the budget for the first good frame
SYMBOLS         = BUDGET + GOOD_WAIT + 64

# ----------------------------------------------------------------------------
# Controller and loops at the reset registers
# ----------------------------------------------------------------------------
SEARCH_DWELL    = 160
FINE_DWELL      = 128
PLL_DWELL       = 256
VERIFY_WIN      = 256
TAIL            = 64
PART            = 32
PARTS           = 6
LOSS_LEVEL      = 10             # sixteenths of P + Q
LOSS_CLIP       = 4.0            # times P + Q
FREQ_LIMIT      = 4.0 * 2 ** 19 / 2 ** 32     # frequency check, cycles per symbol
AVG_TICKS       = 64
GEAR_UPDATES    = 64
GEAR_SLOW_STEPS = 2              # first gear steps that move ki by one
PLL_ACQ         = (2, 9)
PLL_TRK         = (6, 16)
TIM_ACQ         = (3, 11)
TIM_TRK         = (5, 13)
LOCK_WIN        = 64
CAR_ON          = 0.32           # of |Y_on|
CAR_OFF         = 0.16
RES_SWITCH      = 0x4000         # LSB of the resolver margin
LSB_PER_UNIT    = 6400           # branch-metric LSB of a unit amplitude at the AGC reference
ERROR_LIMIT     = 32767.0

# ----------------------------------------------------------------------------
# Frames and decisions
# ----------------------------------------------------------------------------
FRAME_SYMBOLS   = 512            # 1,024-bit frames
SYNC_SYMBOLS    = 16             # 32-bit pattern
SYNC_ERRORS     = 2              # bit errors tolerated
SYNC_CHECKS     = 2              # syncs checked before LOCK
GOOD_BER        = 1e-2           # a frame is good below this
TRACEBACK       = 64             # decision latency of the trellis, symbols
DECISION        = 32             # depth of the decisions read here
HISTORY         = DECISION + 4

SEARCH, FINE, PLL, VERIFY, TRACK = 1, 2, 3, 4, 5
NAMES = {SEARCH: "SEARCH", FINE: "FINE", PLL: "PLL", VERIFY: "VERIFY", TRACK: "TRACK"}


# ----------------------------------------------------------------------------
# Link with everything drawn from each trial's seed
# ----------------------------------------------------------------------------
class SeededLink(acq.Link):
    def __init__(self, pair, seeds, symbols, ebn0_db, ppm):
        self.pair = pair
        self.ppm = ppm
        self.trials = len(seeds)
        self.gens = [np.random.default_rng([seed, pair, 2031]) for seed in seeds]
        self.t0 = detect.first_sample() - 2.0
        count = acq.OVERSAMPLE * (symbols + 4)
        t = np.arange(count) / acq.OVERSAMPLE
        self.data = np.zeros((self.trials, symbols + 8), dtype=np.int64)
        self.freq, self.ramp, self.delay = (np.zeros(self.trials) for _ in range(3))
        self.start = np.zeros(self.trials, dtype=np.int64)
        self.x = np.zeros((self.trials, count), dtype=np.complex128)
        for b, g in enumerate(self.gens):
            self.freq[b] = g.uniform(-MAX_OFFSET, MAX_OFFSET)
            self.ramp[b] = g.choice([-1.0, 1.0]) * RAMP
            self.delay[b] = g.uniform(0.0, acq.SPS)
            phase = g.uniform(0.0, 2 * np.pi)
            self.start[b] = g.integers(0, FRAME_SYMBOLS)
            self.data[b] = cpm.random_symbols(symbols + 8, g)
            carrier = 2 * np.pi * (self.freq[b] * t + 0.5 * self.ramp[b] * t * t) + phase
            self.x[b] = cpm.modulate(self.data[b], pair, acq.OVERSAMPLE, 0, self.t0, num_samples=count)
            self.x[b] *= np.exp(1j * carrier)
        self.sigma = np.sqrt(acq.SPS / (2 * 10 ** (ebn0_db / 10.0)))

    def samples(self, position):
        t = detect.first_sample() + channel.clock_positions(position + self.delay[:, None], self.ppm) / acq.SPS
        j = (t - self.t0) * acq.OVERSAMPLE
        j0 = np.clip(np.floor(j).astype(np.int64), 0, self.x.shape[1] - 2)
        w = j - j0
        rows = np.arange(self.trials)[:, None]
        y = (1 - w) * self.x[rows, j0] + w * self.x[rows, j0 + 1]
        y = np.where(t >= FADE, y, 0.0)
        noise = np.stack([g.standard_normal((2, position.shape[1])) for g in self.gens])
        return y + self.sigma / np.sqrt(2) * (noise[:, 0] + 1j * noise[:, 1])


class GrowthReceiver(acq.Receiver):
    """Receiver that keeps the metric growth of each hypothesis."""

    def step(self):
        n = self.n
        index = 4 * n + self.shift[:, None] + np.arange(-1, 5)[None, :]
        y = self.link.samples(index + self.tau[:, None])
        d = y * np.exp(-1j * (self.theta[:, None] + self.omega[:, None] * np.arange(-1, 5)[None, :]))
        self.theta = (self.theta + acq.SPS * self.omega) % (2 * np.pi)
        ramp = np.exp(-1j * self.ramp * (index[:, 1:5] % 256))
        parts = np.stack([d[:, 1:5] * ramp, d[:, 0:4] * ramp, d[:, 2:6] * ramp])
        z = np.einsum("pbm,kaum->pbkau", parts, self.ref_conj)
        slot = n % self.history
        self.growth = np.zeros((self.trials, 2))
        for h in range(2):
            bank = (n + h) % 2
            k_prev = self.k[(n - 1 + h) % 2]
            out = acq.acs(self.metric[:, h], self.phase[:, h], z[0, :, bank], k_prev, np.zeros(self.trials))
            self.metric[:, h], self.phase[:, h] = out[0], out[1]
            self.src[slot, :, h], self.used[slot, :, h] = out[2], out[3]
            self.best[slot, :, h] = out[5]
            self.growth[:, h] = out[4]
        self.z[slot] = z
        self.n += 1
        return z[0]

    def reset_some(self, rows):
        self.metric[rows] = 0.0
        self.phase[rows] = np.tile(np.arange(16) // 4, (2, 1))


class Grid:
    """Search trellises of one grid, stepped for a subset of the trials."""

    def __init__(self, pair, trials, freqs):
        self.k = cpm.pair_numerators(pair)
        self.freqs = np.asarray(freqs)
        f = len(self.freqs)
        self.metric = np.zeros((trials, f, 2, 16))
        self.phase = np.tile(np.arange(16) // 4, (trials, f, 2, 1)).astype(np.int64)
        self.score = np.zeros((trials, f, 2))

    def reset(self, rows):
        self.metric[rows] = 0.0
        self.phase[rows] = np.arange(16) // 4
        self.score[rows] = 0.0

    def step(self, rows, z, n, count):
        turn = np.broadcast_to(np.floor(16 * self.freqs * n + 0.5) % 16, (len(rows), len(self.freqs)))
        growth = np.zeros((len(rows), len(self.freqs), 2))
        for h in range(2):
            bank = (n + h) % 2
            k_prev = self.k[(n - 1 + h) % 2]
            out = acq.acs(self.metric[rows, :, h], self.phase[rows, :, h], z[rows][:, None, bank], k_prev, turn)
            self.metric[rows, :, h], self.phase[rows, :, h] = out[0], out[1]
            growth[:, :, h] = out[4]
        self.score[rows] += growth * count[:, None, None]
        return growth


# ----------------------------------------------------------------------------
# Trials
# ----------------------------------------------------------------------------
def run(pair, seeds, ppm, progress=False, schedule=None):
    """Cold starts of one clock-error sign. Returns one record per seed."""
    globals().update(schedule or {})
    ebn0 = THRESHOLD_EBN0[pair]
    b = len(seeds)
    rows_all = np.arange(b)
    link = SeededLink(pair, seeds, SYMBOLS + 64, ebn0, ppm)
    rx = GrowthReceiver(link, history=HISTORY)
    level = Y_ON_LSB * agc_level(ebn0)
    scale = agc_level(ebn0)
    peak_on, res_on = acq.PEAK_ON[pair], acq.RES_ON[pair]
    loss_level = LOSS_LEVEL / 16.0
    switch = RES_SWITCH * (4.0 if pair == 2 else 1.0)
    farrow = (4.0 / INPUT_SPS) * 4.0 * 2.0 ** (14 - 30)

    coarse = Grid(pair, b, acq.COARSE_GRID)
    fine = Grid(pair, b, acq.FINE_GRID)
    side = Grid(pair, b, acq.SIDE_GRID)

    # controller state per trial
    state = np.full(b, SEARCH)
    ticks = np.zeros(b, dtype=np.int64)
    dwell = np.zeros(b, dtype=np.int64)
    wait = np.zeros(b, dtype=np.int64)
    base = rx.shift.copy()
    contrast = np.zeros((4, b))
    cell = np.zeros((4, b), dtype=np.int64)
    warm = np.zeros(b, dtype=np.int64)
    restarted = np.zeros(b, dtype=bool)
    sums = np.zeros((3, b))
    avg = np.zeros(b)
    mark = np.zeros(b)
    car_sum = np.zeros(b)
    car_flag = np.zeros(b, dtype=bool)
    res_sum = np.zeros(b)
    parts = np.zeros((b, PARTS))
    part_sum = np.zeros(b)
    parts_done = np.zeros(b, dtype=np.int64)
    gear = np.zeros((b, 2), dtype=np.int64)
    gear_count = np.zeros(b, dtype=np.int64)
    gear_taken = np.zeros(b, dtype=np.int64)

    # loops
    tim_integ = np.zeros(b)
    tim_shift = np.tile(TIM_ACQ, (b, 1))
    pending = []

    # records
    first_track = np.full(b, -1)
    tracking = np.zeros((b, SYMBOLS), dtype=bool)
    decided = np.full((b, SYMBOLS), -1, dtype=np.int64)
    when = np.zeros((b, SYMBOLS))
    rounds = np.zeros(b, dtype=np.int64)
    restarts = np.zeros(b, dtype=np.int64)
    track_error = np.full(b, np.nan)
    positions = np.zeros((SYMBOLS + 1, b))
    endings = [[] for _ in range(b)]
    notes = [[] for _ in range(b)]
    pll_entry = np.full(b, SYMBOLS)

    def enter(rows, new):
        state[rows] = new
        ticks[rows] = 0

    def to_search(rows, reason):
        for r in rows:
            endings[r].append(reason)
        enter(rows, SEARCH)
        dwell[rows] = 0
        wait[rows] = 0
        base[rows] = rx.shift[rows]
        coarse.reset(rows)
        rx.omega[rows] = 0.0
        if not KEEP_TIMING:
            tim_integ[rows] = 0.0
        pll_entry[rows] = SYMBOLS
        rounds[rows] += 1

    rounds[:] = 1
    coarse.reset(rows_all)
    for n in range(SYMBOLS):
        if progress and n % 1000 == 0:
            print(f"pair {pair} seeds {seeds[0]} to {seeds[-1]}: symbol {n}", file=sys.stderr, flush=True)
        positions[n] = acq.SPS * n + rx.shift + rx.tau
        z = rx.step()
        y, _ = rx.decided()
        _, u = rx.decided(DECISION)
        if n > DECISION:
            # frame sync sees the decisions of a round from its PLL entry on
            m = n - 1 - DECISION
            decided[:, m] = np.where(m >= pll_entry, u, -1)
        tracking[:, n] = state == TRACK
        warm += 1
        looping = warm >= acq.TENT_DEPTH + 2

        # timing and carrier errors
        e_t = np.clip((y[2].real - y[1].real) / acq.REF_LEVEL * level, -ERROR_LIMIT, ERROR_LIMIT)
        e_p = np.clip(y[0].imag / acq.REF_LEVEL * level, -ERROR_LIMIT, ERROR_LIMIT)
        e_p = np.where(y[0].real < 0, np.where(y[0].imag >= 0, ERROR_LIMIT, -ERROR_LIMIT), e_p)
        timing_on = np.isin(state, (FINE, PLL, VERIFY, TRACK)) & looping
        pll_on = np.isin(state, (PLL, VERIFY, TRACK)) & looping
        e_t = np.where(timing_on, e_t, 0.0)
        e_p = np.where(pll_on, e_p, 0.0)

        # PLL shifts, stepped every 64 updates in TRACK
        kp = np.where(state == TRACK, gear[:, 0], PLL_ACQ[0])
        ki = np.where(state == TRACK, gear[:, 1], PLL_ACQ[1])
        step = (state == TRACK) & pll_on & (gear_count == GEAR_UPDATES - 1)
        distance = np.array(PLL_TRK) - gear[step]
        stride = np.where(gear_taken[step] < GEAR_SLOW_STEPS, 1, 2)
        gear[step, 0] += np.clip(distance[:, 0], -1, 1)
        gear[step, 1] += np.clip(distance[:, 1], -stride, stride)
        gear_taken[step] = np.minimum(gear_taken[step] + 1, GEAR_SLOW_STEPS)
        gear_count = np.where((state == TRACK) & pll_on, (gear_count + 1) % GEAR_UPDATES, gear_count)
        dp = 2 * np.pi * e_p * 2.0 ** (14 - 32) * 2.0 ** -kp
        dw = 2 * np.pi * e_p * 2.0 ** (14 - 32) * 2.0 ** -ki
        tim_integ += farrow * e_t * 2.0 ** -tim_shift[:, 1]
        dt = farrow * e_t * 2.0 ** -tim_shift[:, 0] + np.where(state == SEARCH, 0.0, tim_integ)
        pending.append((dp, dw, dt, pll_on.copy()))
        if len(pending) > acq.LOOP_DELAY:
            dp, dw, dt, on = pending.pop(0)
            rx.theta += dp
            rx.omega += np.where(np.isin(state, (PLL, VERIFY, TRACK)), dw, 0.0)
            rx.tau += dt

        # verify grid and resolver from PLL on
        grid_rows = rows_all[np.isin(state, (PLL, VERIFY, TRACK))]
        peak = np.zeros(b)
        res = np.zeros(b)
        if grid_rows.size:
            g = side.step(grid_rows, z, n, np.ones(grid_rows.size))
            mine = g[np.arange(grid_rows.size), :, rx.hyp[grid_rows]]
            other = g[np.arange(grid_rows.size), 2, 1 - rx.hyp[grid_rows]]
            peak[grid_rows] = (2 * mine[:, 2] - mine[:, 0] - mine[:, 4]) * scale
            res[grid_rows] = (mine[:, 2] - other) * scale
        res_sum += rx.growth[rows_all, 1 - rx.hyp] - rx.growth[rows_all, rx.hyp]
        report = (n % 64) == 63
        strong = report & (res_sum * scale * LSB_PER_UNIT >= switch)
        if report:
            res_sum[:] = 0.0

        # carrier lock windows
        car_sum += (y[0].real - np.abs(y[0].imag)) / acq.REF_LEVEL
        if n % LOCK_WIN == LOCK_WIN - 1:
            mean = car_sum / LOCK_WIN
            car_flag = np.where(mean >= CAR_ON, True, np.where(mean < CAR_OFF, False, car_flag))
            car_sum[:] = 0.0

        # frequency average from PLL on
        freq_now = rx.frequency()
        averaging = np.isin(state, (PLL, VERIFY))
        avg = np.where(averaging, avg + (freq_now - avg) / AVG_TICKS, avg)

        # SEARCH: four coarse dwells, a slip between them, the return to the best
        rows = rows_all[state == SEARCH]
        if rows.size:
            active = rows[wait[rows] == 0]
            coarse.step(active, z, n, (ticks[active] >= acq.GUARD).astype(float))
            ticks[active] += 1
            done = active[ticks[active] == acq.GUARD + SEARCH_DWELL]
            for r in done:
                d = dwell[r]
                score = coarse.score[r].reshape(-1)
                contrast[d, r] = score.max() - score.mean()
                cell[d, r] = int(np.argmax(score))
                if d < 3:
                    dwell[r] += 1
                    rx.shift[r] += 1
                    ticks[r] = 0
                    coarse.reset([r])
                else:
                    best = int(np.argmax(contrast[:, r]))
                    wait[r] = (best + 1) % 4 + 1
                    dwell[r] = best
            waiting = rows[wait[rows] > 0]
            wait[waiting] -= 1
            for r in waiting[wait[waiting] == 0]:
                best = dwell[r]
                rx.shift[r] = base[r] + best
                rx.hyp[r] = cell[best, r] % 2
                rx.omega[r] = 2 * np.pi * acq.COARSE_GRID[cell[best, r] // 2] / acq.SPS
                enter([r], FINE)
                fine.reset([r])

        # FINE: one fine dwell with the timing loop running
        rows = rows_all[state == FINE]
        if rows.size:
            fine.step(rows, z, n, (ticks[rows] >= acq.GUARD).astype(float))
            ticks[rows] += 1
            for r in rows[ticks[rows] == acq.GUARD + FINE_DWELL]:
                pick = int(np.argmax(fine.score[r, :, rx.hyp[r]]))
                rx.omega[r] += 2 * np.pi * acq.FINE_GRID[pick] / acq.SPS
                enter([r], PLL)
                pll_entry[r] = n
                rx.reset_some([r])
                side.reset([r])
                warm[r] = 0
                avg[r] = rx.frequency()[r]
                res_sum[r] = 0.0

        # PLL: the dwell, a strong report switches the hypothesis
        rows = rows_all[state == PLL]
        if rows.size:
            ticks[rows] += 1
            sw = rows[strong[rows]]
            rx.hyp[sw] ^= 1
            side.reset(sw)
            for r in rows[ticks[rows] >= PLL_DWELL]:
                enter([r], VERIFY)
                sums[:, r] = 0.0
                mark[r] = avg[r]
                restarted[r] = False

        # VERIFY: window sums, the tail, the frequency check and one restart
        rows = rows_all[state == VERIFY]
        if rows.size:
            ticks[rows] += 1
            x = np.clip((peak + res) / (peak_on + res_on), -LOSS_CLIP, LOSS_CLIP) - loss_level
            sums[0, rows] += peak[rows] - peak_on
            sums[1, rows] += res[rows] - res_on
            sums[2, rows] = np.where(ticks[rows] > VERIFY_WIN - TAIL, sums[2, rows] + x[rows], 0.0)
            for r in rows:
                if strong[r]:
                    if restarted[r]:
                        to_search([r], "switch after restart")
                        continue
                    rx.hyp[r] ^= 1
                    side.reset([r])
                    restarted[r] = True
                    restarts[r] += 1
                    ticks[r] = 0
                    sums[:, r] = 0.0
                    mark[r] = avg[r]
                    continue
                if ticks[r] < VERIFY_WIN:
                    continue
                passing = sums[0, r] >= 0 and sums[1, r] >= 0 and sums[2, r] >= 0 and car_flag[r]
                steady = abs(avg[r] - mark[r]) <= FREQ_LIMIT
                if passing and (steady or restarted[r]):
                    enter([r], TRACK)
                    rx.omega[r] = 2 * np.pi * avg[r] / acq.SPS
                    tim_shift[r] = TIM_TRK
                    gear[r] = PLL_ACQ
                    gear_count[r] = GEAR_UPDATES - 1
                    gear_taken[r] = 0
                    parts[r] = 0.0
                    part_sum[r] = 0.0
                    parts_done[r] = 0
                    if first_track[r] < 0:
                        first_track[r] = n
                        track_error[r] = rx.frequency()[r] - link.offset_at(n)[r]
                elif passing:
                    restarted[r] = True
                    restarts[r] += 1
                    ticks[r] = 0
                    sums[:, r] = 0.0
                    mark[r] = avg[r]
                elif not car_flag[r]:
                    to_search([r], "verify carrier flag")
                elif sums[0, r] < 0 or sums[1, r] < 0:
                    to_search([r], "verify sums")
                else:
                    to_search([r], "verify tail")

        # TRACK: the loss statistic and the carrier flag; a loss starts a new round
        rows = rows_all[state == TRACK]
        if rows.size:
            ticks[rows] += 1
            x = np.clip((peak + res) / (peak_on + res_on), -LOSS_CLIP, LOSS_CLIP) - loss_level
            part_sum[rows] += x[rows]
            ends = rows[ticks[rows] % PART == 0]
            parts[ends] = np.roll(parts[ends], 1, axis=1)
            parts[ends, 0] = part_sum[ends]
            part_sum[ends] = 0.0
            parts_done[ends] += 1
            loss = (parts_done[rows] >= PARTS) & (parts[rows].sum(axis=1) < 0)
            for kind, lost in (("TRACK loss statistic", rows[loss]), ("TRACK carrier flag", rows[~loss & ~car_flag[rows]])):
                if lost.size:
                    timing = link.timing_error(acq.SPS * n + rx.shift + rx.tau)
                    offset = rx.frequency() - link.offset_at(n)
                    for r in lost:
                        notes[r].append(f"{kind} at {n} ({timing[r]:+.2f} samples, {100 * offset[r]:+.3f}% of Rs, "
                                        f"{n - first_track[r]} after TRACK)")
                    tim_shift[lost] = TIM_ACQ
                    to_search(lost, kind)
    positions[SYMBOLS] = positions[SYMBOLS - 1]

    records = [judge(link, r, decided[r], positions[:, r], tracking[r], first_track[r], rounds[r], restarts[r],
                     track_error[r]) for r in range(b)]
    for record, ending, note in zip(records, endings, notes):
        record["endings"] = ending
        record["notes"] = note
    return records


def judge(link, r, decided, positions, tracking, first_track, rounds, restarts, track_error):
    """Frame lock and the first good frame from the decisions, as the top-level test judges them."""
    record = dict(track=int(first_track), lock=-1, good=-1, rounds=int(rounds), restarts=int(restarts),
                  track_error=float(track_error), freq=float(link.freq[r]))
    if first_track < 0:
        return record

    # transmitter symbol of each decision, at the offset that fits the symbols in TRACK
    times = channel.clock_positions(positions[:len(decided)] + link.delay[r], link.ppm) / acq.SPS
    # the instant in TRACK sits half a symbol from the boundary of the count
    angle = 2 * np.pi * times[tracking[:len(times)]]
    centre = np.angle(np.mean(np.exp(1j * angle))) / (2 * np.pi)
    nominal = np.floor(times - centre + 0.5).astype(np.int64)
    data = link.data[r]
    valid = (decided >= 0) & (nominal >= 0) & (nominal < data.size - 8)
    best, offset = -1, 0
    for shift in range(-4, 5):
        index = np.clip(nominal + shift, 0, data.size - 1)
        hits = np.sum((decided == data[index]) & valid & tracking)
        if hits > best:
            best, offset = hits, shift
    index = np.clip(nominal + offset, 0, data.size - 1)
    wrong = np.where(valid, decided ^ data[index], 3)
    bits = (wrong & 1) + (wrong >> 1)

    # errors per transmitted symbol, and when that symbol left the trellis
    errors = np.full(data.size, 2, dtype=np.int64)
    seen = np.full(data.size, np.inf)
    out = np.arange(len(decided)) + 1 + TRACEBACK
    keep = valid
    errors[index[keep]] = bits[keep]
    seen[index[keep]] = out[keep]
    track_at = np.full(len(tracking) + TRACEBACK + 2, False)
    track_at[:len(tracking)] = tracking

    start = int(link.start[r])
    found = []
    syncs = range(start, data.size - FRAME_SYMBOLS, FRAME_SYMBOLS)
    for s in syncs:
        span = slice(s, s + SYNC_SYMBOLS)
        found.append((errors[span].sum() <= SYNC_ERRORS, seen[span].max()))
    run_length = 0
    for k, (ok, at) in enumerate(found):
        run_length = run_length + 1 if ok else 0
        if run_length > SYNC_CHECKS and np.isfinite(at):
            later = np.nonzero(track_at[int(at):])[0]
            if later.size:
                record["lock"] = int(at) + int(later[0])
                lock_frame = k
                break
    if record["lock"] < 0:
        return record
    for k in range(lock_frame, len(found)):
        s = syncs[k]
        span = slice(s, s + FRAME_SYMBOLS)
        if np.isfinite(seen[span]).all() and errors[span].sum() < GOOD_BER * 2 * FRAME_SYMBOLS:
            record["good"] = int(seen[span].max())
            break
    return record


def framed(record):
    return 0 < record["lock"] <= BUDGET and 0 < record["good"] <= BUDGET + GOOD_WAIT


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def job(args):
    pair, seeds, ppm, progress, schedule = args
    return pair, seeds, run(pair, seeds, ppm, progress, schedule)


def main():
    parser = argparse.ArgumentParser(description="Seeded cold starts of the threshold set through the controller")
    parser.add_argument("--trials", type=int, default=200, help="seeds per pair, from 1")
    parser.add_argument("--pairs", type=int, nargs="+", default=list(cpm.INDEX_PAIRS))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--batch", type=int, default=50)
    parser.add_argument("--seeds", type=int, nargs="+", help="run these seeds only")
    parser.add_argument("--progress", action="store_true", help="report every 1,000 symbols on stderr")
    parser.add_argument("--smoke", action="store_true")
    parser.add_argument("--search-dwell", type=int, default=SEARCH_DWELL)
    parser.add_argument("--fine-dwell", type=int, default=FINE_DWELL)
    parser.add_argument("--pll-dwell", type=int, default=PLL_DWELL)
    parser.add_argument("--verify-win", type=int, default=VERIFY_WIN)
    parser.add_argument("--fade", type=int, default=FADE, help="symbols of noise alone at the start")
    parser.add_argument("--keep-timing", action="store_true", help="a retry keeps the timing integrator")
    args = parser.parse_args()
    schedule = dict(SEARCH_DWELL=args.search_dwell, FINE_DWELL=args.fine_dwell, PLL_DWELL=args.pll_dwell,
                    VERIFY_WIN=args.verify_win, FADE=args.fade,
                    KEEP_TIMING=args.keep_timing)
    trials = 8 if args.smoke else args.trials

    chosen = args.seeds or list(range(1, trials + 1))
    jobs = []
    for pair in args.pairs:
        for sign, ppm in ((1, PPM), (0, -PPM)):
            seeds = [s for s in chosen if s % 2 == sign]
            for c in range(0, len(seeds), args.batch):
                jobs.append((pair, seeds[c:c + args.batch], ppm, args.progress, schedule))
    results = {}
    with ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for pair, seeds, records in pool.map(job, jobs):
            for seed, record in zip(seeds, records):
                results[(pair, seed)] = record

    label = "seeds " + (" ".join(str(v) for v in chosen) if args.seeds else f"1 to {trials}")
    print(f"cold starts of the threshold set through the controller model, {label} per pair: offset "
          f"within +-{100 * MAX_OFFSET:.0f}% of Rs, ramp +-{RAMP:.0e} Rs per symbol, +{PPM:.0f} ppm on odd and "
          f"-{PPM:.0f} ppm on even seeds, timing, phase and payload start from the seed")
    print(f"  framed: frame lock in TRACK within {BUDGET} symbols (sync of {2 * SYNC_SYMBOLS} bits, {SYNC_ERRORS} "
          f"errors, {SYNC_CHECKS} checks, frames of {2 * FRAME_SYMBOLS} bits) and a frame below {GOOD_BER:g} BER "
          f"within {BUDGET + GOOD_WAIT}")
    print(f"  {'pair':<13} {'Eb/N0':>5} {'framed':>8} {'+ppm':>7} {'-ppm':>7} {'TRACK':>6} {'lock med':>8} "
          f"{'lock max':>8} {'retries':>7} {'restarts':>8} {'TRACK err rms %':>15}")
    worst = 1.0
    for pair in args.pairs:
        rows = [(seed, results[(pair, seed)]) for seed in chosen]
        ok = [framed(r) for _, r in rows]
        plus = sum(o for (s, _), o in zip(rows, ok) if s % 2)
        minus = sum(o for (s, _), o in zip(rows, ok) if not s % 2)
        locks = sorted(r["lock"] for (_, r), o in zip(rows, ok) if o)
        tracked = [r for _, r in rows if r["track"] >= 0]
        err = np.array([r["track_error"] for r in tracked])
        worst = min(worst, sum(ok) / len(ok))
        med = f"{locks[len(locks) // 2]:8d}" if locks else f"{'-':>8}"
        top = f"{locks[-1]:8d}" if locks else f"{'-':>8}"
        rms = f"{100 * np.sqrt(np.mean(err ** 2)):15.3f}" if err.size else f"{'-':>15}"
        print(f"  {cpm.PAIR_NAMES[pair]:<13} {THRESHOLD_EBN0[pair]:5.2f} {sum(ok):4d}/{len(ok):<3d} "
              f"{plus:3d}/{sum(s % 2 for s, _ in rows):<3d} {minus:3d}/{sum(1 - s % 2 for s, _ in rows):<3d} "
              f"{len(tracked):6d} {med} {top} "
              f"{sum(r['rounds'] > 1 for _, r in rows):7d} {sum(r['restarts'] for _, r in rows):8d} {rms}")
        tally = {}
        for _, r in rows:
            for ending in r["endings"]:
                tally[ending] = tally.get(ending, 0) + 1
        print("    rounds ended by: " + (", ".join(f"{k} {v}" for k, v in sorted(tally.items())) or "none"))
        missed = [(seed, r) for (seed, r), o in zip(rows, ok) if not o]
        print(f"    missed seeds: {' '.join(str(seed) for seed, _ in missed) if missed else 'none'}")
        for seed, r in missed:
            print(f"      seed {seed:3d}: offset {100 * r['freq']:+.3f}%, first TRACK {r['track']}, frame lock "
                  f"{r['lock']}, good frame {r['good']}, rounds {r['rounds']}, verify restarts {r['restarts']}, "
                  f"frequency at the first TRACK {100 * r['track_error']:+.3f}% of Rs, rounds ended by "
                  f"{', '.join(r['endings']) or 'none'}")
            for note in r["notes"]:
                print(f"        {note}")
    verdict = "met" if worst >= 0.98 else "not met"
    if args.smoke:
        verdict = "not judged in the smoke run"
    print(f"verdict: model target of 98% framed {verdict}, worst pair {100 * worst:.1f}%")
    return 0


if __name__ == "__main__":
    sys.exit(main())
