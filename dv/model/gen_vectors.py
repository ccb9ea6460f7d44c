#!/usr/bin/env python3
# ============================================================================
# gen_vectors.py : expected per-unit streams from the models
# ============================================================================

import argparse
import os
import sys
from dataclasses import replace

import numpy as np

from pcpm_model import chain, channel, conditioner, cpm, fs, mf, nco, rsmp, ssp, stimulus, sync, vit

GENERATORS = {}
REPLAYS = {}


def generator(name):
    def register(func):
        GENERATORS[name] = func
        return func
    return register


def replayer(name):
    def register(func):
        REPLAYS[name] = func
        return func
    return register


def write_lines(path, header, rows):
    with open(path, "w") as handle:
        handle.write(f"# {header}\n")
        for row in rows:
            handle.write(" ".join(str(v) for v in row) + "\n")


def read_lines(path):
    with open(path) as handle:
        return [line.split() for line in handle if line.strip() and not line.startswith("#")]


def clip16(value):
    return int(np.clip(round(value), -32768, 32767))


# ----------------------------------------------------------------------------
# pcpm_in
# ----------------------------------------------------------------------------
IN_FIELDS = ("dc_freeze", "dc_enable", "imp_enable", "agc_enable", "clip_enable", "clip_run")
IN_CLIP_RUN = 3
IN_ONE_RAIL = ((0.56, 0, 40, 1), (0.71, 0, 40, 0), (0.73, IN_CLIP_RUN - 1, 30, 0))
IN_AT_THRESHOLD = ((0.57, 20, 0x7FF0), (0.58, 20, 0x7FEF))


@generator("in")
def in_generate(out, seed, length):
    """CPM with DC, impulse bursts, a level step, a freeze and disables,
    20 dB bursts clipped at the rail of the strong half, stretches with one
    half held at full scale, and both halves at and just below full scale."""
    rng = np.random.default_rng(seed)
    count = max(20000, length)
    data = cpm.random_symbols(count // 5 + 2, rng)
    x = 0.08 * cpm.modulate(data, 0, 5.0, num_samples=count)
    x = channel.awgn(x, 10.0, 5.0, rng, amplitude=0.08) + (0.02 - 0.01j)
    x[count // 2:] *= 8.0
    for start in range(count // 10, count, count // 5):
        x[start:start + 50] += 2.0 * channel.box_muller(50, rng)

    # Clipped bursts: detector at its reset setting, N = 1, detection off,
    # and impulse blanking off
    for start, size in ((0.60, 50), (0.65, 30), (0.75, 50), (0.85, 50)):
        start = int(start * count)
        x[start:start + size] += 6.4 * channel.box_muller(size, rng)
    changes = {int(0.3 * count): ("dc_freeze", 1), int(0.4 * count): ("dc_freeze", 0),
               int(0.64 * count): ("clip_run", 1), int(0.66 * count): ("clip_run", IN_CLIP_RUN),
               int(0.74 * count): ("clip_enable", 0), int(0.76 * count): ("clip_enable", 1),
               int(0.8 * count): ("imp_enable", 0), int(0.9 * count): ("dc_enable", 0)}
    paths = []
    for width in (16, 14, 12):
        i, q = channel.quantize(x, width, 1.0)

        # one half held at a rail, after N - 1 samples on both in the last
        top = ((1 << (width - 1)) - 1) << (16 - width)
        for where, lead, size, half in IN_ONE_RAIL:
            start = int(where * count)
            i[start:start + lead + size * (1 - half)] = top
            q[start:start + lead + size * half] = -32768

        # both halves at 0x7FF0, then one code below it
        for where, size, value in IN_AT_THRESHOLD:
            start = int(where * count)
            value &= ~((1 << (16 - width)) - 1)
            i[start:start + size] = value
            q[start:start + size] = -value
        words = channel.pack_tdata(i, q)
        state = {"dc_freeze": 0, "dc_enable": 1, "imp_enable": 1, "agc_enable": 1,
                 "clip_enable": 1, "clip_run": IN_CLIP_RUN}
        rows = [("W", width)]
        for n, word in enumerate(words):
            if n in changes:
                state[changes[n][0]] = changes[n][1]
            rows.append((f"{int(word):08x}",) + tuple(state[k] for k in IN_FIELDS))
        path = os.path.join(out, f"in_w{width}_in.txt")
        write_lines(path, "W sample_w | tdata " + " ".join(IN_FIELDS) +
                          " (other registers at their reset values)", rows)
        paths.append(path)
    return paths


@replayer("in")
def in_replay(path, out):
    rows = read_lines(path)
    width = int(rows[0][1])
    settings = conditioner.settings_from_registers(sample_w=width)
    stage = conditioner.InputStage()
    outputs = []
    for row in rows[1:]:
        flags = {k: bool(int(v)) for k, v in zip(IN_FIELDS[:5], row[1:6])}
        o = stage.sample(int(row[0], 16), replace(settings, clip_run=int(row[6]), **flags))
        outputs.append(tuple(o[k] for k in ("i", "q", "blank", "impulse", "gain", "dc_i", "dc_q", "blanking")))
    name = os.path.basename(path).replace("_in.txt", "_out.txt")
    write_lines(os.path.join(out, name), "i q blank impulse gain dc_i dc_q blanking", outputs)
    return f"{name}: {len(outputs)} samples"


# ----------------------------------------------------------------------------
# pcpm_rsmp
# ----------------------------------------------------------------------------
BLANK_RUNS = (1, 1, 3, 17, 64)


def blank_marks(count, rng):
    """Blanked samples of one segment: two single samples and runs of 3, 17
    and 64, apart from each other, zeroed and flagged as the blanker does."""
    marks = set()
    slot = count // (len(BLANK_RUNS) + 1)
    for place, run in enumerate(rng.permutation(BLANK_RUNS)):
        start = (place + 1) * slot - int(rng.integers(0, max(1, slot // 2)))
        marks.update(range(start, min(start + int(run), count)))
    return marks


def rsmp_rows(rng, segments, symbols):
    rows = []
    for rate, factor, mode, ppm in segments:
        count = int(symbols * rate)
        data = cpm.random_symbols(symbols + 4, rng)
        x = 8000 * cpm.modulate(data, 1, rate, 0, 0.0, ppm, num_samples=count)
        x = channel.awgn(x, 15.0, rate, rng, amplitude=8000)
        farrow_rate = rate / factor / (2 if mode == rsmp.HB_DECIM else 1)
        rows.append(("C", factor, mode, int(round(rsmp.ONE * farrow_rate / 4))))
        slips = set(int(v) for v in rng.integers(count // 4, count, size=2))
        blanked = blank_marks(count, rng)
        for n, v in enumerate(x):
            if n in slips:
                rows.append(("L",))
            if n in blanked:
                rows.append(("S", 0, 0, 1))
            else:
                rows.append(("S", clip16(v.real), clip16(v.imag), 0))
    return rows


RSMP_HEADER = "C cic_factor hb_mode farrow_step (commit with new settings) | L (sync_slip) | S i q blank"


@generator("rsmp")
def rsmp_generate(out, seed, length):
    """Segments of each rate plan, each after a commit, with slips."""
    rng = np.random.default_rng(seed)
    segments = [(5.0, 1, rsmp.HB_BYPASS, 0.0), (7.9, 1, rsmp.HB_FILTER, 0.0), (11.0, 1, rsmp.HB_DECIM, 0.0),
                (15.8, 2, rsmp.HB_FILTER, 0.0), (444.0, 37, rsmp.HB_DECIM, 0.0), (4.0, 1, rsmp.HB_BYPASS, 100.0),
                (4.0, 1, 3, -100.0)]
    symbols = max(400, length // 40)
    rows = rsmp_rows(rng, segments, symbols)
    path = os.path.join(out, "rsmp_in.txt")
    write_lines(path, RSMP_HEADER, rows)
    return [path]


@replayer("rsmp")
def rsmp_replay(path, out):
    model = rsmp.Resampler()
    step = rsmp.ONE
    outputs = []
    for line, row in enumerate(read_lines(path)):
        if row[0] == "C":
            model.configure(int(row[1]), int(row[2]))
            step = int(row[3])
        elif row[0] == "L":
            model.slip()
        else:
            blank = len(row) > 3 and row[3] == "1"
            for o in model.push(int(row[1]), int(row[2]), step, blank):
                outputs.append((line,) + tuple(int(v) for v in o))
    write_lines(os.path.join(out, "rsmp_out.txt"),
                "input line (from 0, comments skipped) i q phase parity sym_start blank", outputs)
    return f"rsmp_out.txt: {len(outputs)} outputs"


# ----------------------------------------------------------------------------
# pcpm_nco
# ----------------------------------------------------------------------------
NCO_FIELDS = ("index_pair", "pll_kp_acq", "pll_ki_acq", "pll_kp_trk", "pll_ki_trk", "pll_en", "gear", "freq_hold")
NCO_FLAGS = ("pll_en", "gear", "freq_hold")


def freq_word(cycles_per_sample):
    return int(round(cycles_per_sample * 2 ** 32)) & nco.MASK32


@generator("nco")
def nco_generate(out, seed, length):
    """CPM at a 1.5% offset: loads, PLL at both gears with the gear steps,
    hold and clears.

    Loads also fall on a PLL update clock, in a hold and in a clear clock.
    At a length of 3,120 sync_gear stays high for about 360 updates, so the
    shifts step toward a changed PLL_TRK, ki by one on the first two steps
    and by two after, and on to the reset tracking pair.
    """
    rng = np.random.default_rng(seed)
    symbols = max(400, length // 4)
    count = 4 * symbols
    data = cpm.random_symbols(symbols, rng)
    x = cpm.modulate(data, 0, 4, 0, 0.37, num_samples=count)
    x = channel.awgn(6400 * channel.carrier(x, 4, 0.015, 0.0, 1.0), 12.0, 4, rng, amplitude=6400)
    clocks = np.cumsum(rng.choice([4, 5, 5, 6], size=count)) + 10
    phase3 = clocks[3::4]
    marks = [int(phase3[int(symbols * f)]) for f in (0.33, 0.34, 0.76, 0.8, 0.9, 0.45, 0.62)]
    controls = {
        0: nco.NcoControls(),
        marks[0]: nco.NcoControls(pll_en=True),
        marks[1]: nco.NcoControls(pll_en=True, gear=True),
        marks[5]: nco.NcoControls(pll_en=True, gear=True, pll_kp_trk=4, pll_ki_trk=18),
        marks[6]: nco.NcoControls(pll_en=True, gear=True),
        marks[2]: nco.NcoControls(pll_en=True, gear=True, freq_hold=True),
        marks[3]: nco.NcoControls(index_pair=2),
        marks[4]: nco.NcoControls(index_pair=2, pll_en=True, pll_kp_acq=3, pll_ki_acq=9),
    }
    events = {}
    for c, k in controls.items():
        events.setdefault(c, []).append(("K",) + tuple(int(getattr(k, f)) for f in NCO_FIELDS))
    blanked = blank_marks(count, rng)
    for j, (c, v) in enumerate(zip(clocks, x)):
        if j in blanked:
            events.setdefault(int(c), []).append(("S", 0, 0, j % 4, (j // 4) % 2, 1))
        else:
            events.setdefault(int(c), []).append(("S", clip16(v.real), clip16(v.imag), j % 4, (j // 4) % 2, 0))
    decided = [int(c) + 30 for c in phase3[symbols // 3:]]
    for c in decided:
        angle, magnitude = rng.normal(0.0, 0.6), rng.normal(25600, 3000)
        events.setdefault(c, []).append(("Y", int(magnitude * np.cos(angle)), int(magnitude * np.sin(angle))))
    loads = {int(clocks[40]): freq_word(0.0035),
             int(phase3[symbols // 6]): freq_word(0.00375),
             decided[12] + nco.PLL_UPDATE: freq_word(0.0036),
             (marks[2] + marks[3]) // 2: freq_word(-0.0041),
             marks[3] + 1: freq_word(0.002),
             marks[3] + 60: freq_word(-0.5),
             marks[4] + 2: freq_word(0.0037)}
    for c, word in loads.items():
        events.setdefault(c, []).append(("L", nco.to_signed32(word)))
    for c in (marks[3] + 1, marks[4] + 2):
        events.setdefault(c, []).append(("C",))
    rows = [(c,) + e for c in sorted(events) for e in events[c]]
    path = os.path.join(out, "nco_in.txt")
    write_lines(path, "clock K " + " ".join(NCO_FIELDS) + " (held from this clock) | clock S i q phase parity blank"
                      " | clock Y yon_re yon_im | clock L word (frequency load) | clock C (loop clear)", rows)
    return [path]


@replayer("nco")
def nco_replay(path, out):
    samples, yon, clears, controls, loads = {}, {}, [], {}, {}
    for row in read_lines(path):
        c = int(row[0])
        values = [int(v) for v in row[2:]]
        if row[1] == "K":
            controls[c] = nco.NcoControls(**{f: (bool(v) if f in NCO_FLAGS else v)
                                             for f, v in zip(NCO_FIELDS, values)})
        elif row[1] == "S":
            samples[c] = tuple(values)
        elif row[1] == "Y":
            yon[c] = tuple(values)
        elif row[1] == "L":
            loads[c] = values[0] & nco.MASK32
        else:
            clears.append(c)
    total = max(list(samples) + list(yon) + clears + list(controls) + list(loads)) + 40
    outputs, freq = nco.run(samples, total, yon, clears, controls, loads)
    write_lines(os.path.join(out, "nco_out.txt"), "clock i q phase parity blank", outputs)
    changes = [0] + [c for c in range(1, total) if freq[c] != freq[c - 1]]
    write_lines(os.path.join(out, "nco_freq.txt"), "clock value (from this clock on)",
                [(c, int(freq[c])) for c in changes])
    return f"nco_out.txt: {total} clocks, {len(outputs)} samples"


# ----------------------------------------------------------------------------
# pcpm_mf
# ----------------------------------------------------------------------------
@generator("mf")
def mf_generate(out, seed, length):
    """Noisy derotated samples, a broken run, commits, decision requests and
    a change of the selected hypothesis.

    A request for symbol n follows the first sample of symbol n + 3, and the
    commits follow a gap after the last complete symbol, so the stream has
    one outcome whatever the sample spacing of the testbench (at least 4
    clocks, commit at least 32 clocks after the previous sample). A change
    of the selected hypothesis comes just before the first sample of a
    symbol, and the testbench applies it after the previous symbol's beats
    have started.
    """
    rng = np.random.default_rng(seed)
    rows = []
    hyp_sel = 0
    model = mf.MatchedFilter(0, hyp_sel=hyp_sel)
    for index_set in range(3):
        symbols = max(64, length // 12)
        switches = {int(0.4 * symbols): 1 - hyp_sel, int(0.7 * symbols): hyp_sel}
        data = cpm.random_symbols(symbols, rng)
        i, q, phase, parity = stimulus.derotated_samples(data, index_set, index_set % 2, 8192, 8.0, rng,
                                                         phase=2 * np.pi * rng.random())
        phase = phase.copy()
        phase[4 * (symbols // 3) + 2] = 3
        blanked = blank_marks(len(i), rng)
        i, q = i.copy(), q.copy()
        for j in blanked:
            i[j], q[j] = 0, 0
        model.commit(index_set)
        model.hyp_sel = hyp_sel
        rows.append(("P", index_set))
        requested = set()
        start = len(model.symbols)
        for j in range(len(i)):
            if j % 4 == 0 and j // 4 in switches:
                hyp_sel = switches[j // 4]
                model.hyp_sel = hyp_sel
                rows.append(("H", hyp_sel))
            rows.append(("S", int(i[j]), int(q[j]), int(phase[j]), int(parity[j]), int(j in blanked)))
            model.sample(i[j], q[j], phase[j], parity[j], int(j in blanked))
            if phase[j] == 0 and len(model.symbols) - start >= 3 and model.symbols[-3].number not in requested:
                target = model.symbols[-3]
                requested.add(target.number)
                n = target.base // 4
                pair = 4 * int(data[max(n - 1, 0)]) + int(data[n])
                rows.append(("R", target.sym_id, pair, int(rng.integers(0, 16)), int(rng.integers(0, 2))))
        hyp_sel = 1 - hyp_sel
        model.hyp_sel = hyp_sel
        rows.append(("H", hyp_sel))
    path = os.path.join(out, "mf_in.txt")
    write_lines(path, "P set (index pair, with a commit) | C commit | H sync_hyp_sel | S i q phase parity blank | "
                      "R sym_id pair phase hyp", rows)
    return [path]


@replayer("mf")
def mf_replay(path, out):
    beats, results = [], []
    model = mf.MatchedFilter(0)
    index_set = 0
    written = [0, 0]

    def flush():
        for s in model.symbols[written[0]:]:
            for hyp, prev, values in s.sent():
                beats.append((index_set, s.sym_id, hyp, prev) + tuple(v for pair in values for v in pair)
                             + (s.blank,))
        for (sym_id, tag, on, early, late), mark, pair in zip(model.results[written[1]:], model.dec_marks[written[1]:],
                                                               model.dec_pairs[written[1]:]):
            results.append((index_set, sym_id, tag) + on + early + late + (mark, pair))
        written[:] = [len(model.symbols), len(model.results)]

    for row in read_lines(path):
        if row[0] == "P":
            flush()
            index_set = int(row[1])
            model.commit(index_set)
        elif row[0] == "C":
            flush()
            model.commit()
        elif row[0] == "H":
            model.hyp_sel = int(row[1])
        elif row[0] == "S":
            model.sample(*(int(v) for v in row[1:]))
        else:
            model.request(*(int(v) for v in row[1:]))
    flush()
    write_lines(os.path.join(out, "mf_beats.txt"), "set sym_id hyp prev_sym re0 im0 re1 im1 re2 im2 re3 im3 "
                                                   "sym_blank (in sending order)", beats)
    write_lines(os.path.join(out, "mf_dec.txt"),
                "set sym_id phase on_re on_im early_re early_im late_re late_im dec_blank pair", results)
    write_lines(os.path.join(out, "mf_rom.txt"), "address re im",
                [(a, re, im) for a, (re, im) in enumerate(mf.rom_words())])
    return f"mf_beats.txt: {len(beats) // 8} symbols, {len(results)} decided-pair results"


# ----------------------------------------------------------------------------
# pcpm_ssp and pcpm_vit
# ----------------------------------------------------------------------------
def detector_stream(seed, length):
    """MF beats through SSP and VIT, with a switch to hypothesis B late."""
    rng = np.random.default_rng(seed)
    records = []
    for index_set in range(3):
        count = max(300, length // 12)
        data = cpm.random_symbols(count, rng)
        offset = -chain.carrier_constant(index_set, 0)
        i, q, phase, parity = stimulus.derotated_samples(data, index_set, 0, chain.AMPLITUDE, 6.0, rng,
                                                         phase=offset)
        matched = mf.MatchedFilter(index_set)
        for a, b, c, d in zip(i, q, phase, parity):
            matched.sample(a, b, c, d)
        model = vit.Viterbi(index_pair=index_set, res_window=32)
        for n, symbol in enumerate(matched.symbols):
            if n == int(0.8 * count):
                model.set_hyp(1)
            for hyp in (model.hyp_sel, 1 - model.hyp_sel):
                beats = symbol.beats[4 * hyp:4 * hyp + 4]
                z_re = np.array([[v[0] for v in beat[2]] for beat in beats])
                z_im = np.array([[v[1] for v in beat[2]] for beat in beats])
                phases = model.trellis[hyp].phase[0].copy()
                bm = ssp.branch_metrics(z_re, z_im, phases)
                model.metrics(hyp, symbol.sym_id, bm)
                records.append((index_set, symbol.sym_id, hyp, model.hyp_sel, z_re, z_im, phases, bm))
    return records


@generator("ssp")
def ssp_generate(out, seed, length):
    """Beats with the survivor phases in effect at each issue, and decided pairs."""
    rng = np.random.default_rng(seed + 1)
    rows = []
    stream = list(detector_stream(seed, length))
    symbols = sorted({(entry[0], entry[1]) for entry in stream})
    marked = {key for key, draw in zip(symbols, rng.random(len(symbols))) if draw < 0.05}
    for index_set, sym_id, hyp, _, z_re, z_im, phases, _ in stream:
        mark = (index_set, sym_id) in marked
        for a in range(4):
            rows.append(("B", index_set, sym_id, hyp, a) + tuple(int(v) for u in range(4)
                                                                  for v in (z_re[a, u], z_im[a, u])) + (int(mark),))
        rows.append(("I", index_set, sym_id, hyp) + tuple(int(p) for p in phases))
    for _ in range(2000):
        values = tuple(int(v) for v in rng.integers(-131072, 131072, size=6))
        rows.append(("D", int(rng.integers(0, 3)), int(rng.integers(0, 16))) + values
                    + (int(rng.integers(0, 16)), int(rng.random() < 0.1)))
    path = os.path.join(out, "ssp_in.txt")
    write_lines(path, "B set sym_id hyp prev_sym re0 im0 .. re3 im3 sym_blank (beat) | I set sym_id hyp "
                      "phase[0..15] (issue with these survivor phases) | D set phase on_re on_im early_re early_im "
                      "late_re late_im pair dec_blank", rows)
    return [path]


@replayer("ssp")
def ssp_replay(path, out):
    bank = {}
    metrics, banks, decided = [], [], []
    for row in read_lines(path):
        values = [int(v) for v in row[1:]]
        if row[0] == "B":
            index_set, sym_id, hyp, a = values[:4]
            bank[(hyp, a)] = values[4:12]
            blank = values[12] if len(values) > 12 else 0
        elif row[0] == "I":
            index_set, sym_id, hyp = values[:3]
            z = np.array([bank[(hyp, a)] for a in range(4)]).reshape(4, 4, 2)
            bm = ssp.branch_metrics(z[..., 0], z[..., 1], np.array(values[3:]))
            metrics.append((index_set, sym_id, hyp) + tuple(int(v) for v in bm))
            re, im = ssp.rotation_bank(z[..., 0], z[..., 1])
            banks.append((index_set, sym_id, hyp) + tuple(int(v) for v in re) + tuple(int(v) for v in im) + (blank,))
        else:
            index_set, phase = values[:2]
            v = values[2:]
            y_on, y_e, y_l = ssp.decided((v[0], v[1]), (v[2], v[3]), (v[4], v[5]), phase, index_set)
            decided.append(y_on + y_e + y_l + tuple(v[6:8]))
    write_lines(os.path.join(out, "ssp_bm.txt"), "set sym_id hyp bm[0..63] (branch 4s+U)", metrics)
    write_lines(os.path.join(out, "ssp_rot.txt"), "set sym_id hyp re[0..63] im[0..63] (entry 16l+4a+U) blank", banks)
    write_lines(os.path.join(out, "ssp_dec.txt"), "yon_re yon_im ye_re ye_im yl_re yl_im pair blank", decided)
    return f"ssp_bm.txt: {len(metrics)} metric sets, {len(decided)} decided branches"


@generator("vit")
def vit_generate(out, seed, length):
    """Metric sets of both hypotheses with a hypothesis switch, per index set.

    Each set starts after a reset or reg_commit_acq, with TB 64, D 2 and a
    resolver window of 32.
    """
    rows = [(index_set, sym_id, hyp, sel) + tuple(int(v) for v in bm)
            for index_set, sym_id, hyp, sel, _, _, _, bm in detector_stream(seed, length)]
    path = os.path.join(out, "vit_in.txt")
    write_lines(path, "set sym_id hyp sync_hyp_sel bm[0..63]", rows)
    return [path]


@replayer("vit")
def vit_replay(path, out):
    phases, tent, reports, growth, decoded = [], [], [], [], []
    model = None
    current = None
    for row in read_lines(path):
        values = [int(v) for v in row]
        index_set, sym_id, hyp, sel = values[:4]
        if index_set != current:
            current = index_set
            model = vit.Viterbi(index_pair=index_set, res_window=32)
        marks = (len(model.tentative), len(model.reports), len(model.growth), len(model.decoded))
        model.set_hyp(sel)
        model.metrics(hyp, sym_id, np.array(values[4:]))
        phases.append((index_set, sym_id, hyp) + tuple(int(p) for p in model.trellis[hyp].phase[0]))
        tent.extend((index_set,) + t for t in model.tentative[marks[0]:])
        reports.extend((index_set,) + r for r in model.reports[marks[1]:])
        growth.extend((index_set, g, t) for g, t in zip(model.growth[marks[2]:], model.growth_tags[marks[2]:]))
        decoded.extend((index_set, u) for u in model.decoded[marks[3]:])
    write_lines(os.path.join(out, "vit_phase.txt"), "set sym_id hyp phase[0..15] after the ACS", phases)
    write_lines(os.path.join(out, "vit_tent.txt"), "set sym_id pair phase hyp (D = 2)", tent)
    write_lines(os.path.join(out, "vit_res.txt"), "set winner margin (window 32)", reports)
    write_lines(os.path.join(out, "vit_metric.txt"), "set metric_inc sym_id of the selected hypothesis", growth)
    write_lines(os.path.join(out, "vit_sym.txt"), "set decoded symbol (TB 64), restarted at the switch", decoded)
    return f"vit: {len(phases)} metric sets, {len(decoded)} decoded symbols, {len(reports)} reports"


# ----------------------------------------------------------------------------
# pcpm_sync
# ----------------------------------------------------------------------------
SYNC_OUTPUTS = ("state", "srch_mode", "srch_start", "freq_load", "freq_word", "pll_en", "dc_freeze", "gear",
                "freq_hold", "lost", "out_en", "loop_clear", "slip", "hyp_sel", "timing_corr", "timing_int",
                "car_lock", "tim_lock", "trl_lock", "ev_lock", "ev_lost", "fll_en")
SYNC_REGS = tuple(vars(sync.SyncRegs()))
VERIFY_FREQ = ("steady", "steady", "ramp", "steady", "step", "steady", "wide")


def sync_inputs(row):
    inputs = sync.SyncInputs()
    values = [int(v) for v in row[2:]]
    if row[1] == "S":
        inputs.tick = True
    elif row[1] == "N":
        inputs.done = tuple(values)
    elif row[1] == "D":
        inputs.dec = tuple(values)
    elif row[1] == "V":
        inputs.res = tuple(values)
    elif row[1] == "M":
        inputs.metric = values[0]
        if len(values) > 1:
            inputs.metric_id = values[1]
    elif row[1] == "B":
        inputs.dec_blank = True
    elif row[1] == "J":
        inputs.inc_blank = True
    elif row[1] == "G":
        inputs.rot = tuple(values)
    elif row[1] == "X":
        inputs.restart = True
    elif row[1] == "K":
        inputs.commit = True
    elif row[1] == "I":
        inputs.inc = tuple(values)
    elif row[1] == "F":
        inputs.freq = values[0]
    return inputs


@generator("sync")
def sync_generate(out, seed, length):
    """Acquisition with hypothesis switches, dropouts, hold losses, a timeout and restarts.

    Inputs follow the model's own state (the first report seen in each of
    FINE and PLL is strong, the first two in VERIFY are, so the second fails
    the round, about one report in three in TRACK is strong, and a search
    stand-in answers each dwell), so the file replays exactly on a design
    that matches the model.
    Restarts wait until no slip or dwell start is due. In one stretch the
    verify increments in TRACK sum to about the hold level, so the hold
    test fails some spans and passes others, and in its second half three
    decided symbols in four are marked, which sets the quiet flag of the
    short span. In another the last 64 ticks
    of each verify window sit about the hold level after a strong start,
    so the tail decides the window. Runs of 1 to 18 marked symbols take
    their decided correlations, increments and metric growth off the loops.
    The decided symbols hold constant and alternating stretches for the
    information gate, whose run setting and reference shift change once,
    together with the index pair that sets the error scale.
    The NCO frequency stays near its last load in the loop states. The
    entries to VERIFY take in turn a steady frequency, a step or a ramp,
    which restart the window once, or words over the whole range. In LOST the frequency ramps,
    which its verify windows do not check. Some increments in TRACK lie
    beyond the clip of the loss statistic.
    """
    rng = np.random.default_rng(seed)
    regs = sync.SyncRegs(pll_dwell=60, verify_win=128, lost_timeout=450, lost_win=32, fll_settle=12)
    symbols = max(3000, length // 4)
    periods = [int(rng.choice([15, 16, 20, 23])) for _ in range(symbols)]
    starts = np.concatenate(([0], np.cumsum(periods)[:-1]))
    search = {"slips": 0, "target": 0}

    def answer(mode, hyp_sel):
        if mode == sync.MODE_FINE:
            return (int(rng.integers(0, 15)), hyp_sel, int(rng.integers(-40000, 40000)))
        if search["slips"] % 4 == search["target"]:
            return (int(rng.integers(0, 8)), int(rng.integers(0, 2)), int(rng.integers(30000, 60000)))
        contrast = int(rng.choice([-20000, 0, 12345])) if rng.random() < 0.3 else int(rng.integers(-30000, 29000))
        return (int(rng.integers(0, 8)), int(rng.integers(0, 2)), contrast)

    stub = sync.SearchStub(16, 24, answer, avoid=[int(v) + 1 for v in starts])
    model = sync.Sync()
    rows = [(0, "R") + tuple(int(v) for v in vars(regs).values())]
    strong_left = {sync.FINE: 1, sync.PLL: 1, sync.VERIFY: 2}
    nco = {"word": 0, "kind": "steady", "sign": 1, "entry": 0, "round": 0}

    def nco_level(n):
        verify = model.state == sync.VERIFY
        if model.state in (sync.IDLE, sync.SEARCH) or (verify and nco["kind"] == "wide"):
            return int(rng.integers(-2 ** 31, 2 ** 31))
        level = nco["word"] + int(rng.normal(0, 3000))
        if verify and nco["kind"] == "step":
            level += nco["sign"] * 1200000
        elif verify and nco["kind"] == "ramp":
            level += nco["sign"] * 9000 * (n - nco["entry"])
        elif model.state == sync.LOST:
            level += nco["sign"] * 9000 * (n - nco["entry"])
        return max(-2 ** 31, min(2 ** 31 - 1, level))

    clock = 0
    due = {"X": int(0.92 * symbols), "K": int(0.96 * symbols)}
    grid = {"mode": sync.MODE_OFF, "hyp": 0}
    marked = set()
    for first in range(200, symbols, 173):
        marked.update(range(first, first + int(rng.integers(1, 19))))
    decided = rng.integers(0, 4, size=symbols + 1)
    for first in range(150, symbols - 60, 397):
        length = int(rng.integers(3, 60))
        if rng.random() < 0.5:
            decided[first:first + length] = decided[first]
        else:
            decided[first:first + length] = np.resize(decided[first:first + 2], length)
    for n in range(symbols):
        period = periods[n]
        good = not (0.45 * symbols <= n < 0.55 * symbols) and not (0.7 * symbols <= n < 0.85 * symbols)
        hold_stretch = 0.05 * symbols <= n < 0.45 * symbols
        quiet_stretch = 0.25 * symbols <= n < 0.45 * symbols and n % 4 != 0
        tail_stretch = n < 0.2 * symbols
        for k in range(period):
            inputs = sync.SyncInputs()
            inputs.tick = k == 1
            inputs.done = stub.done(clock)
            if k == 0:
                inputs.rot = (n % 256, int(n in marked))
            if k == 4:
                error = int(rng.normal(0, 2000))
                pair = 4 * int(decided[n]) + int(decided[n + 1])
                early_im = int(rng.normal(0, 3000))
                late_im = early_im + int(rng.normal(0, 2000))
                if good:
                    inputs.dec = (int(rng.normal(25600, 2000)), int(rng.normal(0, 2000)), 9000, 9000 + error,
                                  early_im, late_im, pair)
                else:
                    inputs.dec = (tuple(int(v) for v in rng.normal(0, 8000, size=2))
                                  + (9000, 9000 + 5 * error, early_im, late_im, pair))
            if k == 6:
                inputs.metric = int(rng.normal(20000 if good else 0, 3000))
                inputs.metric_id = (n - 2) % 256
            inputs.dec_blank = inputs.dec is not None and (n in marked or quiet_stretch)
            if k == 3:
                inputs.freq = nco_level(n)
            # Verify increments pass on the hypothesis the stream settles on
            # and fail on the other, with one window in eight near the line
            # One increment in three comes with its tick, so it lands on the
            # end of a window or a hold part
            if k == (1 if n % 3 == 0 else 10) and grid["mode"] == sync.MODE_VERIFY:
                if good and grid["hyp"] == model.hyp and (n // 128) % 8:
                    inputs.inc = (int(rng.normal(regs.verify_peak + 300, 400)),
                                  int(rng.normal(regs.verify_res + 300, 400)))
                else:
                    inputs.inc = (int(rng.normal(regs.verify_peak, 400)), int(rng.normal(0, 400)))
                level = (regs.verify_peak + regs.verify_res) * regs.hold_level >> 4
                if hold_stretch and model.state == sync.TRACK:
                    # a clipped increment has a mean loss of about -T, which the others make up
                    peak = int(rng.normal(regs.verify_peak + 300, 400))
                    limit = sync.LOSS_CLIP * (regs.verify_peak + regs.verify_res)
                    total = level + 28 + int(rng.normal(-1, 40))
                    if rng.random() < 0.06:
                        total = int(rng.choice([-1, 1])) * (limit + int(rng.integers(-300, 3000)))
                    inputs.inc = (peak, total - peak)
                if tail_stretch and model.state == sync.VERIFY:
                    # the tick of this clock is counted in the next
                    if model.ticks + (k == 1) < regs.verify_win - sync.TAIL_TICKS:
                        inputs.inc = (regs.verify_peak + 1500, regs.verify_res + 1500)
                    else:
                        peak = int(rng.normal(regs.verify_peak + 300, 40))
                        inputs.inc = (peak, level - peak + int(rng.normal(-1, 6)))
            inputs.inc_blank = inputs.inc is not None and n in marked
            if k == 8 and n % 32 == 31:
                strong = strong_left.get(model.state, 0) > 0
                # Strong reports in TRACK, some right after a firm one
                against = model.state == sync.TRACK and rng.random() < 0.3
                lead = int(rng.integers(0x4000, 40000)) if strong or good or against else int(rng.integers(0, 0x4000))
                if strong:
                    strong_left[model.state] -= 1
                    winner = 1 - model.hyp
                elif against:
                    winner = 1 - model.hyp
                else:
                    winner = model.hyp if good or rng.integers(0, 2) else 1 - model.hyp
                inputs.res = (winner, lead if winner else -lead)
            quiet = not model.slip_at and not model.start_at and not any(c > clock - 6 for c in stub.results)
            if k == 2 and quiet:
                for code in ("X", "K"):
                    if due[code] is not None and n >= due[code]:
                        setattr(inputs, "restart" if code == "X" else "commit", True)
                        due[code] = None
                        break
            if n == int(0.6 * symbols) and k == 0:
                regs.tim_info_run = 1
                regs.tim_info_shift = 4
                regs.index_pair = 2
                rows.append((clock, "R") + tuple(int(v) for v in vars(regs).values()))
            if n == symbols - 40 and k == 0:
                regs.enable = False
                rows.append((clock, "R") + tuple(int(v) for v in vars(regs).values()))
            if inputs.tick:
                rows.append((clock, "S"))
            for code, value in (("N", inputs.done), ("D", inputs.dec), ("V", inputs.res)):
                if value is not None:
                    rows.append((clock, code) + tuple(int(v) for v in value))
            if inputs.metric is not None:
                rows.append((clock, "M", inputs.metric, inputs.metric_id))
            if inputs.rot is not None:
                rows.append((clock, "G") + inputs.rot)
            if inputs.dec_blank:
                rows.append((clock, "B"))
            if inputs.inc_blank:
                rows.append((clock, "J"))
            if inputs.restart:
                rows.append((clock, "X"))
            if inputs.commit:
                rows.append((clock, "K"))
            if inputs.inc is not None:
                rows.append((clock, "I") + inputs.inc)
            if inputs.freq is not None:
                rows.append((clock, "F", inputs.freq))
            result = model.clock(inputs, regs)
            if result["srch_start"]:
                grid = {"mode": result["srch_mode"], "hyp": result["hyp_sel"]}
            stub.observe(clock, inputs.tick, result)
            search["slips"] += result["slip"]
            if result["freq_load"]:
                nco["word"] = result["freq_word"]
            if model.state == sync.LOST and result["state"] != sync.LOST:
                nco.update(sign=int(rng.choice([-1, 1])), entry=n)
            if model.state == sync.VERIFY and result["state"] != sync.VERIFY:
                kind = VERIFY_FREQ[nco["round"] % len(VERIFY_FREQ)]
                nco.update(kind=kind, sign=int(rng.choice([-1, 1])), entry=n, round=nco["round"] + 1)
            if result["loop_clear"] and result["state"] == sync.SEARCH:
                search["slips"] = 0
                search["target"] = int(rng.integers(0, 4))
            clock += 1
    rows.append((clock, "E"))
    path = os.path.join(out, "sync_in.txt")
    write_lines(path, "clock R " + " ".join(SYNC_REGS) + " | clock S (tick) | clock N index hyp contrast (srch_done)"
                      " | clock D yon_re yon_im ye_re yl_re ye_im yl_im pair | clock V winner margin"
                      " | clock M metric sym_id"
                      " | clock X restart | clock K commit | clock I peak resolver (srch_inc_valid)"
                      " | clock F nco_freq | clock G sym_id blank (ssp_rot_valid) | clock B (ssp_dec_blank)"
                      " | clock J (srch_inc_blank) | clock E (end)", rows)
    return [path]


@replayer("sync")
def sync_replay(path, out):
    events = {}
    for row in read_lines(path):
        events.setdefault(int(row[0]), []).append(row)
    end = max(events)
    model = sync.Sync()
    regs = sync.SyncRegs()
    last = {}
    outputs = []
    for c in range(end):
        inputs = sync.SyncInputs()
        for row in events.get(c, []):
            if row[1] == "R":
                regs = sync.SyncRegs(**{name: int(v) for name, v in zip(SYNC_REGS, row[2:])})
                continue
            parsed = sync_inputs(row)
            for name in ("done", "dec", "res", "metric", "metric_id", "inc", "freq", "rot"):
                if getattr(parsed, name) is not None:
                    setattr(inputs, name, getattr(parsed, name))
            inputs.dec_blank |= parsed.dec_blank
            inputs.inc_blank |= parsed.inc_blank
            inputs.tick |= parsed.tick
            inputs.restart |= parsed.restart
            inputs.commit |= parsed.commit
        result = model.clock(inputs, regs)
        for name in SYNC_OUTPUTS:
            if last.get(name) != result[name]:
                outputs.append((c, name, int(result[name])))
                last[name] = result[name]
    write_lines(os.path.join(out, "sync_out.txt"), "clock output value (changes only)", outputs)
    return f"sync_out.txt: {end} clocks, {sum(1 for o in outputs if o[1] == 'state')} state changes"


# ----------------------------------------------------------------------------
# pcpm_fs
# ----------------------------------------------------------------------------
FS_FLAGS = ("out_en", "lost", "commit", "commit_frame", "restart", "ready", "soft_reset")


@generator("fs")
def fs_generate(out, seed, length):
    """Frames with sync errors, a stall, a loss of lock, a restart and a soft reset.
    Alternating symbols fill frames 5 and 6 of the released lock, frames 10
    to 12 around the relock, and the frame of the dropout and the two after it."""
    rng = np.random.default_rng(seed)
    registers = (0xB4, 0xFE6B2840, 0, 0x01020220, 0x200)
    cfg = fs.config_from_registers(*registers)
    frames = max(8, length // cfg.frame_bits)
    bad = {4: [3], 7: list(range(8)), 8: list(range(8)), 9: list(range(8))}
    bits, _ = stimulus.framed_bits(cfg, frames, rng, sync_errors=bad, lead=77)
    symbols = stimulus.bits_to_symbols(bits, cfg)
    count = len(symbols)
    marks = rng.choice(np.arange(count // 4, count), size=5, replace=False)
    stall = range(marks[0], marks[0] + 2200)
    lost = range(marks[1], marks[1] + 150)

    # Periodic payloads, drawn after every random value so the rest stays put
    dropout_frame = (2 * marks[1] - 77) // cfg.frame_bits
    body = cfg.frame_bits - cfg.length
    for f in {5, 6, 10, 11, 12, dropout_frame, dropout_frame + 1, dropout_frame + 2}:
        if 0 <= f < frames:
            start = 77 + f * cfg.frame_bits + cfg.length
            bits[start:start + body] = np.resize([1, 0, 0, 1], body)
    symbols = stimulus.bits_to_symbols(bits, cfg)

    rows = [("R",) + tuple(f"{v:08x}" for v in registers)]
    for n, u in enumerate(symbols):
        flags = (1, int(n in lost), int(n == marks[2]), 0, int(n == marks[3]), int(n not in stall),
                 int(n == marks[4]))
        rows.append((int(u),) + flags)
    path = os.path.join(out, "fs_in.txt")
    write_lines(path, "R bit_map sync_pat_lo sync_pat_hi sync_cfg frame_len (hex) | symbol " + " ".join(FS_FLAGS)
                      + " (strobes before the symbol, levels for all of it)", rows)
    return [path]


@replayer("fs")
def fs_replay(path, out):
    rows = read_lines(path)
    cfg = fs.config_from_registers(*(int(v, 16) for v in rows[0][1:]))
    model = fs.FrameSync(cfg)
    for row in rows[1:]:
        model.step(int(row[0]), **{name: bool(int(v)) for name, v in zip(FS_FLAGS, row[1:])})
    write_lines(os.path.join(out, "fs_bytes.txt"), "tdata tuser tlast",
                [(f"{d:02x}", int(u), int(t)) for d, u, t in model.output])
    write_lines(os.path.join(out, "fs_state.txt"), "bit state position distance (-1 not valid)", model.trace)
    write_lines(os.path.join(out, "fs_counters.txt"), "event count", list(vars(model.counters).items()))
    return f"fs_bytes.txt: {len(rows) - 1} symbols, {len(model.output)} bytes, {model.counters}"


# ----------------------------------------------------------------------------
# Command line
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Write expected per-unit streams")
    parser.add_argument("--unit", required=True, choices=sorted(GENERATORS))
    parser.add_argument("--out", required=True)
    parser.add_argument("--input", help="replay this input file instead of generating one")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--length", type=int, default=20000, help="stream length, bits or samples")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    paths = [args.input] if args.input else GENERATORS[args.unit](args.out, args.seed, args.length)
    for path in paths:
        print(REPLAYS[args.unit](path, args.out))
    return 0


if __name__ == "__main__":
    sys.exit(main())
