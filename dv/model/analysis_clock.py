#!/usr/bin/env python3
# ============================================================================
# analysis_clock.py : sample-clock error through the acquisition search
# ============================================================================

import argparse
import sys
from concurrent.futures import ProcessPoolExecutor

import numpy as np

import analysis_acq as acq
from pcpm_model import cpm, sync

# ----------------------------------------------------------------------------
# Link and loop constants
# ----------------------------------------------------------------------------
THRESHOLD_EBN0  = {0: 9.13, 1: 8.00, 2: 5.78}      # threshold set of the top-level trials
CLOCK_PPM       = (100.0, 0.0, -100.0)
PULL_IN         = 0.75           # samples
INPUT_SPS       = 5.0            # top-level input rate, sets the Farrow scale and AGC level
Y_ON_LSB        = 25600.0        # |Y_on| at the AGC reference
ERROR_LIMIT     = 32767.0        # detector clamp, LSB
CHECK_SYMBOLS   = 1024
SMEAR_ERRORS    = (0.0, 0.25, 0.5)
CURVE_ERRORS    = (-1.5, -1.25, -1.0, -0.75, -0.5, -0.25, 0.0, 0.25, 0.5, 0.75, 1.0, 1.25, 1.5)
CURVE_SYMBOLS   = 600
WRONG_SER       = 0.2
WALK_PPM        = 300.0
AGC_START       = 1.32           # AGC gain at enable over its settled value, threshold Eb/N0
AGC_SETTLE      = 126.0          # symbols, within 2% of the settled gain after 350
PICKS           = ("contrast", "ratio", "warmup")
ERR_SHIFT       = {0: 14, 1: 15, 2: 16}  # scale of the referenced error per index pair
RUN_NEVER       = 8              # gate setting that never closes


def agc_level(ebn0_db):
    """Signal share of the AGC level at the input rate."""
    esn0 = 2.0 * 10.0 ** (ebn0_db / 10.0)
    return np.sqrt(1.0 / (1.0 + INPUT_SPS / esn0))


class TimingLoop:
    """Early-late loop of the design at its acquisition shifts, in 4-sps samples.

    The error is taken along the running mean R of the on-time correlations
    and gated inside runs of period one or two, as in the design (loops
    chapter, sections 3.1 and 3.2). A correction of corr moves the instant
    by 4 corr 2^-30 Farrow input samples per symbol, which are 4/INPUT_SPS
    of an output sample. With detector False the loop takes the earlier
    error Re(Y_l - Y_e) against the carrier alone.
    """

    def __init__(self, rx, ebn0_db, shifts=None, detector=True):
        regs = sync.SyncRegs()
        self.rx = rx
        self.level = Y_ON_LSB * agc_level(ebn0_db)
        self.referenced = detector
        self.ref_shift = regs.tim_info_shift
        self.gate_run = regs.tim_info_run if regs.tim_info_en else RUN_NEVER
        self.err_shift = ERR_SHIFT[rx.pair]
        self.ref = np.full(rx.trials, acq.REF_LEVEL, dtype=complex)
        self.kept = np.zeros(rx.trials, dtype=np.int64)
        self.last = np.zeros(rx.trials, dtype=np.int64)
        self.run = np.zeros(rx.trials, dtype=np.int64)
        self.integ = np.zeros(rx.trials)
        self.pending = []
        self.gains(shifts)

    def gains(self, shifts=None):
        regs = sync.SyncRegs()
        kp, ki = shifts or (regs.tim_kp_acq, regs.tim_ki_acq)
        scale = (4.0 / INPUT_SPS) * 4.0 * 2.0 ** (14 - 30)
        self.kp = scale * 2.0 ** -kp
        self.ki = scale * 2.0 ** -ki

    def error(self, y, u):
        lsb = self.level / acq.REF_LEVEL
        if not self.referenced:
            return np.clip((y[2].real - y[1].real) * lsb, -ERROR_LIMIT, ERROR_LIMIT)
        product = ((y[2] - y[1]) * np.conj(self.ref)).real * lsb * lsb
        e = np.clip(np.floor(product / 2.0 ** self.err_shift), -ERROR_LIMIT, ERROR_LIMIT)
        self.ref = self.ref + (y[0] - self.ref) / 2.0 ** self.ref_shift
        if u is not None:
            self.run = np.where(u == self.kept, np.minimum(self.run + 1, 7), 0)
            self.kept = self.last
            self.last = u
            e = np.where(self.run >= self.gate_run, 0.0, e)
        return e

    def update(self, y, warm, u=None, run=True):
        e = np.where(warm & run, self.error(y, u), 0.0)
        self.integ += self.ki * e
        self.pending.append(self.kp * e + self.integ)
        if len(self.pending) > acq.LOOP_DELAY:
            self.rx.tau += self.pending.pop(0)

    def ppm(self):
        """Clock error held in the integrator."""
        return -1e6 * self.integ / acq.SPS


# ----------------------------------------------------------------------------
# First round
# ----------------------------------------------------------------------------
def error_now(rx, link):
    return link.timing_error(acq.SPS * rx.n + rx.shift + rx.tau)


def first_round(pair, trials, seed, ppm, ebn0_db, preload=False, fine_shifts=None, fine_hold=False, detector=True,
                agc=False, pick="contrast"):
    """SEARCH, FINE with the timing loop, PLL and VERIFY from a cold start.

    Every clock error of a seed shares its data, offsets, timing and noise.
    With preload, FINE starts from the vertex of a parabola through the
    contrasts of the chosen phase and its two neighbours. fine_shifts sets
    the loop shifts of FINE alone in place of the acquisition pair, and
    fine_hold stops the loop in FINE.
    detector False takes the earlier error against the carrier alone.
    With agc the input gain settles from AGC_START over the first symbols.
    pick chooses the coarse pick rule: the largest contrast, the largest
    contrast over the mean score of its dwell, or the largest contrast after
    one coarse dwell whose result is discarded.
    """
    rng = np.random.default_rng([seed, pair, trials, 7])
    extra = acq.GUARD + acq.SEARCH_DWELL if pick == "warmup" else 0
    link = acq.Link(pair, trials, acq.round_symbols() + CHECK_SYMBOLS + 64 + extra, rng, ebn0_db, ppm=ppm)
    rx = acq.Receiver(link)
    rows = np.arange(trials)
    base = rx.shift.copy()
    if agc:
        link.gain = lambda position: 1.0 + (AGC_START - 1.0) * np.exp(-position / (acq.SPS * AGC_SETTLE))
    if pick == "warmup":
        acq.search(rx, acq.COARSE_GRID, acq.SEARCH_DWELL)

    # coarse dwells, timing loop stopped with a cleared integrator
    centre = np.zeros((4, trials))
    contrast = np.zeros((4, trials))
    cell = np.zeros((4, trials), dtype=np.int64)
    for d in range(4):
        rx.shift = base + d
        centre[d] = link.timing_error(acq.SPS * (rx.n + acq.GUARD + acq.SEARCH_DWELL // 2) + rx.shift)
        score = acq.search(rx, acq.COARSE_GRID, acq.SEARCH_DWELL).reshape(trials, -1)
        contrast[d] = score.max(axis=1) - score.mean(axis=1)
        if pick == "ratio":
            contrast[d] /= np.maximum(score.mean(axis=1), 1e-9)
        cell[d] = np.argmax(score, axis=1)
    best = np.argmax(contrast, axis=0)
    rx.shift = base + best
    rx.hyp = cell[best, rows] % 2
    rx.omega = 2 * np.pi * acq.COARSE_GRID[cell[best, rows] // 2] / acq.SPS
    coarse_err = rx.frequency() - link.offset_at(rx.n)
    pick_err = centre[best, rows]
    if preload:
        below = contrast[(best - 1) % 4, rows]
        above = contrast[(best + 1) % 4, rows]
        curve = np.maximum(2 * contrast[best, rows] - below - above, 1e-9)
        rx.tau += np.clip(0.5 * (above - below) / curve, -0.5, 0.5)
    fine_start = error_now(rx, link)

    # fine dwell with the timing loop running on the main trellis
    regs = sync.SyncRegs()
    loop = TimingLoop(rx, ebn0_db, fine_shifts or (regs.tim_kp_acq, regs.tim_ki_acq), detector)
    fine = acq.SearchTrellis(pair, trials, acq.FINE_GRID, rx.n)
    walk = np.zeros(trials)
    for j in range(acq.GUARD + acq.FINE_DWELL):
        z = rx.step()
        fine.step(z, count=j >= acq.GUARD)
        y, u = rx.decided()
        loop.update(y, j >= acq.TENT_DEPTH + 2, u, run=not fine_hold)
        walk = np.maximum(walk, np.abs(loop.ppm()))
    loop.gains()
    rx.omega = rx.omega + 2 * np.pi * acq.FINE_GRID[np.argmax(fine.score[rows, :, rx.hyp], axis=1)] / acq.SPS
    fine_err = rx.frequency() - link.offset_at(rx.n)
    pll_start = error_now(rx, link)

    # PLL and verify, the carrier loops of the acquisition model
    rx.reset_trellis()
    loops = acq.Loops(rx, fll=False, timing=False)
    sums = np.zeros((2, trials))
    for j in range(acq.PLL_DWELL + acq.VERIFY_WIN):
        z = rx.step()
        y, u = rx.decided()
        peak, resolver = loops.update(z, y, j >= acq.TENT_DEPTH + 2)
        loop.update(y, j >= acq.TENT_DEPTH + 2, u)
        if j >= acq.PLL_DWELL:
            sums += [peak, resolver]
    peak, resolver = sums / acq.VERIFY_WIN
    passed = (peak > acq.PEAK_ON[pair]) & (resolver > acq.RES_ON[pair])
    verify_end = error_now(rx, link)
    held = loop.ppm()

    # tentative symbol errors after the round at the best alignment
    start = rx.n
    got = np.zeros((trials, CHECK_SYMBOLS), dtype=np.int64)
    for j in range(CHECK_SYMBOLS):
        z = rx.step()
        y, u = rx.decided()
        loops.update(z, y, True)
        loop.update(y, True, u)
        got[:, j] = u
    ser = np.ones(trials)
    for b in range(trials):
        lead = (acq.SPS * (start - 1 - acq.TENT_DEPTH) + rx.shift[b] + rx.tau[b] + link.delay[b]) * (1 + ppm * 1e-6)
        nominal = int(np.round(lead / acq.SPS))
        for slip in range(-3, 4):
            index = nominal + slip + np.arange(64, CHECK_SYMBOLS)
            if 0 <= index[0] and index[-1] < link.data.shape[1]:
                ser[b] = min(ser[b], np.mean(got[b, 64:] != link.data[b, index]))

    nearest = np.argmin(np.abs(centre), axis=0)
    return dict(best=best, nearest=nearest, pick=pick_err, fine=fine_start, pll=pll_start, end=verify_end, walk=walk,
                held=held, passed=passed, ser=ser, coarse=coarse_err, fine_freq=fine_err,
                contrast=contrast[best, rows])


# ----------------------------------------------------------------------------
# One coarse dwell at a set timing error
# ----------------------------------------------------------------------------
def smear(pair, trials, seed, ppm, ebn0_db, error):
    """Contrast and coarse cell of one dwell whose centre lies error samples late."""
    rng = np.random.default_rng([seed, pair, trials, 8])
    centre = acq.SPS * (acq.GUARD + acq.SEARCH_DWELL // 2)
    delay = (error - centre * ppm * 1e-6) % acq.SPS
    link = acq.Link(pair, trials, acq.GUARD + acq.SEARCH_DWELL + 64, rng, ebn0_db, delay=delay, ppm=ppm)
    rx = acq.Receiver(link)
    rx.shift[:] = 0
    score = acq.search(rx, acq.COARSE_GRID, acq.SEARCH_DWELL).reshape(trials, -1)
    cell = np.argmax(score, axis=1)
    found = acq.COARSE_GRID[cell // 2]
    right = np.abs(found - link.offset_at(acq.GUARD + acq.SEARCH_DWELL // 2)) <= 0.003 + 1e-9
    return dict(contrast=score.max(axis=1) - score.mean(axis=1), right=right)


# ----------------------------------------------------------------------------
# Detector mean at a held timing error
# ----------------------------------------------------------------------------
def curve(pair, trials, seed, ebn0_db, error):
    """Mean early-late error over |Y_on| with the carrier known and the timing held."""
    rng = np.random.default_rng([seed, pair, trials, 9])
    link = acq.Link(pair, trials, CURVE_SYMBOLS + 64, rng, ebn0_db, freq=0.0, delay=0.0,
                    phase=np.zeros(trials), max_ramp=0.0)
    rx = acq.Receiver(link)
    rx.tau[:] = error
    total = np.zeros(trials)
    for j in range(CURVE_SYMBOLS):
        rx.step()
        y = rx.decided()[0]
        if j >= 64:
            total += (y[2].real - y[1].real) / acq.REF_LEVEL
    return dict(mean=total / (CURVE_SYMBOLS - 64))


def job(args):
    kind, pair, trials, seed, ppm, extra = args
    ebn0_db = THRESHOLD_EBN0[pair]
    if kind == "round":
        preload, fine_shifts, fine_hold, detector, agc, pick = extra
        return args, first_round(pair, trials, seed, ppm, ebn0_db, preload, fine_shifts, fine_hold, detector,
                                 agc, pick)
    if kind == "curve":
        return args, curve(pair, trials, seed, ebn0_db, extra)
    return args, smear(pair, trials, seed, ppm, ebn0_db, extra)


def merge(parts):
    return {key: np.concatenate([p[key] for p in parts]) for key in parts[0]}


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Sample-clock error through the acquisition search")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--trials", type=int, default=160, help="first rounds per pair and clock error")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--pairs", type=int, nargs="+", default=list(cpm.INDEX_PAIRS))
    parser.add_argument("--preload", action="store_true",
                        help="start FINE from the contrast vertex instead of the chosen phase")
    parser.add_argument("--fine-shifts", type=int, nargs=2, metavar=("KP", "KI"),
                        help="timing loop shifts in FINE instead of the acquisition pair")
    parser.add_argument("--fine-hold", action="store_true", help="timing loop stopped in FINE")
    parser.add_argument("--agc", action="store_true", help="input gain settling from its reset value")
    parser.add_argument("--pick", choices=PICKS, default="contrast", help="coarse pick rule")
    parser.add_argument("--old-detector", action="store_true",
                        help="timing error Re(Y_l - Y_e) against the carrier alone")
    parser.add_argument("--smoke", action="store_true")
    args = parser.parse_args()
    variant = (args.preload, tuple(args.fine_shifts) if args.fine_shifts else None, args.fine_hold,
               not args.old_detector, args.agc, args.pick)
    changed = (args.preload or args.fine_shifts or args.fine_hold or args.old_detector or args.agc
               or args.pick != "contrast")
    trials = 16 if args.smoke else args.trials
    chunk = min(trials, 40)
    smear_trials = 16 if args.smoke else 80

    jobs = []
    for pair in args.pairs:
        for ppm in CLOCK_PPM:
            for c in range(0, trials, chunk):
                jobs.append(("round", pair, min(chunk, trials - c), args.seed + c // chunk, ppm, variant))
            if not changed:
                for error in SMEAR_ERRORS:
                    jobs.append(("smear", pair, smear_trials, args.seed, ppm, error))
        if not changed:
            for error in CURVE_ERRORS:
                jobs.append(("curve", pair, 8 if args.smoke else 32, args.seed, 0.0, error))
    results = {}
    with ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for (kind, pair, _, _, ppm, extra), value in pool.map(job, jobs):
            results.setdefault((kind, pair, ppm, extra), []).append(value)

    regs = sync.SyncRegs()
    print(f"clock error through the first acquisition round, {trials} cold starts per pair and clock error, "
          f"Eb/N0 of the top-level threshold set")
    if args.preload:
        print("  variant: FINE starts from the contrast vertex of the chosen phase and its neighbours")
    if args.fine_shifts:
        print(f"  variant: timing loop shifts kp {args.fine_shifts[0]}, ki {args.fine_shifts[1]} in FINE")
    if args.fine_hold:
        print("  variant: timing loop stopped in FINE")
    if args.agc:
        print(f"  variant: input gain from {AGC_START:g} of its settled value, time constant {AGC_SETTLE:g} symbols")
    if args.pick != "contrast":
        print(f"  variant: coarse pick by {args.pick}")
    if args.old_detector:
        print("  variant: timing error Re(Y_l - Y_e) against the carrier alone, no information gate")
    print(f"  timing loop stopped in SEARCH with I cleared, running from FINE at shifts kp {regs.tim_kp_acq}, "
          f"ki {regs.tim_ki_acq} ({INPUT_SPS:g} input samples per symbol); every clock error of a seed "
          "shares its data, offsets, timing and noise")
    print("  timing errors in 4-sps samples, positive late; pick: at the centre of the chosen dwell; "
          "FINE and PLL: at the first symbol")
    head = (f"  {'pair':<13} {'ppm':>5} {'pick rms':>8} {'FINE rms':>8} {'FINE mean':>9} {'>0.75':>6} "
            f"{'PLL rms':>7} {'>0.75':>6} {'end >0.75':>9} {'nearest':>7} {'pass':>5} {'lock':>5} "
            f"{'wrong':>5} {'held ppm':>9} {'FINE walk':>9}")
    print(head)
    summary = {}
    for pair in args.pairs:
        for ppm in CLOCK_PPM:
            r = merge(results[("round", pair, ppm, variant)])
            good = r["passed"] & (r["ser"] < acq.MAX_SER)
            wrong = r["passed"] & (r["ser"] >= WRONG_SER)
            beyond = np.abs(r["fine"]) > PULL_IN
            summary[(pair, ppm)] = (beyond, good, r)
            held = r["held"][good]
            held_text = f"{np.median(held):9.0f}" if held.size else f"{'-':>9}"
            print(f"  {cpm.PAIR_NAMES[pair]:<13} {ppm:+5.0f} {np.sqrt(np.mean(r['pick'] ** 2)):8.3f} "
                  f"{np.sqrt(np.mean(r['fine'] ** 2)):8.3f} {np.mean(r['fine']):+9.3f} "
                  f"{100 * np.mean(beyond):5.1f}% {np.sqrt(np.mean(r['pll'] ** 2)):7.3f} "
                  f"{100 * np.mean(np.abs(r['pll']) > PULL_IN):5.1f}% {100 * np.mean(np.abs(r['end']) > PULL_IN):8.1f}% "
                  f"{100 * np.mean(r['best'] == r['nearest']):6.1f}% {int(r['passed'].sum()):5d} {int(good.sum()):5d} "
                  f"{int(wrong.sum()):5d} {held_text} {100 * np.mean(r['walk'] > WALK_PPM):8.1f}%")
    print("  >0.75: share of rounds beyond the pull-in; nearest: chosen dwell is the one nearest the symbol "
          "start; lock: verify passed and SER below 5%; wrong: verify passed at SER 20% or more; held: median "
          f"clock error in I after the round's locks; FINE walk: share whose I passed {WALK_PPM:.0f} ppm in FINE")

    print("first rounds by chosen dwell: rounds, share beyond the pull-in at FINE, locks")
    for pair in args.pairs:
        for ppm in CLOCK_PPM:
            beyond, good, r = summary[(pair, ppm)]
            parts = []
            for d in range(4):
                take = r["best"] == d
                if take.any():
                    parts.append(f"d{d} {int(take.sum()):3d} {100 * np.mean(beyond[take]):5.1f}% "
                                 f"{int(good[take].sum()):3d}")
            print(f"  {cpm.PAIR_NAMES[pair]:<13} {ppm:+5.0f}   " + "   ".join(parts))

    print("locks of the first round by timing error at the start of FINE")
    for pair in args.pairs:
        for ppm in CLOCK_PPM:
            beyond, good, r = summary[(pair, ppm)]
            inside = ~beyond
            text = f"within {int(good[inside].sum())}/{int(inside.sum())}"
            if beyond.any():
                text += f", beyond {int(good[beyond].sum())}/{int(beyond.sum())}"
            print(f"  {cpm.PAIR_NAMES[pair]:<13} {ppm:+5.0f}   {text}")

    if changed:
        print_verdict(args.pairs, summary)
        return 0
    print(f"one coarse dwell of {acq.SEARCH_DWELL} symbols whose centre lies a set error late, {smear_trials} "
          "trials: mean contrast against 0 ppm, and share with the nearest frequency cell")
    for pair in args.pairs:
        parts = []
        for error in SMEAR_ERRORS:
            still = merge(results[("smear", pair, 0.0, error)])
            for ppm in CLOCK_PPM:
                r = merge(results[("smear", pair, ppm, error)])
                parts.append(f"{error:.2f}/{ppm:+.0f}: {np.mean(r['contrast']) / np.mean(still['contrast']):.3f} "
                             f"{100 * np.mean(r['right']):3.0f}%")
        print(f"  {cpm.PAIR_NAMES[pair]:<13} " + "  ".join(parts))

    print("early-late detector mean over |Y_on| at a held timing error, carrier known, samples "
          + " ".join(f"{e:+g}" for e in CURVE_ERRORS))
    for pair in args.pairs:
        means = [np.mean(merge(results[("curve", pair, 0.0, e)])["mean"]) for e in CURVE_ERRORS]
        print(f"  {cpm.PAIR_NAMES[pair]:<13} " + " ".join(f"{m:+7.3f}" for m in means))
    print_verdict(args.pairs, summary)
    return 0


def print_verdict(pairs, summary):
    locks = {ppm: sum(int(summary[(p, ppm)][1].sum()) for p in pairs) for ppm in CLOCK_PPM}
    worst = {ppm: max(np.mean(summary[(p, ppm)][0]) for p in pairs) for ppm in CLOCK_PPM}
    print(f"verdict: first-round locks {locks[100.0]}, {locks[0.0]} and {locks[-100.0]} at +100, 0 and -100 ppm; "
          f"beyond the pull-in at FINE in up to {100 * worst[100.0]:.1f}%, {100 * worst[0.0]:.1f}% and "
          f"{100 * worst[-100.0]:.1f}% of first rounds of a pair")


if __name__ == "__main__":
    sys.exit(main())
