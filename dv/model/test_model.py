#!/usr/bin/env python3
# ============================================================================
# test_model.py : self-checks of the reference model
# ============================================================================

import math
import os
import subprocess
import sys
import tempfile
import traceback

import numpy as np

from pcpm_model import (chain, channel, conditioner, cpm, detect, fs, mf, nco, qm, rsmp, ssp, stimulus, sync, vit,
                         waveforms)

TESTS = []


def test(func):
    TESTS.append(func)
    return func


def check(condition, message):
    if not condition:
        raise AssertionError(message)


# ----------------------------------------------------------------------------
# Pulse and transmitter
# ----------------------------------------------------------------------------
@test
def pulse_shape():
    t = np.linspace(0, 3, 301)
    check(abs(cpm.q_full(0.0)) < 1e-15 and abs(cpm.q_full(3.0) - 0.5) < 1e-15, "q ends")
    check(np.allclose(cpm.q_full(t) + cpm.q_full(3 - t), 0.5), "q symmetry")
    check(np.all(np.diff(cpm.q_full(t)) >= 0), "q monotonic")
    check(np.isclose(cpm.q_trunc(0.0), cpm.q_full(0.5)), "q0 start")
    check(np.isclose(cpm.q_trunc(1.999999), cpm.q_full(2.5), atol=1e-6), "q0 end")
    check(cpm.q_trunc(-0.1) == 0.0 and cpm.q_trunc(2.0) == 0.5, "q0 outside")


@test
def transmitter_against_integration():
    """Lookup-table phase matches a direct integral of the frequency pulse."""
    rng = np.random.default_rng(3)
    for pair in cpm.INDEX_PAIRS:
        for start in (0, 1):
            data = cpm.random_symbols(60, rng)
            sps, offset, ppm = 4.37, 0.23, 150.0
            x = cpm.modulate(data, pair, sps, start, offset, ppm)
            k = cpm.index_sequence(pair, len(data), start)
            fine = 4096
            grid = np.arange(len(data) * fine + 3 * fine) / fine
            freq = np.zeros_like(grid)
            for n, (kn, a) in enumerate(zip(k, cpm.symbols_to_alpha(data))):
                local = grid[n * fine:(n + 3) * fine] - n
                g = (1 - np.cos(2 * np.pi * local / 3)) / 6.0
                freq[n * fine:(n + 3) * fine] += 2 * np.pi * kn / 16.0 * a * g
            phase = np.concatenate(([0.0], np.cumsum((freq[1:] + freq[:-1]) / 2) / fine))
            t = offset + np.arange(len(x)) * (1 + ppm * 1e-6) / sps
            expected = np.exp(1j * np.interp(t, grid, phase))
            check(np.max(np.abs(x - expected)) < 1e-5, f"pair {pair} start {start}")


@test
def transmitter_envelope_and_table():
    rng = np.random.default_rng(4)
    for pair in cpm.INDEX_PAIRS:
        data = cpm.random_symbols(2000, rng)
        x = cpm.modulate(data, pair, 4, 1)
        check(np.allclose(np.abs(x), 1.0), "constant envelope")
        step = np.abs(np.angle(x[1:] * np.conj(x[:-1])))
        kmax = max(cpm.pair_numerators(pair))
        check(np.max(step) <= 3 * np.pi * kmax / 16 / 4 + 1e-9, "phase step bound")
        table = cpm.segment_table(pair, 1, np.arange(4) / 4)
        n = np.arange(3, 1990)
        k = cpm.index_sequence(pair, len(data), 1)
        cum = np.cumsum(k * cpm.symbols_to_alpha(data)) % 32
        for m in range(4):
            parity = (n + 1) % 2
            phase = 2 * np.pi * cum[n - 3] / 32 + table[parity, data[n - 2], data[n - 1], data[n], m]
            check(np.allclose(x[4 * n + m], np.exp(1j * phase)), "segment table")


@test
def bit_map_round_trip():
    rng = np.random.default_rng(5)
    data = cpm.random_symbols(100, rng)
    for bit_map in (0xE4, 0xB4, 0x1B):
        bits = cpm.symbols_to_bits(data, bit_map)
        check(np.array_equal(cpm.bits_to_symbols(bits, bit_map), data), f"map {bit_map:02X}")
    check(list(cpm.symbols_to_bits([0, 1, 2, 3])) == [0, 0, 0, 1, 1, 0, 1, 1], "default map")


# ----------------------------------------------------------------------------
# Channel
# ----------------------------------------------------------------------------
@test
def noise_statistics():
    rng = np.random.default_rng(6)
    w = channel.box_muller(400000, rng)
    check(abs(np.mean(np.abs(w) ** 2) - 1.0) < 0.01, "unit variance")
    check(abs(np.var(w.real) - 0.5) < 0.01 and abs(np.mean(w.real * w.imag)) < 0.01, "circular")
    kurt = np.mean(w.real ** 4) / np.var(w.real) ** 2
    check(abs(kurt - 3.0) < 0.05, "Gaussian kurtosis")


@test
def noise_level_from_matched_filter():
    """Es/N0 seen at the matched filter equals the requested value."""
    rng = np.random.default_rng(7)
    data = cpm.random_symbols(20000, rng)
    x = cpm.modulate(data, 0, 4, 0, detect.first_sample(), num_samples=4 * 20000)
    y = channel.awgn(x, 6.0, 4, rng)
    z = detect.reduced_correlations(y - x, 0)
    n = np.arange(2, 19990)
    noise = np.mean(np.abs(z[n, data[n - 1], data[n]]) ** 2)
    esn0 = 10 * np.log10(16.0 / noise)
    check(abs(esn0 - 9.01) < 0.1, f"Es/N0 {esn0:.2f} dB")


@test
def carrier_and_impairments():
    x = np.ones(4000, dtype=complex)
    y = channel.carrier(x, 4, 0.01, 1e-5, 0.3)
    d = np.angle(y[1:] * np.conj(y[:-1]))
    check(np.isclose(d[0], 2 * np.pi * (0.01 / 4 + 0.5e-5 / 16)), "offset")
    check(np.isclose(d[-1] - d[0], 2 * np.pi * 1e-5 * 3998 / 16), "ramp")
    f = channel.fade(x, 100, 50, None)
    check(np.all(f[100:150] == 0) and f[99] == 1 and f[150] == 1, "dropout")
    rng = np.random.default_rng(8)
    big, starts = channel.impulses(x, 1000, 50, 20.0, rng)
    check(list(starts) == [500, 1500, 2500, 3500], "impulse positions")
    check(np.all(big[:500] == 1) and np.mean(np.abs(big[500:550] - 1) ** 2) > 30, "impulse level")
    s = rng.standard_normal(100000) + 1j * rng.standard_normal(100000)
    level = channel.clip_level_for_fraction(s, 0.10)
    c = channel.clip(s, level)
    clipped = np.mean((np.abs(c.real) >= level) | (np.abs(c.imag) >= level))
    check(abs(clipped - 0.10) < 0.005, "clip fraction")


@test
def sample_clock_error():
    """Resampled CPM matches the transmitter's own clock error, both signs."""
    rng = np.random.default_rng(9)
    data = cpm.random_symbols(3000, rng)
    offset = detect.first_sample()
    wide = cpm.modulate(data, 1, 32, 0, offset, num_samples=32 * 2990)
    check(np.array_equal(channel.sample_clock(wide, 0.0), wide), "identity at 0 ppm")
    for ppm in (100.0, -100.0, 2500.0, -2500.0):
        got = channel.sample_clock(wide, ppm, 8, count=4 * 2950)
        want = cpm.modulate(data, 1, 4, 0, offset, ppm, num_samples=4 * 2950)
        check(np.max(np.abs(got - want)) < 2e-5, f"{ppm:+.0f} ppm waveform")

    # a fast transmitter puts its symbols early in the receiver's samples
    late = channel.sample_clock(wide, 2500.0, 8, count=4 * 2950)
    lag = [np.abs(np.vdot(late[-400:], np.roll(wide[::8][:4 * 2950], -s)[-400:])) for s in range(-40, 41)]
    check(int(np.argmax(lag)) - 40 == 29, "+2500 ppm leads by 29 samples after 11,800")

    # the composite channel takes its samples the same way
    clean = channel.apply(wide, 4, rng, ppm=-100.0, oversample=8)
    check(np.allclose(clean, channel.sample_clock(wide, -100.0, 8)), "apply")


@test
def adc_codes():
    x = np.array([0.5 + 0.25j, -1.2 - 0.0001j, 1.2 + 1j])
    for bits in (12, 14, 16):
        i, q = channel.quantize(x, bits, 1.0)
        shift = 16 - bits
        check(np.all((i.astype(np.int64) & ((1 << shift) - 1)) == 0), "left justified")
        check(i[1] == -32768 and i[2] == 32767 - ((1 << shift) - 1), "saturation")
        check(i[0] == (2 ** (bits - 2)) << shift, "code value")
        words = channel.pack_tdata(i, q)
        i2, q2 = channel.unpack_tdata(words)
        check(np.array_equal(i, i2) and np.array_equal(q, q2), "tdata round trip")


# ----------------------------------------------------------------------------
# Detectors
# ----------------------------------------------------------------------------
def noisy_blocks(pair, start, detector, ebn0, blocks, length, seed):
    rng = np.random.default_rng(seed)
    data = cpm.random_symbols(blocks * length, rng).reshape(blocks, length)
    data[:, :2] = [1, 2]
    first = detect.first_sample(detector)
    x = np.stack([cpm.modulate(d, pair, 4, start, first, num_samples=4 * length) for d in data])
    if ebn0 is not None:
        x = x + np.sqrt(channel.noise_variance(ebn0, 4)) * channel.box_muller(x.size, rng).reshape(x.shape)
    return data, x


@test
def detectors_noise_free():
    for pair in cpm.INDEX_PAIRS:
        for start in (0, 1):
            for detector in ("reduced", "full"):
                data, x = noisy_blocks(pair, start, detector, None, 4, 300, pair + 10 * start)
                got = detect.detect(x, pair, [1, 2], start, detector)
                check(np.array_equal(got, data[:, 2:]), f"{detector} pair {pair} start {start}")


def scalar_reduced_viterbi(z, k_prev, init_phase, init_symbol):
    """Plain per-state survivor-phase Viterbi, for cross-checking."""
    count = z.shape[0]
    metric = [-1e30] * 16
    phase = [(s // 4) for s in range(16)]
    first = 4 * (init_phase % 4) + init_symbol
    metric[first] = 0.0
    phase[first] = init_phase
    history = []
    for n in range(count):
        k = int(k_prev[n])
        new_metric = [-np.inf] * 16
        new_phase = [0] * 16
        choice = [0] * 16
        for s in range(16):
            label, a = s // 4, s % 4
            for u in range(4):
                bm = (z[n, a, u] * np.exp(-2j * np.pi * phase[s] / 16)).real
                t = 4 * ((label + k * a) % 4) + u
                if metric[s] + bm > new_metric[t]:
                    new_metric[t] = metric[s] + bm
                    new_phase[t] = (phase[s] + k * a) % 16
                    choice[t] = s
        best = max(new_metric)
        metric = [m - best for m in new_metric]
        phase = new_phase
        history.append(choice)
        for t in range(16):
            check(phase[t] % 4 == t // 4, "survivor phase low bits equal label")
    state = int(np.argmax(metric))
    out = []
    for n in range(count - 1, -1, -1):
        out.append(state % 4)
        state = history[n][state]
    return out[::-1]


@test
def reduced_trellis_against_scalar():
    pair, start = 2, 1
    data, x = noisy_blocks(pair, start, "reduced", 2.0, 1, 200, 21)
    k = cpm.index_sequence(pair, 200, start)
    z = detect.reduced_correlations(x, pair, start)[:, 2:]
    init_phase = int(k[0] * data[0, 0]) % 16
    fast = detect.reduced_viterbi(z, k[1:199], init_phase, int(data[0, 1]))[0]
    slow = scalar_reduced_viterbi(z[0], k[1:199], init_phase, int(data[0, 1]))
    check(list(fast) == slow, "vectorized and scalar decisions differ")
    check(np.sum(fast != data[0, 2:]) > 0, "test too easy, no errors at 2 dB")


@test
def survivor_phase_invariant():
    pair, start = 0, 0
    data, x = noisy_blocks(pair, start, "reduced", 6.0, 3, 200, 22)
    k = cpm.index_sequence(pair, 200, start)
    z = detect.reduced_correlations(x, pair, start)[:, 2:]
    trace = []
    detect.reduced_viterbi(z, k[1:199], int(k[0] * 1) % 16, 2, trace)
    labels = np.arange(16) // 4
    check(all(np.all(phase % 4 == labels) for phase, _ in trace), "low bits equal label")


@test
def ber_ordering():
    reduced = detect.float_ber(0, 8.0, 20000, seed=2)
    full = detect.float_ber(0, 8.0, 20000, seed=2, detector="full")
    check(3e-3 < reduced < 3e-2, f"16-state BER {reduced:.2e} at 8 dB")
    check(full < reduced, "MLSD not better than the reduced trellis")
    check(np.isclose(detect.ebn0_at_ber([6, 7, 8], [1e-2, 1e-3, 1e-4]), 7.0), "interpolation")


# ----------------------------------------------------------------------------
# Tilt split
# ----------------------------------------------------------------------------
@test
def tilt_remainder_periodic():
    for pair in cpm.INDEX_PAIRS:
        rem = waveforms.tilt_remainder(pair)
        step = waveforms.ramp_radians(pair)
        for n in range(2, 40):
            residue = waveforms.tilt_phase(pair, n) - step * (4 * n + np.arange(4)) - rem[n % 2]
            check(np.allclose(np.exp(1j * residue), 1.0), f"pair {pair} symbol {n}")


@test
def bank_correlations_match_tilted():
    rng = np.random.default_rng(9)
    for pair in cpm.INDEX_PAIRS:
        for start in (0, 1):
            data = cpm.random_symbols(40, rng)
            x = cpm.modulate(data, pair, 4, start, detect.first_sample(), num_samples=160)
            z_ref = detect.reduced_correlations(x, pair, start)[2:]
            banks = (np.arange(40) + start) % 2
            z_bank = waveforms.bank_correlations(waveforms.derotate_ramp(x, pair), pair, banks)[2:]
            ratio = z_bank / z_ref
            check(np.allclose(ratio, ratio[0, 0, 0]) and np.isclose(abs(ratio[0, 0, 0]), 1.0),
                  f"pair {pair} start {start}")


# ----------------------------------------------------------------------------
# Frame synchronizer
# ----------------------------------------------------------------------------
def run_fs(cfg, symbols, **flags):
    model = fs.FrameSync(cfg)
    for i, u in enumerate(symbols):
        model.step(int(u), **{name: value[i] for name, value in flags.items()})
    model.cut()
    return model


def frame_numbers(frames, payloads):
    numbers = []
    for frame in frames:
        data = bytes(d for d, _ in frame)
        numbers.append(next((f for f, p in enumerate(payloads) if p == data), None))
    return numbers


@test
def fs_lock_and_bytes():
    rng = np.random.default_rng(30)
    cfg = fs.config_from_registers()
    bits, payloads = stimulus.framed_bits(cfg, 8, rng, lead=101)
    model = run_fs(cfg, stimulus.bits_to_symbols(bits, cfg))
    frames, tail = fs.frames_from_output(model.output)
    check(frame_numbers(frames[:-1], payloads) == [2, 3, 4, 5, 6, 7], "two checks, then frames 2 to 7")
    check(not tail and len(frames[-1]) < cfg.frame_bits // 8, "flywheel frame cut at the end")
    for frame in frames:
        check(frame[0][1] and not any(u for _, u in frame[1:]), "tuser on first byte only")
    check(model.counters.frame_lock == 1 and model.counters.frame_done == 6, "events")
    check(model.counters.trunc_frame == 1 and model.counters.sync_err == 1, "cut and sync error")


@test
def fs_alias_mark_holds():
    rng = np.random.default_rng(36)
    cfg = fs.config_from_registers()
    bits, payloads = stimulus.framed_bits(cfg, 10, rng, sync_errors={f: [0] for f in range(10)}, lead=101)
    symbols = stimulus.bits_to_symbols(bits, cfg)
    count = len(symbols)
    model = run_fs(cfg, symbols, alias_mark=[True] * count)
    check(not model.output, "no byte out while every symbol is marked")
    check(model.alias_held(), "held lock with an inexact check read as aliased")
    # Marks up to frame 5: two clean judgements are needed before the release
    until = (101 + 5 * cfg.frame_bits) // 2
    model = run_fs(cfg, symbols, alias_mark=[i < until for i in range(count)])
    frames, _ = fs.frames_from_output(model.output)
    numbers = frame_numbers(frames, payloads)
    check(numbers and numbers[0] == 7, f"first frame after the marks {numbers[:1]}, 7 expected")
    check(not model.alias_held(), "released lock not held")


@test
def fs_repeat_needs_exact_sync():
    rng = np.random.default_rng(37)
    cfg = fs.config_from_registers()
    sync = list(stimulus.pattern_bits(cfg))
    fill = [int(c) for c in format(0xB4, "08b")] * ((cfg.frame_bits - cfg.length) // 8)
    for inexact in (False, True):
        bits = list(rng.integers(0, 2, size=100))
        for _ in range(10):
            head = list(sync)
            if inexact:
                head[0] ^= 1
                head[9] ^= 1
            bits.extend(head + fill)
        bits.extend([0] * 80)
        model = run_fs(cfg, stimulus.bits_to_symbols(np.array(bits, dtype=np.int64), cfg))
        check(bool(model.output) != inexact,
              f"fill with {'inexact' if inexact else 'exact'} patterns {'released' if inexact else 'held'}")
        check(not model.alias_held(), "no alias held without marks")


@test
def fs_repeat_counts_differing():
    rng = np.random.default_rng(38)
    cfg = fs.config_from_registers()
    sync = list(stimulus.pattern_bits(cfg))
    body = (cfg.frame_bits - cfg.length) // 8
    fill = [int(c) for c in format(0xB4, "08b")] * body
    for random_payload in (False, True):
        bits = list(rng.integers(0, 2, size=100))
        for _ in range(10):
            head = list(sync)
            head[0] ^= 1
            head[9] ^= 1
            payload = list(rng.integers(0, 2, size=len(fill))) if random_payload else list(fill)
            if not random_payload:
                payload[len(payload) // 2] ^= 1
            bits.extend(head + payload)
        bits.extend([0] * 80)
        model = run_fs(cfg, stimulus.bits_to_symbols(np.array(bits, dtype=np.int64), cfg))
        check(bool(model.output) == random_payload,
              f"{'random payload' if random_payload else 'fill with a bit error'} and inexact patterns "
              f"{'held' if random_payload else 'released'}")


@test
def fs_better_match_replaces():
    cfg = fs.config_from_registers(pattern_lo=0x2D2C, sync_cfg=0x03020210)
    sync = [(0x2D2C >> (15 - i)) & 1 for i in range(16)]
    fill = [int(c) for c in format(0xB4, "08b")] * ((cfg.frame_bits - cfg.length) // 8)
    bits = [int(c) for c in format(0xB4, "08b")] * 25
    payloads = []
    for _ in range(8):
        bits.extend(sync + fill)
        payloads.append(bytes([0x2D, 0x2C] + [0xB4] * (len(fill) // 8)))
    bits.extend([0] * 80)
    model = run_fs(cfg, stimulus.bits_to_symbols(np.array(bits, dtype=np.int64), cfg))
    frames, _ = fs.frames_from_output(model.output)
    whole = [f for f in frames if len(f) == cfg.frame_bits // 8]
    check(len(whole) >= 5, f"{len(whole)} whole frames, 5 or more expected")
    check(all(bytes(d for d, _ in f) == payloads[0] for f in whole), "every frame starts at a pattern")


@test
def fs_alias_needs_two_inexact():
    rng = np.random.default_rng(39)
    cfg = fs.config_from_registers()
    for errored in ([4], [4, 5]):
        bits, _ = stimulus.framed_bits(cfg, 10, rng, sync_errors={f: [0] for f in errored}, lead=101)
        model = fs.FrameSync(cfg)
        held = False
        for u in stimulus.bits_to_symbols(bits, cfg):
            model.step(int(u), alias_mark=True)
            held = held or model.alias_held()
        check(held == (len(errored) == 2),
              f"marked lock with inexact checks in frames {errored} {'not ' if len(errored) == 2 else ''}read as aliased")


@test
def fs_flywheel_and_loss():
    rng = np.random.default_rng(31)
    cfg = fs.config_from_registers(sync_cfg=0x01000220)      # checks 0, flywheel 1
    bad = {2: list(range(10)), 3: list(range(10)), 5: [0]}
    bits, payloads = stimulus.framed_bits(cfg, 8, rng, sync_errors=bad, lead=64)
    model = run_fs(cfg, stimulus.bits_to_symbols(bits, cfg))
    frames, _ = fs.frames_from_output(model.output)
    # A lock without checks delivers from the frame after the lock
    check(frame_numbers(frames[:-1], payloads) == [1, 2, 5, 6, 7],
          "frame 1, flywheel 2, loss at 3, relock at 4, frames 5 to 7")
    check(model.counters.frame_loss == 1 and model.counters.frame_lock == 2, "lock and loss events")
    check(model.counters.sync_err == 4, f"sync errors {model.counters.sync_err}")


@test
def fs_unconfirmed_lock():
    # With no checks a SEARCH match locks at once, but frames come only from
    # an alignment that a sync check has confirmed. Frame 2 carries a copy
    # of the pattern at payload bit 300, and a frame commit between its own
    # pattern and the copy restarts the search, which locks on the copy. Its
    # first check misses, and with the alignment unconfirmed the state
    # returns to SEARCH at once, which locks on frame 4 and confirms it at
    # frame 5.
    rng = np.random.default_rng(35)
    cfg = fs.config_from_registers(sync_cfg=0x03000120)      # tolerance 1, checks 0, flywheel 3
    lead = 2
    bits, payloads = stimulus.framed_bits(cfg, 12, rng, lead=lead)
    copy_at = lead + 2 * cfg.frame_bits + 300
    bits[copy_at:copy_at + cfg.length] = stimulus.pattern_bits(cfg)
    symbols = stimulus.bits_to_symbols(bits, cfg)
    commit = np.zeros(len(symbols), dtype=bool)
    commit[(lead + 2 * cfg.frame_bits + 100) // 2] = True
    model = run_fs(cfg, symbols, commit_frame=commit)
    frames, _ = fs.frames_from_output(model.output)
    whole = [f for f in frames if len(f) == cfg.frame_bits // 8]
    check(frame_numbers(whole, payloads) == [1, 5, 6, 7, 8, 9, 10, 11],
          f"frame 1, then frames 5 to 11 after the relock, got {frame_numbers(whole, payloads)}")
    check(model.counters.frame_lock == 3, f"three locks, got {model.counters.frame_lock}")
    check(model.counters.frame_loss == 2,
          f"losses at the commit and at the miss of the copy, got {model.counters.frame_loss}")


@test
def fs_cut_and_overflow():
    rng = np.random.default_rng(32)
    cfg = fs.config_from_registers(sync_cfg=0x03000220, frame_len=512)
    bits, _ = stimulus.framed_bits(cfg, 40, rng, lead=10)
    symbols = stimulus.bits_to_symbols(bits, cfg)
    count = len(symbols)
    ready = [i < 700 or i > 6000 for i in range(count)]
    model = run_fs(cfg, symbols, ready=ready)
    frames, tail = fs.frames_from_output(model.output)
    check(not tail, "every frame closed with tlast")
    check(model.counters.trunc_frame == 2 and model.counters.overflow == 1, "overflow and end cut truncate")
    sizes = [len(f) for f in frames]
    check(sizes[5] < 64 and all(s == 64 for s in sizes[:5] + sizes[6:-1]), "one frame cut by the full FIFO")
    check(model.counters.drop_byte % 64 == 64 - sizes[5], "dropped bytes")
    lost = [400 <= i < 420 for i in range(count)]
    model = run_fs(cfg, symbols, lost=lost)
    frames, tail = fs.frames_from_output(model.output)
    check(not tail and model.counters.trunc_frame == 2, "loss of lock and end cut truncate")


def periodic_payload(bits, cfg, lead, frames, first=0, word=None):
    """Alternating symbols in the payload of the given frames, and a 16-bit word mid-frame."""
    out = np.array(bits)
    body = cfg.frame_bits - cfg.length
    for f in range(first, frames):
        start = lead + f * cfg.frame_bits + cfg.length
        out[start:start + body] = np.resize([1, 0, 0, 1], body)
        if word is not None:
            middle = start + body // 2 - 8
            out[middle:middle + 16] = [(word >> (15 - i)) & 1 for i in range(16)]
    return out


def frame_payloads(bits, cfg, lead, count):
    """Bytes of every sent frame, sync pattern first."""
    out = []
    for f in range(count):
        start = lead + f * cfg.frame_bits
        frame = [int(b) for b in bits[start:start + cfg.frame_bits]]
        out.append(bytes(int("".join(map(str, frame[i:i + 8])), 2) for i in range(0, cfg.frame_bits, 8)))
    return out


@test
def fs_payload_timing():
    rng = np.random.default_rng(33)
    cfg = fs.config_from_registers()
    bits, payloads = stimulus.framed_bits(cfg, 8, rng, lead=40)

    # A lock on alternating symbols is never released
    periodic = periodic_payload(bits, cfg, 40, 8)
    model = run_fs(cfg, stimulus.bits_to_symbols(periodic, cfg))
    check(model.counters.frame_lock == 1 and not model.output and model.frames_held,
          "lock on alternating symbols, no frame, frames held")

    # Once released, periodic frames are delivered like any other
    mixed = periodic_payload(bits, cfg, 40, 8, first=4)
    sent = frame_payloads(mixed, cfg, 40, 8)
    model = run_fs(cfg, stimulus.bits_to_symbols(mixed, cfg))
    frames, _ = fs.frames_from_output(model.output)
    # frames 4 to 7 are alike, so each periodic frame matches frame 4
    check(frame_numbers(frames[:-1], sent) == [2, 3, 4, 4, 4, 4] and all(len(f) == 128 for f in frames[:-1])
          and not model.frames_held, "random frames from the lock on, then every periodic frame")

    # Released late: the first frame whose check follows the passing judgement
    late = periodic_payload(bits, cfg, 40, 4)
    sent = frame_payloads(late, cfg, 40, 8)
    model = run_fs(cfg, stimulus.bits_to_symbols(late, cfg))
    frames, _ = fs.frames_from_output(model.output)
    check(frame_numbers(frames[:-1], sent) == [5, 6, 7], "frame 4 judged random releases frames 5 on")

    # A dropout clears the release while the frame state holds
    long_bits, _ = stimulus.framed_bits(cfg, 12, rng, lead=40)
    dropped = periodic_payload(long_bits, cfg, 40, 12, first=4)
    sent = frame_payloads(dropped, cfg, 40, 12)
    symbols = stimulus.bits_to_symbols(dropped, cfg)
    lost_at = (40 + 5 * cfg.frame_bits + 600) // 2
    lost = [lost_at <= i < lost_at + 20 for i in range(len(symbols))]
    model = run_fs(cfg, symbols, lost=lost)
    frames, _ = fs.frames_from_output(model.output)
    check(frame_numbers(frames[:3], sent) == [2, 3, 4] and len(frames) == 4 and len(frames[3]) < 128
          and model.frames_held and model.state in (fs.LOCK, fs.FLYWHEEL),
          "frame 5 cut by the dropout, periodic frames held after it, frame LOCK kept")
    dropped[40 + 9 * cfg.frame_bits:] = long_bits[40 + 9 * cfg.frame_bits:]
    model = run_fs(cfg, stimulus.bits_to_symbols(dropped, cfg), lost=lost)
    frames, _ = fs.frames_from_output(model.output)
    check(frame_numbers(frames[4:-1], frame_payloads(dropped, cfg, 40, 12)) == [10, 11] and not model.frames_held,
          "a random frame after the dropout releases the next frames")

    # one 0x6969 word per frame of alternating symbols
    worded = periodic_payload(bits, cfg, 40, 8, word=0x6969)
    model = run_fs(cfg, stimulus.bits_to_symbols(worded, cfg))
    check(model.counters.frame_lock == 1 and not model.output, "one varying word per frame, no frame")


@test
def fs_vary_fraction():
    rng = np.random.default_rng(34)
    cfg = fs.config_from_registers()
    bits, _ = stimulus.framed_bits(cfg, 6, rng, lead=24)
    base = periodic_payload(bits, cfg, 24, 6)
    body = cfg.frame_bits - cfg.length
    for less in (False, True):
        flipped = np.array(base)
        for f in range(6):
            start = 24 + f * cfg.frame_bits + cfg.length
            flips = list(range(fs.SPAN_HEAD, body - fs.SPAN_TAIL - 7, 8))
            if less:
                flips[-1] = body - fs.SPAN_TAIL - 1
            for i in flips:
                flipped[start + i] ^= 1
        model = run_fs(cfg, stimulus.bits_to_symbols(flipped, cfg))
        frames, _ = fs.frames_from_output(model.output)
        if less:
            check(not frames and model.frames_held, "one varying bit under a quarter holds every frame")
        else:
            check(len(frames) == 5, f"a quarter varying delivers frames 2 to 5 and the cut one: {len(frames)}")


@test
def fs_release_wait():
    # L = 64, F = 104: for any start phase of the search the first delivered
    # frame is accepted within 17F + L - 1 bits and ends within 18F - 1
    rng = np.random.default_rng(36)
    pattern = int(rng.integers(0, 1 << 62)) | (1 << 63)
    cfg = fs.config_from_registers(pattern_lo=pattern & 0xFFFFFFFF, pattern_hi=pattern >> 32,
                                   sync_cfg=0x03020240, frame_len=104)
    worst = 0
    for lead in range(0, cfg.frame_bits):
        bits, _ = stimulus.framed_bits(cfg, 22, rng, lead=lead)
        model = fs.FrameSync(cfg)
        end = None
        # bit by bit, as step() takes the two bits of a symbol
        symbols = stimulus.bits_to_symbols(bits, cfg)
        for n, bit in enumerate(bits):
            m = n // 2
            steps = m >= 2 and abs(int(symbols[m]) - int(symbols[m - 2])) >= fs.STEP_MIN
            model.fifo_count = 0
            model.sync_bit(int(bit), False, True, steps)
            if model.output and model.output[-1][2]:
                end = n
                break
        check(end is not None, f"lead {lead}: no frame delivered")
        worst = max(worst, end + 1)
    check(worst == 18 * cfg.frame_bits - 1, f"first frame ends at worst {worst} bits after the search starts")


def binomial_terms(n, p, values):
    """Sum of P(X = i) over values for X ~ Binomial(n, p), from logarithms."""
    return sum(math.exp(math.lgamma(n + 1) - math.lgamma(i + 1) - math.lgamma(n - i + 1)
                        + i * math.log(p) + (n - i) * math.log(1 - p)) for i in values)


def step_chain(weights):
    """Distribution of the stepping bits along one chain of random symbols
    two apart, a reference symbol ahead of the members, member j carrying
    weights[j] counted bits."""
    state = np.full((4, 1), 0.25)
    for weight in weights:
        grown = np.zeros((4, state.shape[1] + weight))
        for a in range(4):
            for b in range(4):
                jump = weight if abs(a - b) >= fs.STEP_MIN else 0
                grown[b, jump:jump + state.shape[1]] += 0.25 * state[a]
        state = grown
    return state.sum(axis=0)


def step_span(span, lower):
    """Stepping bits of one payload span of random symbols, which starts on
    the lower bit of a symbol when `lower`. A bit cut by the span edge
    counts when its symbol steps."""
    weights = [1] if lower else []
    rest = span - len(weights)
    weights += [2] * (rest // 2) + [1] * (rest % 2)
    return np.convolve(step_chain(weights[0::2]), step_chain(weights[1::2]))


@test
def fs_step_rule_bounds():
    # Random data must pass the step test of every span of 8 to 300 bits at
    # both alignments, a judgement summing whole frames. Even and odd
    # symbols form two independent chains, and so do the spans of
    # different frames.
    worst_miss, worst_span = 0.0, None
    for span in range(8, 301):
        frames = -(-fs.JUDGE_MIN // span)
        for lower in (False, True):
            one = step_span(span, lower)
            counts = one
            for _ in range(frames - 1):
                counts = np.convolve(counts, one)
            miss = counts[:-(-frames * span // 8)].sum()
            if miss > worst_miss:
                worst_miss, worst_span = miss, (span, lower)
    aligned = step_span(128, False)[:16].sum()
    default = step_span(960, False)[:120].sum()
    check(worst_miss < 2e-5, f"random payload misses the step test with probability {worst_miss:.2g} "
          f"(span {worst_span})")
    check(abs(aligned - 6.8e-6) < 1e-7, f"64 whole random symbols miss the step test with probability {aligned:.2g}")
    check(default < 1e-25, f"random 960-bit span misses the step test with probability {default:.2g}")
    # Payload without steps: an error event of up to two symbols makes at
    # most four symbols step, eight bits; events at a third of the BER
    short = binomial_terms(128, 1e-3 / 3, range(2, 129))
    long = binomial_terms(960, 1e-2 / 3, range(15, 961))
    check(short < 1e-3, f"128 bits without steps at BER 1e-3 pass with probability {short:.2g}")
    check(long < 2e-6, f"960 bits without steps at BER 1e-2 pass with probability {long:.2g}")


@test
def fs_step_payloads():
    # Fill bytes of period four without a step are held, those with one
    # released, and a step-free payload at the quarter of varying bits too
    rng = np.random.default_rng(37)
    cfg = fs.config_from_registers()
    bits, _ = stimulus.framed_bits(cfg, 8, rng, lead=40)
    for fill, released in ((0x40, False), (0x10, False), (0xBF, False), (0x15, False), (0x1B, True),
                           (0xE4, True), (0xB4, True), (0x7F, True)):
        payload = np.array(bits)
        for f in range(8):
            start = 40 + f * cfg.frame_bits + cfg.length
            body = cfg.frame_bits - cfg.length
            payload[start:start + body] = np.resize([(fill >> (7 - i)) & 1 for i in range(8)], body)
        model = run_fs(cfg, stimulus.bits_to_symbols(payload, cfg))
        frames, _ = fs.frames_from_output(model.output)
        if released:
            check(len(frames) >= 5 and not model.frames_held, f"fill 0x{fill:02X}: {len(frames)} frames, released")
        else:
            check(not frames and model.frames_held and model.counters.frame_lock == 1,
                  f"fill 0x{fill:02X}: {len(frames)} frames, held")


@test
def fs_vary_rule_binomial():
    # Worst judgement over every pattern length and frame length of the
    # registers: random data must pass, period-two payload at BER 1e-2 fail.
    worst_miss = 0.0
    worst_pass = 0.0
    sizes = set()
    for length in range(16, 65):
        for frame in range(64, 65536, 8):
            if frame < length + 40:
                continue
            span = frame - length - fs.SPAN_HEAD - fs.SPAN_TAIL
            size = span * -(-fs.JUDGE_MIN // span)
            sizes.add(min(size, 4096))
    for size in sorted(sizes):
        need = -(-size // 4)
        worst_miss = max(worst_miss, binomial_terms(size, 0.5, range(need)))
        worst_pass = max(worst_pass, binomial_terms(size, 0.02, range(need, size + 1)))
    check(worst_miss < 1e-8, f"random payload misses a judgement with probability {worst_miss:.2g}")
    check(worst_pass < 1e-20, f"period-two payload at BER 1e-2 passes with probability {worst_pass:.2g}")


@test
def fs_vary_rule_errors():
    rng = np.random.default_rng(35)
    # random payload at BER 1e-3 in short and default frames
    for length, frame in ((64, 104), (32, 112), (64, 128), (32, 1024)):
        pattern = int(rng.integers(0, 1 << 62)) | (1 << 63)
        cfg = fs.config_from_registers(pattern_lo=pattern & 0xFFFFFFFF, pattern_hi=pattern >> 32,
                                       sync_cfg=0x03020200 | length, frame_len=frame)
        count = max(40, 20000 // frame)
        bits, _ = stimulus.framed_bits(cfg, count, rng, lead=30)
        noisy = np.array(bits) ^ (rng.random(len(bits)) < 1e-3)
        model = run_fs(cfg, stimulus.bits_to_symbols(noisy, cfg))
        frames, _ = fs.frames_from_output(model.output)
        span = frame - length - fs.SPAN_HEAD - fs.SPAN_TAIL
        expected = count - 1 - max(2, -(-fs.JUDGE_MIN // span))
        check(len(frames) >= expected - 1,
              f"random payload at BER 1e-3, L {length}, F {frame}: {len(frames)} frames, {expected} expected")
    # alternating symbols at BER 1e-2, bit errors in bursts of up to 3
    cfg = fs.config_from_registers()
    bits, _ = stimulus.framed_bits(cfg, 60, rng, lead=30)
    periodic = periodic_payload(bits, cfg, 30, 60)
    starts = np.flatnonzero(rng.random(len(bits)) < 1e-2 / 2)
    for start in starts:
        periodic[start:start + int(rng.integers(1, 4))] ^= 1
    model = run_fs(cfg, stimulus.bits_to_symbols(periodic, cfg))
    check(model.counters.frame_lock >= 1 and not model.output,
          f"alternating symbols at BER 1e-2: {len(model.output)} bytes delivered")


# ----------------------------------------------------------------------------
# Input conditioning
# ----------------------------------------------------------------------------
def words_from_complex(x, bits=16):
    i, q = channel.quantize(x, bits, 1.0)
    return channel.pack_tdata(i, q)


@test
def in_dc_and_agc():
    rng = np.random.default_rng(100)
    n = 20000
    x = 0.1 * np.exp(2j * np.pi * 0.1 * np.arange(n)) + (0.05 - 0.03j)
    settings = conditioner.settings_from_registers(in_dc=0x10A)
    out = conditioner.run(words_from_complex(x), settings, {15000: {"dc_freeze": True}})
    check(abs(out[14999]["dc_i"] - 0.05 * 32768) < 40 and abs(out[14999]["dc_q"] + 0.03 * 32768) < 40, "DC converges")
    check(all(o["dc_i"] == out[15000]["dc_i"] for o in out[15000:]), "DC held by the freeze")
    level = np.mean([abs(o["i"]) + abs(o["q"]) for o in out[-2000:]])
    check(abs(level - 0x2000) < 0.15 * 0x2000, f"AGC level {level:.0f}")
    off = conditioner.run(words_from_complex(x[:100]), conditioner.InputSettings(dc_enable=False, agc_enable=False))
    i, q = channel.quantize(x[:100], 16, 1.0)
    check([o["i"] for o in off] == [int(v) for v in i] and off[-1]["gain"] == 4096, "pass-through at unity gain")
    w = conditioner.run(words_from_complex(x[:10], 12), conditioner.InputSettings(sample_w=12, dc_enable=False,
                                                                                  agc_enable=False))
    check(all(o["i"] % 16 == 0 for o in w), "12-bit samples keep their low bits clear")


@test
def in_dc_selection():
    # A phase swinging by +-60 degrees has a line of 0.75 of its amplitude,
    # so the constant-modulus estimate is selected; random CPM data with an
    # offset of 0.1 of the envelope keeps the input mean
    n = 24000
    angle = np.pi / 3 * np.sin(2 * np.pi * 0.0173 * np.arange(n))
    x = 0.1 * np.exp(1j * angle)
    settings = conditioner.settings_from_registers(in_dc=0x10C)
    out = conditioner.run(words_from_complex(x), settings, {20000: {"dc_freeze": True}})
    check(out[19999]["dc_sel"] == 1 and abs(out[19999]["dc_i"]) < 0.02 * 3277,
          f"line: selection {out[19999]['dc_sel']}, estimate {out[19999]['dc_i']}")
    check(all(o["dc_sel"] == 1 and o["dc_i"] == out[20000]["dc_i"] for o in out[20000:]),
          "selection and estimate held by the freeze")
    rng = np.random.default_rng(101)
    symbols = cpm.random_symbols(4000, rng)
    y = 0.25 * cpm.modulate(symbols, 0, 5, num_samples=20000) + (0.02 - 0.015j)
    y = channel.awgn(y, 30.0, 5, rng, amplitude=0.25)
    rand = conditioner.run(words_from_complex(y), settings)
    check(not any(o["dc_sel"] for o in rand), "random data with an offset keeps the input mean")


@test
def in_impulse_bursts_and_steps():
    rng = np.random.default_rng(101)
    n = 24000
    x = 0.25 * np.exp(2j * np.pi * rng.random(n))
    for start in (4000, 9000, 14000, 19000):
        x[start:start + 50] += 2.5 * np.exp(2j * np.pi * rng.random(50))
    settings = conditioner.settings_from_registers(in_dc=0x000)
    out = conditioner.run(words_from_complex(x), settings)
    events = [n for n, o in enumerate(out) if o["impulse"]]
    check(len(events) == 4, f"impulse events {events}")
    for e in events:
        run_length = 0
        while out[e + run_length]["blank"]:
            run_length += 1
        check(run_length == 50 + settings.imp_hold, f"run {run_length}")
    step = np.concatenate([0.02 * np.exp(2j * np.pi * rng.random(6000)), 0.2 * np.exp(2j * np.pi * rng.random(8000))])
    out = conditioner.run(words_from_complex(step), settings)
    runs, current = [], 0
    for o in out:
        current = current + 1 if o["blank"] else 0
        runs.append(current)
    check(max(runs) <= settings.imp_max_run, "no run past RMAX")
    level = np.mean([abs(o["i"]) + abs(o["q"]) for o in out[-1000:]])
    check(abs(level - 0x2000) < 0.25 * 0x2000, f"level after a +20 dB step {level:.0f}")


def clip_words(width, runs, length, tone=0.05):
    """A small tone with (start, count, i, q) runs of fixed raw values, None
    keeping a rail's tone."""
    mask = 0xFFFF & ~((1 << (16 - width)) - 1)
    n = np.arange(length)
    i = np.round(tone * 32767 * np.cos(2 * np.pi * 0.07 * n)).astype(int)
    q = np.round(tone * 32767 * np.sin(2 * np.pi * 0.07 * n)).astype(int)
    for start, count, value_i, value_q in runs:
        if value_i is not None:
            i[start:start + count] = value_i
        if value_q is not None:
            q[start:start + count] = value_q
    return [((int(b) & mask) << 16) | (int(a) & mask) for a, b in zip(i, q)]


def blank_runs(out):
    """(first sample, length) of every blanking run."""
    runs, start = [], None
    for n, o in enumerate(out + [{"blank": 0}]):
        if o["blank"] and start is None:
            start = n
        elif not o["blank"] and start is not None:
            runs.append((start, n - start))
            start = None
    return runs


@test
def in_clipped_runs():
    """Clipped-run detector of pcpm_in sample input and conditioning, section
    4.3, with the level threshold out of reach (M = 255), N = 3 and H = 4."""
    check(conditioner.InputSettings() == conditioner.settings_from_registers(), "model defaults are the reset values")
    reset = conditioner.settings_from_registers()
    check((reset.clip_run, reset.clip_enable) == (3, True), "IN_CLIP reset 0x103")

    # full scale at 0x7FF0 at every width
    for width in (16, 14, 12):
        rail = ((1 << (width - 1)) - 1) << (16 - width)
        below = 0x7FEF & ~((1 << (16 - width)) - 1)
        settings = conditioner.settings_from_registers(in_imp=0x014004FF, sample_w=width)
        run_n, hold = settings.clip_run, settings.imp_hold
        starting = ((0x7FF0, 0x7FF0), (rail, -rail), (-0x7FF0, 0x7FF0), (-32768, -32768), (0x7FFF, -0x7FF0))
        passing = ((below, below), (-below, -below), (0x7FF0, below), (-below, -0x7FF0), (rail, None),
                   (None, -32768), (-32768, None), (None, 0x7FF0))

        # N - 1 samples pass, N start a run at the N-th
        for value_i, value_q in starting:
            words = clip_words(width, [(1000, run_n - 1, value_i, value_q), (2000, run_n, value_i, value_q),
                                       (3000, 30, value_i, value_q)], 4000)
            out = conditioner.run(words, settings)
            expected = [(2000 + run_n - 1, 1 + hold), (3000 + run_n - 1, 30 - run_n + 1 + hold)]
            check(blank_runs(out) == expected, f"W{width} {value_i} {value_q}: runs {blank_runs(out)}")
            check(sum(o["impulse"] for o in out) == 2, f"W{width}: impulse events")

            # Gain held from the first blanked sample; DC estimate from the
            # third, once the steps of the two samples before the run are in
            first, length = expected[1]
            held = out[first - 1]
            check(all(o["gain"] == held["gain"] for o in out[first:first + length]),
                  f"W{width}: gain moved in a run")
            held = out[first + 2]
            check(all((o["dc_i"], o["dc_q"]) == (held["dc_i"], held["dc_q"])
                      for o in out[first + 2:first + length]), f"W{width}: DC estimate moved in a run")

        # one half at full scale, or both just below it
        for value_i, value_q in passing:
            out = conditioner.run(clip_words(width, [(1000, 40, value_i, value_q)], 2000), settings)
            check(not blank_runs(out), f"W{width} {value_i} {value_q}: runs {blank_runs(out)}")

        # low bits dropped before the compare
        low = -0x7FF0 + (1 << (16 - width)) - 1
        out = conditioner.run(clip_words(16, [(1000, 30, low, low)], 2000), settings)
        check(blank_runs(out) == [(1000 + run_n - 1, 30 - run_n + 1 + hold)], f"W{width} {low}: {blank_runs(out)}")

        # detection off
        off = conditioner.settings_from_registers(in_imp=0x014004FF, in_clip=0x003, sample_w=width)
        out = conditioner.run(clip_words(width, [(1000, 40, rail, rail)], 2000), off)
        check(not blank_runs(out), f"W{width}: blanked with detection off")
        check(out[1039]["dc_i"] != out[999]["dc_i"], f"W{width}: DC estimate follows the rail when not blanked")

    settings = conditioner.settings_from_registers(in_imp=0x014004FF)
    hold = settings.imp_hold

    # lengths N of 0, 1 and 255
    for register, count, expected in ((0x100, 40, []), (0x101, 40, [(1000, 40 + hold)]), (0x1FF, 254, []),
                                      (0x1FF, 255, [(1254, 1 + hold)])):
        n_settings = conditioner.settings_from_registers(in_imp=0x014004FF, in_clip=register)
        out = conditioner.run(clip_words(16, [(1000, count, 32767, 32767)], 2000), n_settings)
        check(blank_runs(out) == expected, f"N {register & 0xFF}, {count} clipped: runs {blank_runs(out)}")

    # N - 1 samples on both halves and the N-th on one
    for value_i, value_q in ((32767, None), (None, -32768)):
        words = clip_words(16, [(1000, 2, 32767, -32768), (1002, 20, value_i, value_q)], 2000)
        out = conditioner.run(words, settings)
        check(not blank_runs(out), f"N-th on one half {value_i} {value_q}: runs {blank_runs(out)}")

    # continuation on one half after a start on both
    for value_i, value_q in ((32767, None), (None, -32768)):
        words = clip_words(16, [(1000, 3, 32767, -32768), (1003, 20, value_i, value_q)], 2000)
        out = conditioner.run(words, settings)
        check(blank_runs(out) == [(1002, 1 + 20 + hold)], f"continuation {value_i} {value_q}: {blank_runs(out)}")

    # gaps of up to H samples keep one run, on either half
    for gap, resume, expected in ((2, (32767, None), [(1002, 8 + 2 + 10 + hold)]),
                                  (hold, (32767, None), [(1002, 8 + hold + 10 + hold)]),
                                  (hold, (None, -32768), [(1002, 8 + hold + 10 + hold)]),
                                  (hold + 1, (32767, None), [(1002, 8 + hold)]),
                                  (hold + 1, (32767, 32767), [(1002, 8 + hold), (1010 + hold + 1 + 2, 8 + hold)])):
        words = clip_words(16, [(1000, 10, 32767, 32767), (1010 + gap, 10) + resume], 2000)
        out = conditioner.run(words, settings)
        check(blank_runs(out) == expected, f"gap {gap}, resume {resume}: runs {blank_runs(out)}")

    # enables at the N-th sample decide the start, c counts regardless
    for changes, expected in (({1000: {"clip_enable": False}, 1002: {"clip_enable": True}}, [(1002, 8 + hold)]),
                              ({1002: {"clip_enable": False}, 1003: {"clip_enable": True}}, []),
                              ({1002: {"imp_enable": False}, 1003: {"imp_enable": True}}, [])):
        out = conditioner.run(clip_words(16, [(1000, 10, 32767, 32767)], 2000), settings, changes)
        check(blank_runs(out) == expected, f"enables {changes}: runs {blank_runs(out)}")

    # both halves held: one run of RMAX, a level step, no start after the lockout
    rmax = settings.imp_max_run
    out = conditioner.run(clip_words(16, [(1000, 3000, 32767, -32768), (4500, 10, 32767, 32767)], 5000), settings)
    check(blank_runs(out) == [(1002, rmax), (4502, 8 + hold)], f"held rails: runs {blank_runs(out)}")
    step = 1002 + rmax
    # the level step's own DC step is taken by the third sample after it
    check(out[step + 3]["dc_i"] != out[step + 2]["dc_i"], "held rails: DC estimate not updated by the level step")
    check(out[step + 100]["dc_i"] != out[step + 1]["dc_i"], "held rails: DC estimate held in the lockout")
    no_lockout = conditioner.settings_from_registers(in_imp=0x014004FF, in_lockout=0)
    out = conditioner.run(clip_words(16, [(1000, 3000, 32767, 32767)], 5000), no_lockout)
    check(blank_runs(out) == [(1002, rmax)], f"held rails without lockout: runs {blank_runs(out)}")
    long_n = conditioner.settings_from_registers(in_imp=0x014004FF, in_clip=0x1FF)
    out = conditioner.run(clip_words(16, [(1000, 3000, 32767, 32767)], 5000), long_n)
    check(blank_runs(out) == [(1254, rmax)], f"held rails at N 255: runs {blank_runs(out)}")

    # one half held: nothing blanked
    out = conditioner.run(clip_words(16, [(1000, 3000, -32768, None)], 5000), settings)
    check(not blank_runs(out), f"one rail held: runs {blank_runs(out)}")


# ----------------------------------------------------------------------------
# Resampler
# ----------------------------------------------------------------------------
@test
def rsmp_constants():
    check(32768 + 2 * sum(rsmp.HB_TAPS.values()) == 65536, "half-band DC gain")
    for factor in range(1, 65):
        s, m = rsmp.gain_constants(factor)
        check(2 ** s >= factor ** 4 and 2 ** 15 <= m <= 2 ** 16 and s <= 24, f"R {factor}")
        check(abs(factor ** 4 / 2 ** s * m / 2 ** 15 - 1) < 2e-5, f"gain at R {factor}")
    check(rsmp.gain_constants(1) == (0, 32768), "unity at R = 1")


@test
def rsmp_pass_through_and_dc():
    model = rsmp.Resampler(1, rsmp.HB_BYPASS)
    out = []
    for n in range(40):
        out.extend(model.push(100 * n - 1000, -7 * n, rsmp.ONE))
    check([o[0] for o in out] == [100 * n - 1000 for n in range(38)], "step 1.0 passes the samples")
    check([o[2] for o in out[:6]] == [0, 1, 2, 3, 0, 1] and [o[3] for o in out[:6]] == [0, 0, 0, 0, 1, 1], "tags")
    for factor, mode in ((37, rsmp.HB_DECIM), (64, rsmp.HB_FILTER), (3, 3)):
        for level in (32767, -32768):
            model = rsmp.Resampler(factor, mode)
            out = []
            for _ in range(factor * 60):
                out.extend(model.push(level, -level // 2, rsmp.ONE))
            check(abs(out[-1][0] - level) <= 1, f"DC at R {factor} mode {mode}: {out[-1][0]}")


@test
def rsmp_fast_clock_and_slip():
    ppm = 100e-6
    step = int(round(rsmp.ONE / (1 + ppm)))
    model = rsmp.Resampler(1, rsmp.HB_BYPASS)
    counts = []
    total = 0
    for n in range(4 * 20000):
        got = model.push(1000, 0, step)
        counts.append(len(got))
        total += len(got)
    check(abs(total - 4 * 20000 * (1 + ppm)) <= 3 and max(counts) == 2, f"{total} outputs")
    model = rsmp.Resampler(1, rsmp.HB_BYPASS)
    tags = []
    for n in range(20):
        if n == 9:
            model.slip()
            model.slip()
        tags.extend((o[2], o[3]) for o in model.push(0, 0, rsmp.ONE))
    check(tags[6] == tags[7] and tags[8] == ((tags[7][0] + 1) % 4, tags[7][1]), "one slip repeats one tag")


@test
def rsmp_interpolation_accuracy():
    ratio = 4.9 / 4
    x = 20000 * np.exp(2j * np.pi * 0.02 * np.arange(3000))
    model = rsmp.Resampler(1, rsmp.HB_BYPASS)
    out = []
    for v in x:
        out.extend(model.push(int(round(v.real)), int(round(v.imag)), int(round(ratio * rsmp.ONE))))
    y = np.array([o[0] + 1j * o[1] for o in out[10:]])
    t = np.arange(10, 10 + len(y)) * ratio
    error = y - 20000 * np.exp(2j * np.pi * 0.02 * t)
    check(np.sqrt(np.mean(np.abs(error) ** 2)) < 20, "Catmull-Rom error on a slow tone")


@test
def rsmp_blank_flag():
    rng = np.random.default_rng(41)
    for factor in (1, 2, 3, 5, 8):
        for mode in (rsmp.HB_BYPASS, rsmp.HB_DECIM, rsmp.HB_FILTER):
            for run in (1, 7, 64):
                count = factor * 400
                start = int(rng.integers(factor * 100, factor * 200))
                flagged = np.zeros(count, dtype=bool)
                flagged[start:start + run] = True
                x = rng.integers(-8000, 8000, size=count)
                step = int(rsmp.ONE * 1.23 / factor / (2 if mode == rsmp.HB_DECIM else 1))
                step = max(rsmp.STEP_MIN, step)
                outputs = []
                for burst in (0, 30000):
                    model = rsmp.Resampler(factor, mode)
                    out = []
                    for n in range(count):
                        value = burst if flagged[n] else int(x[n])
                        out.extend(model.push(value, -value, step, bool(flagged[n])))
                    outputs.append(out)
                zero, loud = outputs
                case = f"R {factor} mode {mode} run {run}"
                check(len(zero) == len(loud) and all(a[5] == b[5] for a, b in zip(zero, loud)), case)
                # every output that the flagged samples reach is flagged
                reached = [a[0] != b[0] or a[1] != b[1] for a, b in zip(zero, loud)]
                check(all(a[5] for a, hit in zip(zero, reached) if hit), f"{case}: an output reached unflagged")
                # the zero taps of the half-band add at most 14 of its outputs
                marks = [a[5] for a in zero]
                first = marks.index(1)
                check(sum(marks) == len(marks) - first - marks[::-1].index(1), f"{case}: flags not one run")
                check(sum(marks) <= sum(reached) + 16 * rsmp.ONE / step + 4,
                      f"{case}: {sum(marks)} flagged against {sum(reached)} reached")
    # R = 1, bypass, step 1: one flagged sample flags the four outputs whose window holds it
    model = rsmp.Resampler(1, rsmp.HB_BYPASS)
    flags = []
    for n in range(40):
        flags.extend(o[5] for o in model.push(0, 0, rsmp.ONE, n == 20))
    check(sum(flags) == 4 and flags.index(1) == 18, f"single flag at R 1: {flags}")
    # a long flagged run of zeros gives exact zeros, and a flush clears the flags in flight
    model = rsmp.Resampler(3, rsmp.HB_FILTER)
    out = []
    for n in range(3000):
        blank = 600 <= n < 1200
        out.extend(model.push(0 if blank else 9000, 0 if blank else -4000, rsmp.ONE // 2, blank))
    middle = [o for o in out if o[5]][60:-60]
    check(middle and all(o[0] == 0 and o[1] == 0 for o in middle), "whole span flagged gives zero")
    model = rsmp.Resampler(2, rsmp.HB_DECIM)
    for n in range(50):
        model.push(0, 0, rsmp.ONE, True)
    model.flush()
    out = []
    for n in range(200):
        out.extend(model.push(100, 100, rsmp.ONE))
    check(not any(o[5] for o in out), "flush clears every flag")


@test
def rsmp_blank_run_marks():
    # a 64-sample blanked run at 4 samples per symbol: 67 flagged outputs in
    # bypass and 81 in filter mode, at most 18 and 22 marked decided results
    for mode, outputs_flagged, marks_most in ((rsmp.HB_BYPASS, 67, 18), (rsmp.HB_FILTER, 81, 22)):
        for step in (rsmp.ONE, int(rsmp.ONE * 0.999)):
            worst = 0
            for start in range(400, 408):
                model = rsmp.Resampler(1, mode)
                out = []
                for n in range(1200):
                    blank = start <= n < start + 64
                    out.extend(model.push(0 if blank else 3000, 0 if blank else -2000, step, blank))
                flagged = sum(o[5] for o in out)
                check(flagged <= outputs_flagged and (step != rsmp.ONE or flagged == outputs_flagged),
                      f"mode {mode} step {step}: {flagged} flagged outputs")
                matched = mf.MatchedFilter(0)
                for o in out:
                    count = len(matched.symbols)
                    matched.sample(o[0], o[1], o[2], o[3], o[5])
                    if len(matched.symbols) > count and count >= 3:
                        matched.request(matched.symbols[-3].sym_id, 0, 0, 0)
                worst = max(worst, sum(matched.dec_marks))
            check(worst <= marks_most, f"mode {mode} step {step}: {worst} marked decided results")


# ----------------------------------------------------------------------------
# Matched filter
# ----------------------------------------------------------------------------
@test
def mf_rom_check_entries():
    entries = [(0, 0, 0, 0, 0, (116, 2044)), (0, 0, 3, 0, 2, (-1856, 864)),
               (1, 1, 1, 2, 3, (-1040, -1763)), (2, 1, 2, 3, 2, (2047, 22))]
    for index_set, bank, up, u, k, expected in entries:
        re, im = mf.rom_table(index_set)
        check((re[bank, up, u, k], im[bank, up, u, k]) == expected, f"entry {index_set} {bank} {up} {u} {k}")
    re, im = mf.rom_table(3)
    check(np.array_equal(re, mf.rom_table(0)[0]), "set 3 acts as set 0")
    check(len(mf.rom_words()) == 384, "ROM size")
    for index_set in range(3):
        re, im = mf.rom_table(index_set)
        check(np.max(np.abs(re)) <= 2047 and np.max(np.abs(im)) <= 2047, "12-bit range")


@test
def mf_rounding():
    cases = {0: 0, 1023: 0, 1024: 1, -1024: 0, -1025: -1, 3071: 1, 3072: 2,
             2 ** 29 - 1: 131071, -(2 ** 29): -131071}
    for value, expected in cases.items():
        check(mf.round_saturate(value) == expected, f"round {value}")


def mf_run(pair, start, count, seed, ebn0=None):
    rng = np.random.default_rng(seed)
    data = cpm.random_symbols(count, rng)
    i, q, phase, parity = stimulus.derotated_samples(data, pair, start, 8192, ebn0, rng)
    model = mf.MatchedFilter(pair)
    for a, b, c, d in zip(i, q, phase, parity):
        model.sample(a, b, c, d)
    return data, (i, q), model


def mf_z(model, hyp=0):
    return np.array([[[complex(*v) for v in s.beats[4 * hyp + up][2]] for up in range(4)]
                     for s in model.symbols])


@test
def mf_banks_match_float_trellis():
    """ROM correlations equal the float tilted correlations up to one phase."""
    for pair in cpm.INDEX_PAIRS:
        for start in (0, 1):
            data, _, model = mf_run(pair, start, 120, 40 + pair)
            z = mf_z(model)[2:]
            x = cpm.modulate(data, pair, 4, start, detect.first_sample(), num_samples=480)
            ref = detect.reduced_correlations(x, pair, start)[2:] * 8192 * 2047 / 2048
            ratio = z / ref
            n = np.arange(len(z))
            true = ratio[n, data[1:-1], data[2:]]
            check(np.ptp(np.angle(true)) < 2e-3 and np.ptp(np.abs(true)) < 2e-3, f"pair {pair} start {start}")


@test
def mf_decode_noise_free():
    for pair in cpm.INDEX_PAIRS:
        data, _, model = mf_run(pair, 1, 300, 50 + pair)
        z = mf_z(model)[2:]
        k = cpm.index_sequence(pair, 300, 1)
        theta0 = int(k[0] * data[0]) % 16
        z = z * np.exp(-1j * np.angle(z[0, data[1], data[2]])) * np.exp(2j * np.pi * theta0 / 16)
        got = detect.reduced_viterbi(z[None], k[1:299], theta0, int(data[1]))[0]
        check(np.array_equal(got, data[2:]), f"pair {pair}")


@test
def mf_framing_and_commit():
    model = mf.MatchedFilter(0)
    phases = [0, 1, 2, 3, 0, 1, 3, 0, 1, 2, 3, 2, 3, 0, 1, 2, 3]
    for n, p in enumerate(phases):
        model.sample(100 + n, -n, p, n % 2)
    check([s.base for s in model.symbols] == [0, 7, 13], "runs broken at samples 6 and 11")
    check([s.sym_id for s in model.symbols] == [0, 1, 3], "tags follow the parity")
    model.commit()
    for n in range(8):
        model.sample(n, n, n % 4, 1)
    check([s.base for s in model.symbols[3:]] == [0, 4], "index restarts after commit")
    check([s.sym_id for s in model.symbols[3:]] == [5, 7], "tags go on after a commit, by parity")

    model = mf.MatchedFilter(0)
    parities = [0, 1, 0, 1, 0, 0]
    for symbol, parity in enumerate(parities):
        for p in range(4):
            model.sample(symbol, p, p, parity)
    check([s.sym_id for s in model.symbols] == [0, 1, 2, 3, 4, 6], "number skipped after a dropped symbol")


@test
def mf_selected_first():
    model = mf.MatchedFilter(1)
    for n in range(8):
        if n == 4:
            model.hyp_sel = 1
        model.sample(300 * n, -200 * n, n % 4, 0)
    orders = [[(hyp, prev) for hyp, prev, _ in s.sent()] for s in model.symbols]
    check(orders[0] == [(h, p) for h in (0, 1) for p in range(4)], "hypothesis A first when A is selected")
    check(orders[1] == [(h, p) for h in (1, 0) for p in range(4)], "hypothesis B first when B is selected")
    check(model.symbols[1].sent()[0][2] == model.symbols[1].beats[4][2], "beats keep their values")


@test
def mf_decided_pair():
    data, (i, q), model = mf_run(2, 0, 60, 60, ebn0=10.0)
    rng = np.random.default_rng(61)
    for n in rng.integers(20, 30, size=6):
        # request as the ninth-multiplier path would see it, a few symbols late
        probe = mf.MatchedFilter(2)
        for j in range(4 * (n + 4)):
            probe.sample(i[j], q[j], j % 4, (j // 4) % 2)
        pair = int(4 * data[n - 1] + data[n])
        hyp = int(rng.integers(0, 2))
        sym_id, phase, on, early, late = probe.request(int(n), pair, 5, hyp)
        bank = (n % 2) ^ hyp
        re, im = mf.rom_table(2)
        c = re[bank, pair >> 2, pair & 3] + 1j * im[bank, pair >> 2, pair & 3]
        x = i + 1j * q
        for got, shift in ((early, -1), (late, 1), (on, 0)):
            exact = np.sum(x[4 * n + shift:4 * n + shift + 4] * c)
            check(got == (mf.round_saturate(exact.real), mf.round_saturate(exact.imag)), f"shift {shift}")
        check(on == probe.symbols[n].beats[4 * hyp + (pair >> 2)][2][pair & 3], "on-time equals the sent beat")
    probe = mf.MatchedFilter(2)
    for j in range(4 * 40):
        probe.sample(i[j], q[j], j % 4, (j // 4) % 2)
    check(probe.request(20, 0, 0, 0) is None and len(probe.dropped) == 1, "overwritten symbol dropped")


@test
def mf_blank_marks():
    # one flagged sample at each place of symbol 5: its own symbol is marked,
    # and the results of symbol 4 (late sum) or 6 (early sum) at the edges
    for place in range(4):
        flagged = 20 + place
        model = mf.MatchedFilter(0)
        for n in range(48):
            model.sample(n, -n, n % 4, (n // 4) % 2, n == flagged)
        marks = [s.blank for s in model.symbols]
        check(marks == [int(k == 5) for k in range(12)], f"symbol marks, sample {flagged}: {marks}")
        for n in range(2, 9):
            model.request(model.symbols[n].sym_id, 0, 0, 0)
        reads = [int(4 * n - 1 <= flagged <= 4 * n + 4) for n in range(2, 9)]
        check(model.dec_marks == reads, f"decided marks, sample {flagged}: {model.dec_marks} against {reads}")

    # a commit clears the flags of the history, and the values stay as they are
    model = mf.MatchedFilter(0)
    for n in range(8):
        model.sample(n, n, n % 4, (n // 4) % 2, n == 7)
    model.commit()
    for n in range(12):
        model.sample(n, n, n % 4, (n // 4) % 2)
    model.request(model.symbols[2].sym_id, 0, 0, 0)
    check([s.blank for s in model.symbols] == [0, 1, 0, 0, 0] and model.dec_marks == [0],
          "no mark reaches across a commit")
    plain = mf.MatchedFilter(0)
    for n in range(12):
        plain.sample(n, n, n % 4, (n // 4) % 2)
    check(plain.symbols[0].beats == model.symbols[2].beats, "marks leave the correlations alone")


# ----------------------------------------------------------------------------
# Carrier NCO
# ----------------------------------------------------------------------------
@test
def nco_blank_pass():
    samples = {10 + 5 * j: (1000, -1000, j % 4, (j // 4) % 2, int(j in (3, 4, 9))) for j in range(16)}
    outputs, _ = nco.run(samples, 120)
    check([o[0] for o in outputs] == [10 + 5 * j + nco.OUTPUT_DELAY for j in range(16)], "fixed latency")
    check([o[5] for o in outputs] == [int(j in (3, 4, 9)) for j in range(16)], "flag travels with its sample")


@test
def nco_tables():
    check(nco.SINE[:3] == [402, 1206, 2009] and nco.SINE[62:] == [32745, 32765], "sine table")
    for pair, value in {0: -27, 1: -33, 2: -57, 3: -27}.items():
        check(nco.ramp_step(pair) == value, f"ramp of pair {pair}")


@test
def nco_derotation_bound():
    rng = np.random.default_rng(70)
    for _ in range(3000):
        i, q = (int(v) for v in rng.integers(-32768, 32768, size=2))
        theta = int(rng.integers(0, 1 << 32))
        yi, yq = nco.rotate(i, q, theta)
        ideal = (i + 1j * q) * np.exp(-2j * np.pi * theta / 2 ** 32)
        bound = abs(i + 1j * q) * np.sin(np.pi / 256) + 1
        if abs(ideal.real) < 32767 and abs(ideal.imag) < 32767:
            check(abs(yi - ideal.real) <= bound and abs(yq - ideal.imag) <= bound, f"bound at {theta}")


def tone_samples(freq, count, spacing=5, amplitude=6400):
    x = amplitude * np.exp(2j * np.pi * freq * np.arange(count))
    return {spacing * j: (int(round(x[j].real)), int(round(x[j].imag)), j % 4, (j // 4) % 2)
            for j in range(count)}


@test
def nco_latency_and_ramp():
    samples = {4 * j + 3: (10000, 0, j % 4, (j // 4) % 2) for j in range(40)}
    out, freq = nco.run(samples, 200, controls={0: nco.NcoControls(index_pair=2)})
    check([o[0] for o in out] == [4 * j + 9 for j in range(40)], "6-clock latency")
    check([o[3] for o in out] == [j % 4 for j in range(40)], "tags")
    angles = np.angle([complex(o[1], o[2]) for o in out])
    steps = np.angle(np.exp(1j * np.diff(angles[3:]))) / (2 * np.pi) * 256
    check(np.allclose(steps, 57, atol=1.01), "ramp of pair 2 removed, -57/256 per sample")
    check(np.all(freq == 0), "F stays zero with the loops open")


@test
def nco_freq_load():
    for offset in (0.005, -0.005):
        word = int(round(offset * 2 ** 32)) & nco.MASK32
        out, f = nco.run(tone_samples(offset, 400, spacing=5), 5 * 400 + 20, loads={3: word})
        check(f[3] == 0 and np.all(f[4:] == nco.to_signed32(word)), f"load of {offset}")
        angles = np.angle([complex(o[1], o[2]) for o in out[4:]])
        steps = np.angle(np.exp(1j * np.diff(angles))) / (2 * np.pi) * 256
        check(np.allclose(steps, 27, atol=1.01), f"tone at {offset} leaves the ramp alone")

    # load against a PLL increment, a hold and a clear in its update clock
    yon = {50: (20000, 3000)}
    pll = nco.NcoControls(pll_en=True)
    _, f = nco.run({}, 80, yon=yon, controls={0: pll})
    check(f[54] == (3000 << 14) >> pll.pll_ki_acq, "increment alone")
    _, f = nco.run({}, 80, yon=yon, controls={0: pll}, loads={53: 12345})
    check(f[53] == 0 and np.all(f[54:] == 12345), "load wins over the increment")
    _, f = nco.run({}, 80, controls={0: nco.NcoControls(freq_hold=True)}, loads={10: 0xFFFF0000})
    check(np.all(f[11:] == -65536), "load wins over the hold")
    _, f = nco.run({}, 80, clears=[10], loads={10: 777})
    check(np.all(f == 0), "clear wins over the load")


@test
def nco_pll_filter_exact():
    samples = tone_samples(0.0, 40)
    yon = {50: (20000, 3000), 90: (-5, -7), 130: (20000, 40000), 170: (100, -2000)}
    acquisition, tracking = nco.NcoControls(pll_en=True), nco.NcoControls(pll_en=True, gear=True)
    gears = {0: acquisition, 120: tracking}
    model = nco.Nco()
    expected_freq = 0
    expected_phase = 0
    ctl = gears[0]
    for c in range(220):
        ctl = gears.get(c, ctl)
        _, f = model.clock(samples.get(c), yon.get(c), False, ctl)
        # the first update after the rise of sync_gear keeps the acquisition
        # pair and takes the first step, (3, 10)
        d = c - 4
        if d in yon:
            e = nco.pll_error(*yon[d])
            expected_freq += (e << 14) >> (10 if d > 130 else acquisition.pll_ki_acq)
        check(f == expected_freq, f"F at clock {c}")
        if c - 2 in yon:
            d = c - 2
            kp = 3 if d > 130 else acquisition.pll_kp_acq
            expected_phase = (expected_phase + ((nco.pll_error(*yon[d]) << 14) >> kp)) & nco.MASK32
        check(model.phase == expected_phase, f"P at clock {c}")
    check(nco.pll_error(-5, -7) == -32767 and nco.pll_error(20000, 40000) == 32767, "fold and clamp")


def toward(start, target, steps):
    return start + max(-steps, min(steps, target - start))


def gear_run(controls, updates, spacing=10, first=20):
    """F and P increments of each PLL update, e = 3000, under controls per clock."""
    yon = {first + spacing * u: (20000, 3000) for u in range(updates)}
    model = nco.Nco()
    ctl = controls[0]
    freq, phase = [], []
    last_freq = last_phase = 0
    for c in range(first + spacing * updates + 8):
        ctl = controls.get(c, ctl)
        _, f = model.clock(None, yon.get(c), False, ctl)
        if c - 4 in yon:
            freq.append(f - last_freq)
            last_freq = f
        if c - 2 in yon:
            phase.append((model.phase - last_phase) & nco.MASK32)
            last_phase = model.phase
    return freq, phase


@test
def nco_pll_gear_steps():
    """kp one toward the tracking pair every 64 updates from the first update in TRACK, ki one on the
    first two steps and two after (carrier NCO, section 5.1)."""
    w = 3000 << 14
    spacing, first = 10, 20

    # reset shifts: both reach (6, 16) after 257 updates through (3, 10), (4, 11), (5, 13) and (6, 15)
    rise, updates = first + spacing * 3, 400
    freq, phase = gear_run({0: nco.NcoControls(pll_en=True), rise: nco.NcoControls(pll_en=True, gear=True)},
                           updates, spacing, first)
    path = [(2, 9), (3, 10), (4, 11), (5, 13), (6, 15), (6, 16)]
    for u in range(updates):
        kp, ki = (2, 9) if u < 4 else path[min(5, (u - 4) // 64 + 1)]
        check(freq[u] == w >> ki and phase[u] == w >> kp, f"update {u}: shifts {kp} {ki}")
    check(freq[3] == w >> 9 and freq[4] == w >> 10 and phase[4] == w >> 3, "first step with the first update")
    check(freq[3 + 192] == w >> 13 and freq[3 + 193] == w >> 15 and phase[3 + 193] == w >> 6,
          "kp at its tracking value from update 193")
    check(freq[3 + 256] == w >> 15 and freq[3 + 257] == w >> 16, "ki at its tracking value from update 257")

    # the unit case: kp 9 to 7 by one, ki 11 to 16 by one, one, two and one
    case = dict(pll_kp_acq=9, pll_ki_acq=11, pll_kp_trk=7, pll_ki_trk=16)
    freq, phase = gear_run({0: nco.NcoControls(pll_en=True, **case),
                            rise: nco.NcoControls(pll_en=True, gear=True, **case),
                            rise + spacing * 384: nco.NcoControls(pll_en=True, **case)}, 392, spacing, first)
    for u, (kp, ki) in ((3, (9, 11)), (4, (8, 12)), (67, (8, 12)), (68, (7, 13)), (131, (7, 13)), (132, (7, 15)),
                        (195, (7, 15)), (196, (7, 16)), (386, (7, 16)), (387, (9, 11))):
        check(freq[u] == w >> ki and phase[u] == w >> kp, f"unit case update {u}: shifts {kp} {ki}")

    # sync_gear falls after 100 updates and rises again: the acquisition pair at once, the count from zero
    fall, again = first + spacing * 100, first + spacing * 150
    freq, phase = gear_run({0: nco.NcoControls(pll_en=True), 1: nco.NcoControls(pll_en=True, gear=True),
                            fall: nco.NcoControls(pll_en=True),
                            again: nco.NcoControls(pll_en=True, gear=True)}, 300, spacing, first)
    check(freq[0] == w >> 9 and freq[1] == w >> 10 and freq[64] == w >> 10 and freq[65] == w >> 11
          and freq[99] == w >> 11, "first step with update 0, second with update 64")
    check(freq[100] == w >> 9 and phase[100] == w >> 2, "acquisition pair once sync_gear is low")
    check(freq[150] == w >> 9 and all(freq[u] == w >> 10 for u in range(151, 215)) and freq[215] == w >> 11,
          "count restarts at the rise")

    # clocks without pll_en are not updates
    pauses = {0: nco.NcoControls(pll_en=True), 1: nco.NcoControls(pll_en=True, gear=True)}
    for u in range(20, 40):
        pauses[first + spacing * u - 1] = nco.NcoControls(pll_en=False, gear=True)
        pauses[first + spacing * u + 1] = nco.NcoControls(pll_en=True, gear=True)
    freq, _ = gear_run(pauses, 120, spacing, first)
    check(freq[84] == w >> 10 and freq[85] == w >> 11, "updates counted with pll_en only")

    # a change of PLL_TRK in TRACK is followed from the next step on
    change = first + spacing * 260
    freq, phase = gear_run({0: nco.NcoControls(pll_en=True), 1: nco.NcoControls(pll_en=True, gear=True),
                            change: nco.NcoControls(pll_en=True, gear=True, pll_kp_trk=3, pll_ki_trk=12)},
                           480, spacing, first)
    check(phase[259] == w >> 6 and freq[259] == w >> 16, "five steps before the change")
    check(phase[321] == w >> 5 and phase[385] == w >> 4 and phase[449] == w >> 3 and phase[479] == w >> 3,
          "kp back down to 3")
    check(freq[320] == w >> 16 and freq[321] == w >> 14 and freq[385] == w >> 12 and freq[479] == w >> 12,
          "ki back down to 12 by two")

    # tentative depth 3: the gear pair starts from kp + 1 and ki + 2
    deep = {0: nco.NcoControls(pll_en=True, tent_depth=3), rise: nco.NcoControls(pll_en=True, gear=True, tent_depth=3)}
    freq, phase = gear_run(deep, 400, spacing, first)
    check(freq[0] == w >> 11 and phase[0] == w >> 3 and freq[3] == w >> 11 and phase[3] == w >> 3,
          "depth 3 before and just after the rise")
    check(phase[131] == w >> 5 and phase[132] == w >> 6 and freq[4] == w >> 12
          and freq[68] == w >> 13 and freq[131] == w >> 13 and freq[132] == w >> 15
          and freq[196] == w >> 16, "depth 3 steps to the tracking pair")
    held = {0: nco.NcoControls(pll_en=True, tent_depth=4, pll_kp_acq=31, pll_ki_acq=30),
            rise: nco.NcoControls(pll_en=True, gear=True, tent_depth=4, pll_kp_acq=31, pll_ki_acq=30)}
    freq, phase = gear_run(held, 80, spacing, first)
    check(phase[3] == w >> 31 and freq[3] == w >> 31 and phase[4] == w >> 30 and freq[4] == w >> 30,
          "held at 31 at depth 4, then stepping down")


@test
def nco_pll_gear_pair_walk():
    # with sync_gear high, the first update and every 64th after it step kp
    # one toward the tracking pair and ki one, one, two, two and one: (2, 9),
    # (3, 10), (4, 11), (5, 13), (6, 15), (6, 16)
    updates = 520
    yon = {40 + 20 * u: (20000, 1000 + (u % 7)) for u in range(updates)}
    fall = 40 + 20 * 500 - 5
    controls = {0: nco.NcoControls(pll_en=True), 30: nco.NcoControls(pll_en=True, gear=True),
                fall: nco.NcoControls(pll_en=True)}
    _, f = nco.run({}, 40 + 20 * updates + 10, yon=yon, controls=controls)
    expected = 0
    for u in range(updates):
        c = 40 + 20 * u
        if c < fall:
            steps = (u + 63) // 64
            kp, ki = min(2 + steps, 6), (9, 10, 11, 13, 15, 16)[min(steps, 5)]
        else:
            kp, ki = 2, 9
        expected += (nco.pll_error(*yon[c]) << 14) >> ki
        check(f[c + 4] == expected, f"F after update {u} (ki {ki})")
    model = nco.Nco()
    ctl = nco.NcoControls(pll_en=True, gear=True)
    for c in range(64 * 20 * 4):
        model.clock(None, (20000, 100) if c % 20 == 0 else None, False, ctl)
    check(model.gear == (6, 15), f"gear pair after 256 updates {model.gear}")
    for c in range(64 * 20):
        model.clock(None, (20000, 100) if c % 20 == 0 else None, False, ctl)
    check(model.gear == (6, 16), f"gear pair after 320 updates {model.gear}")
    # depth 3 or 4: the rise starts from the applied acquisition pair
    model = nco.Nco()
    deep = nco.NcoControls(pll_en=True, tent_depth=4)
    model.clock(None, None, False, deep)
    check(model.gear == (3, 11), "gear pair follows the applied acquisition pair")


@test
def nco_hold_clear_saturation():
    samples = tone_samples(0.0, 200)
    yon = {c: (1000, 32767) for c in range(30, 900, 20)}
    ctl = {0: nco.NcoControls(pll_en=True, pll_ki_acq=0), 500: nco.NcoControls(pll_en=True, pll_ki_acq=0, freq_hold=True)}
    out, f = nco.run(samples, 1000, yon=yon, controls=ctl)
    check(f.max() == 2 ** 31 - 1 and np.all(np.diff(f[:505]) >= 0), "F saturates without wrap")
    check(np.all(f[505:] == f[505]), "hold")
    out, f = nco.run(samples, 1000, yon=yon, clears=[700], controls=ctl)
    check(f[701] == 0 and np.all(f[701:] == 0), "clear, then hold keeps zero")


# ----------------------------------------------------------------------------
# Label rotation and trellis
# ----------------------------------------------------------------------------
@test
def ssp_constants_and_metrics():
    check(ssp.check_constants(), "shift-and-add and tilt constants")
    rng = np.random.default_rng(80)
    z_re = rng.integers(-90000, 90000, size=(20, 4, 4))
    z_im = rng.integers(-90000, 90000, size=(20, 4, 4))
    phases = 4 * rng.integers(0, 4, size=(20, 16)) + np.arange(16) // 4
    bm = ssp.branch_metrics(z_re, z_im, phases)
    z = z_re + 1j * z_im
    s, u = np.arange(64) // 4, np.arange(64) % 4
    exact = (z[:, s % 4, u] * np.exp(-2j * np.pi * phases[:, s] / 16)).real
    check(np.max(np.abs(bm - exact)) < 3, "metrics within rounding of Re[Z exp(-j 2 pi phi / 16)]")
    check(ssp.label_rotations(-131072, 0)[0][0] == -131071, "symmetric saturation")
    re, im = ssp.rotation_bank(z_re[0], z_im[0])
    rot_re, rot_im = ssp.label_rotations(z_re[0], z_im[0])
    for e in range(64):
        label, prev, u = e // 16, (e // 4) % 4, e % 4
        check(re[e] == rot_re[prev, u, label] and im[e] == rot_im[prev, u, label], f"bank entry {e}")


@test
def ssp_decided_rotation():
    rng = np.random.default_rng(81)
    for pair in range(3):
        step = 2 * np.pi * cpm.ramp_step(pair) / 256
        for _ in range(50):
            on, early, late = (tuple(int(v) for v in rng.integers(-60000, 60000, size=2)) for _ in range(3))
            phase = int(rng.integers(0, 16))
            y_on, y_e, y_l = ssp.decided(on, early, late, phase, pair)
            rot = np.exp(-2j * np.pi * phase / 16)
            for got, value, extra in ((y_on, on, 1), (y_e, early, np.exp(-1j * step)), (y_l, late, np.exp(1j * step))):
                exact = complex(*value) * rot * extra
                check(abs(got[0] - exact.real) < 4 and abs(got[1] - exact.imag) < 4, f"pair {pair}")


@test
def vit_chain_noise_free():
    for pair in cpm.INDEX_PAIRS:
        errors, bits = chain.run(pair, 40.0, 8000, seed=pair, block=1024, chunk=4)
        check(errors == 0, f"pair {pair}: {errors} errors")
    errors, bits = chain.run(0, 40.0, 8000, seed=3, block=1024, chunk=4, start=1)
    check(errors > bits // 10, "tag parity 1 at symbol 0 breaks hypothesis A")


def unit_chain(pair, count, seed, ebn0=None, hyp_sel=0):
    """MF, SSP and VIT models symbol by symbol, both hypotheses."""
    rng = np.random.default_rng(seed)
    data = cpm.random_symbols(count, rng)
    offset = -chain.carrier_constant(pair, 0)
    i, q, phase, parity = stimulus.derotated_samples(data, pair, 0, chain.AMPLITUDE, ebn0, rng, phase=offset)
    matched = mf.MatchedFilter(pair)
    for a, b, c, d in zip(i, q, phase, parity):
        matched.sample(a, b, c, d)
    model = vit.Viterbi(index_pair=pair, hyp_sel=hyp_sel, res_window=32)
    for symbol in matched.symbols:
        for hyp in (hyp_sel, 1 - hyp_sel):
            beats = symbol.beats[4 * hyp:4 * hyp + 4]
            z_re = np.array([[v[0] for v in beat[2]] for beat in beats])
            z_im = np.array([[v[1] for v in beat[2]] for beat in beats])
            bm = ssp.branch_metrics(z_re, z_im, model.trellis[hyp].phase[0])
            model.metrics(hyp, symbol.sym_id, bm)
    return data, model


@test
def vit_unit_model():
    data, model = unit_chain(0, 400, 90)
    decoded = np.array(model.decoded)
    check(len(decoded) == 32 * ((400 - 64 - 31 + 31) // 32) and np.array_equal(decoded, data[:len(decoded)]),
          "block traceback decodes from the first symbol")
    check(all(w == 0 and m < 0 for w, m in model.reports), "resolver favours hypothesis A")
    k = cpm.index_sequence(0, 400, 0)
    for n, (tag, pair, phase, hyp) in enumerate(model.tentative):
        if n >= 10:
            check(tag == n % 256 and pair == 4 * data[n - 1] + data[n], f"tentative pair at {n}")
            check(phase == np.sum(k[:n - 1] * data[:n - 1]) % 16, f"tentative phase at {n}")
    check(max(model.spreads) <= vit.SPREAD_BOUND, "metric spread bound")
    data, model = unit_chain(2, 300, 91, ebn0=3.0)
    check(max(model.spreads) <= vit.SPREAD_BOUND, "metric spread bound with noise")
    check(all(np.all(t.phase % 4 == np.arange(16) // 4) for t in model.trellis), "phase low bits equal label")


@test
def vit_compare_after_lost_symbols():
    # runs of up to five even label steps, as lost symbols leave them, with
    # branch metrics that favour the branches out of the best few states:
    # the spread stays within (d + 2) R, d the run of even steps, and the
    # 22-bit modulo compare keeps the survivors of an unwrapped trellis
    span = (1 << 18) - 1
    for pair, (odd, even) in ((0, (5, 4)), (1, (5, 6)), (2, (9, 10))):
        steps = []
        for run in (1, 2, 3, 4, 5):
            steps += [odd] + [even] * run
        for favoured in (1, 4, 8):
            trellises = {bits: vit.Trellis(1) for bits in (vit.METRIC_BITS, 40)}
            decisions = {bits: [] for bits in trellises}
            worst = 0
            run = 0
            saved = vit.MOD, vit.HALF
            try:
                for k in steps:
                    order = np.argsort(-trellises[40].metric[0], kind="stable")
                    good = np.zeros(16, dtype=bool)
                    good[order[:favoured]] = True
                    bm = np.where(np.repeat(good, 4), (1 << 17) - 1, -(1 << 17))[None, :]
                    for bits, trellis in trellises.items():
                        vit.MOD, vit.HALF = 1 << bits, 1 << (bits - 1)
                        decisions[bits].append(trellis.acs(bm, k).decision)
                    vit.MOD, vit.HALF = 1 << 40, 1 << 39
                    run = run + 1 if k == even else 0
                    spread = int(trellises[40].spread()[0])
                    worst = max(worst, spread)
                    check(spread <= (run + 2) * span, f"pair {pair}: spread {spread} after {run} even steps")
            finally:
                vit.MOD, vit.HALF = saved
            same = all(np.array_equal(x, y) for x, y in zip(decisions[vit.METRIC_BITS], decisions[40]))
            check(same, f"pair {pair}, {favoured} favoured: a compare differs from the unwrapped trellis")
    check(8 * span < 1 << (vit.METRIC_BITS - 1), "8R below half the modulus")


# ----------------------------------------------------------------------------
# Acquisition controller
# ----------------------------------------------------------------------------
TRUE_COARSE = 5
TRUE_FINE = 9


def firm_report(model, good=True):
    """Lead of the selected hypothesis well past the switch margin, or a weak one."""
    if not good:
        return (model.hyp, 2000 if model.hyp else -2000)
    return (model.hyp, 30000 if model.hyp else -30000)


def sync_walk(target, best_hyp, symbols, drop=None, regs=None, timing=None, report=None, contrasts=None,
              dwells=(8, 16), wrong_hyp=0, marked=None, increments=None, drift=0, hunt=None,
              frame_locked=None, quiet=False):
    """Synthetic symbol strobes every 20 clocks, the coarse peak at one phase.
    marked(symbol) gives the blank mark of a symbol, increments(symbol, model)
    the verify increments in TRACK, and drift moves the NCO frequency by that
    much per symbol in PLL and VERIFY. With quiet every decided symbol of
    TRACK carries a blank mark of its own, which sets the quiet flag of the
    loss statistic and leaves the increments unmarked."""
    regs = regs or sync.SyncRegs(pll_dwell=20, verify_win=64)
    report = report or (lambda symbol, model, good: firm_report(model, good))
    model = sync.Sync()
    slips = 0
    coarse = []

    def answer(mode, hyp_sel):
        if mode == sync.MODE_FINE:
            return (TRUE_FINE, hyp_sel, 20000)
        coarse.append(slips)
        if contrasts:
            return (len(coarse), best_hyp, contrasts[len(coarse) - 1])
        if slips % 4 == target:
            return (TRUE_COARSE, best_hyp, 50000)
        return (slips % 3 + 1, 1 - best_hyp, 5000 - 100 * slips)

    stub = sync.SearchStub(dwells[0], dwells[1], answer)
    trace = []
    out_mode = [sync.MODE_OFF, 0]
    decided = walk_symbols(symbols)
    nco_level = [0]
    for c in range(20 * symbols):
        inputs = sync.SyncInputs()
        symbol = c // 20
        good = not (drop and drop[0] <= symbol < drop[1])
        inputs.tick = c % 20 == 5
        inputs.done = stub.done(c)
        mark = bool(marked and marked(symbol))
        if c % 20 == 3:
            inputs.rot = (symbol % 256, int(mark))
        if c % 20 == 9:
            late = timing(symbol) if timing else 3000
            pair = 4 * int(decided[symbol]) + int(decided[symbol + 1])
            inputs.dec = (25600, 100, 3000, late, 0, 0, pair) if good else (-2000, 5000, 3000, 9000, 700, -300, pair)
            inputs.dec_blank = mark or (quiet and model.state == sync.TRACK)
        if c % 20 == 11:
            inputs.metric = 20000 if good else -500
            inputs.metric_id = symbol % 256
        if c % 20 == 13 and symbol % 64 == 63:
            inputs.res = report(symbol, model, good)
        if c % 20 == 15 and out_mode[0] == sync.MODE_VERIFY:
            right = good and out_mode[1] == best_hyp ^ int(target < 3) ^ wrong_hyp
            inputs.inc = (regs.verify_peak + 200, regs.verify_res + 200) if right else (0, -2000)
            if increments and model.state == sync.TRACK:
                inputs.inc = increments(symbol, model)
            inputs.inc_blank = mark
        if c % 20 == 0 and model.state in (sync.PLL, sync.VERIFY):
            nco_level[0] += drift
        inputs.freq = nco_level[0]
        inputs.hunt_long = bool(hunt and hunt(symbol, model))
        inputs.frame_locked = bool(frame_locked and frame_locked(symbol))
        out = model.clock(inputs, regs)
        stub.observe(c, inputs.tick, out)
        # the NCO follows each load and nothing else
        if out["freq_load"]:
            nco_level[0] = out["freq_word"]
        if out["srch_start"]:
            out_mode = [out["srch_mode"], out["hyp_sel"]]
        slips += out["slip"]
        trace.append(out)
    return trace


def walk_symbols(symbols, seed=77):
    """Decided symbols of the walk, U(n-1) at index n."""
    return np.random.default_rng(seed).integers(0, 4, size=symbols + 1)


def expected_timing(trace, regs, timing, marked=lambda n: False):
    """I and the correction after every strobe of sync_walk, from the loops
    chapter: error against the running mean R of Y_on at the pair's scale,
    zero where the gate on runs of repeated U(n-2) closes or the symbol is
    marked. In the tracking gear such a strobe steps on the coasting mean M
    of I, which copies I while the gear is low and takes an open strobe
    while the closed-strobe count is below 8."""
    decided = walk_symbols(len(trace) // 20)
    scale = {0: 14, 1: 15, 2: 16, 3: 14}[regs.index_pair]
    ref = [0, 0]
    run, kept = 0, 0
    integ = 0
    mean, shift, count, closed = 0, 6, 0, 31
    last = 0
    expected = {}
    for c in range(9, len(trace) - 10, 20):
        n = c // 20
        d_re = timing(n) - 3000
        e = max(-32767, min(32767, (d_re * ref[0]) >> scale))
        run = min(run + 1, 7) if decided[n + 1] == kept else 0
        kept = int(decided[n])
        shut = bool(regs.tim_info_en and run >= regs.tim_info_run) or marked(n)
        if shut:
            e = 0
        k = regs.tim_info_shift
        ref = [ref[0] + ((25600 - ref[0]) >> k), ref[1] + ((100 - ref[1]) >> k)]
        # the mean copies I in every clock with the gear low
        low = [t for t in range(last, c + 1) if not trace[t]["gear"]]
        if low:
            mean, shift, count, closed = trace[low[-1]]["timing_int"] << 6, 6, 0, 31
        last = c + 1
        if trace[c]["state"] in sync.TIMING_RUNS:
            gear = trace[c]["gear"]
            ki, kp = (regs.tim_ki_trk, regs.tim_kp_trk) if gear else (regs.tim_ki_acq, regs.tim_kp_acq)
            integ = sync.sat(integ + ((e << 14) >> ki), 26)
            base = integ
            if gear and shut:
                base = mean >> 6
                closed = min(closed + 4, 31)
            elif gear:
                if closed < 8:
                    mean += ((integ << 6) - mean) >> shift
                    if shift < 12:
                        shift, count = (shift + 1, 0) if count == (1 << shift) - 1 else (shift, count + 1)
                closed = max(closed - 1, 0)
            expected[c] = (integ, sync.sat(base + ((e << 14) >> kp), 26), e)
    return expected


def state_changes(trace):
    states = [t["state"] for t in trace]
    return [(i // 20, sync.STATE_NAMES[states[i]]) for i in range(1, len(states)) if states[i] != states[i - 1]]


def search_length(best, dwell=8):
    # At 20 clocks per symbol srch_done comes 32 clocks after the last tick of
    # a dwell, so the symbol in between is lost to dwells 1 to 3.
    return 4 * (sync.SRCH_GUARD + dwell) + 3 + (best + 1) % 4 + 1


def fine_length(dwell=16):
    # The bank of the tick that enters FINE comes in the clock of the fine
    # start and is not used, so at 20 clocks per symbol FINE holds one tick more.
    return sync.SRCH_GUARD + dwell + 1


def expected_loads(regs, coarse=TRUE_COARSE, fine=TRUE_FINE):
    word = sync.coarse_word(coarse, regs.coarse_step)
    return [sync.signed32(word), sync.signed32(sync.fine_word(word, fine, regs.fine_step))]


@test
def sync_walk_to_track():
    regs = sync.SyncRegs(pll_dwell=20, verify_win=64)
    for target, best_hyp in ((0, 0), (2, 1), (3, 1)):
        trace = sync_walk(target, best_hyp, 400, regs=regs)
        search = search_length(target)
        fine = search + fine_length()
        expected = [(0, "SEARCH"), (search, "FINE"), (fine, "PLL"), (fine + 20, "VERIFY"), (fine + 84, "TRACK")]
        check(state_changes(trace) == expected, f"walk {target} {best_hyp}: {state_changes(trace)}")
        check(sum(t["slip"] for t in trace) == 3 + (target + 1) % 4, "slips")
        hyp = best_hyp ^ int(target < 3)
        check(trace[-1]["hyp_sel"] == hyp and trace[-1]["out_en"] == 1, "hypothesis and output")
        check(sum(t["ev_lock"] for t in trace) == 1 and sum(t["loop_clear"] for t in trace) == 1, "events")
        loads = expected_loads(regs)
        check([t["freq_word"] for t in trace if t["freq_load"]] == loads + loads[1:], "frequency loads")
        starts = [(t["state"], t["srch_mode"]) for t in trace if t["srch_start"]]
        check(starts == [(sync.SEARCH, 1)] * 4 + [(sync.FINE, 2), (sync.PLL, 3)], f"search starts {starts}")
        check(all(t["srch_mode"] == sync.DECODE[t["state"]][0] for t in trace), "grid decoded from the state")
        load = [c for c, t in enumerate(trace) if t["freq_load"]]
        check(trace[load[0]]["state"] == sync.FINE and trace[load[0] - 1]["state"] == sync.SEARCH, "coarse load")
        check(trace[load[1]]["state"] == sync.PLL and trace[load[1] - 1]["state"] == sync.FINE, "fine load")


@test
def sync_search_contrast_order():
    # signed contrasts, the tie keeps the earlier dwell
    regs = sync.SyncRegs(pll_dwell=20, verify_win=64)
    trace = sync_walk(0, 1, 200, regs=regs, contrasts=[-500, -300, -300, -1000])
    check(sum(t["slip"] for t in trace) == 3 + 2, "returns to dwell 1")
    check([t["freq_word"] for t in trace if t["freq_load"]][0] == sync.signed32(sync.coarse_word(2, 393)),
          "index of dwell 1")
    fine = [t for t in trace if t["state"] == sync.FINE]
    check(fine and fine[0]["hyp_sel"] == 0, "hypothesis inverted below dwell 3")


@test
def sync_hypothesis_switch():
    # the search leaves hypothesis 0 (dwell 3), the stream wants hypothesis 1
    def strong_at(first):
        def report(symbol, model, good):
            if symbol >= first and model.hyp == 0:
                return (1, 30000)
            return firm_report(model)
        return report

    regs = sync.SyncRegs(pll_dwell=100, verify_win=128)
    search = search_length(3)
    fine = search + fine_length()
    long_fine = search + fine_length(64)
    trace = sync_walk(3, 0, 800, regs=regs, report=strong_at(search), dwells=(8, 64), wrong_hyp=1)
    changes = state_changes(trace)
    check(changes[:3] == [(0, "SEARCH"), (search, "FINE"), (long_fine, "PLL")],
          f"strong report in FINE: {changes[:3]}")
    in_fine = [c for c, t in enumerate(trace) if t["state"] == sync.FINE]
    check(all(trace[c]["hyp_sel"] == 0 for c in in_fine), "no switch in FINE")
    report = 20 * 127 + 13
    check(trace[report]["trl_lock"] == 1 and all(trace[c]["trl_lock"] == 0 for c in range(report + 4, in_fine[-1])),
          "resolver flag cleared in FINE")
    check(trace[-1]["hyp_sel"] == 1 and trace[-1]["state"] == sync.TRACK, "switched in PLL afterwards")

    trace = sync_walk(3, 0, 700, regs=regs, report=strong_at(127), wrong_hyp=1)
    changes = state_changes(trace)
    check(changes[2:4] == [(fine, "PLL"), (fine + 100, "VERIFY")], f"switch in PLL keeps the dwell: {changes[2:4]}")
    check(trace[20 * 128]["hyp_sel"] == 1 and trace[-1]["hyp_sel"] == 1, "switched in PLL")

    trace = sync_walk(3, 0, 900, regs=regs, report=strong_at(fine + 100), wrong_hyp=1)
    changes = state_changes(trace)
    switch = [s for s in range(fine + 100, 900) if s % 64 == 63][0]
    check(changes[3:5] == [(fine + 100, "VERIFY"), (switch + 128, "TRACK")],
          f"switch in VERIFY restarts the window: {changes[3:5]}")
    check(trace[20 * (switch + 1)]["hyp_sel"] == 1 and trace[-1]["state"] == sync.TRACK, "switched in VERIFY")


@test
def sync_loss_and_relock():
    trace = sync_walk(1, 0, 2400, drop=(1500, 2000))
    changes = state_changes(trace)
    check([name for _, name in changes] == ["SEARCH", "FINE", "PLL", "VERIFY", "TRACK", "LOST", "TRACK"], str(changes))
    lost_at, relock_at = changes[5][0], changes[6][0]
    check(lost_at - 1500 <= 128 + 2 and relock_at - 2000 <= 3 * 64 + 2, f"lost {lost_at}, relock {relock_at}")
    lost = [t for t in trace[20 * lost_at + 40:20 * relock_at] if t["state"] == sync.LOST]
    check(all(t["freq_hold"] and t["lost"] and t["pll_en"] and not t["out_en"] for t in lost), "LOST controls")


@test
def sync_verify_drift():
    # verify window of 64 ticks: a frequency moving by 20,000 LSB per tick
    # restarts the window once and enters TRACK after two windows; at 4,000
    # the first window passes
    regs = sync.SyncRegs(pll_dwell=20, verify_win=64)
    fine = search_length(1) + fine_length()
    changes = state_changes(sync_walk(1, 0, 900, regs=regs, drift=20000))
    check(changes[3:5] == [(fine + 20, "VERIFY"), (fine + 20 + 128, "TRACK")], f"drifting: {changes[3:5]}")
    changes = state_changes(sync_walk(1, 0, 900, regs=regs, drift=4000))
    check(changes[3:5] == [(fine + 20, "VERIFY"), (fine + 20 + 64, "TRACK")], f"slow drift: {changes[3:5]}")
    # a strong report after the restart fails the round
    def strong_late(symbol, model, good):
        if model.state == sync.VERIFY and model.restarted:
            return (1 - model.hyp, 30000 if model.hyp == 0 else -30000)
        return firm_report(model)
    changes = state_changes(sync_walk(1, 0, 900, regs=regs, drift=20000, report=strong_late))
    check(changes[4][1] == "SEARCH" and changes[4][0] < fine + 20 + 128, f"strong report after the restart: {changes[3:5]}")


@test
def sync_track_loss_clip():
    # one increment per part far above the clip holds a span up only
    # without the clip; one far below it does not pull a good span down
    regs = sync.SyncRegs(pll_dwell=20, verify_win=64)
    total = regs.verify_peak + regs.verify_res
    level = total * regs.hold_level >> 4
    high = lambda n, model: ((4 * total + 5000, 0) if n % 32 == 0 else (level - 100, 0))
    low = lambda n, model: ((-4 * total - 5000, 0) if n % 32 == 0 else (level + 110, 0))
    plain = state_changes(sync_walk(1, 0, 900))
    track = plain[4][0]
    changes = state_changes(sync_walk(1, 0, 900, increments=high, quiet=True))
    check(changes[4] == plain[4] and changes[5][1] == "LOST" and track + 192 <= changes[5][0] <= track + 200,
          f"clipped high increments: {changes[4:6]}")
    changes = state_changes(sync_walk(1, 0, track + 420, increments=low, quiet=True))
    check(changes[-1] == plain[4], f"clipped low increments: {changes[4:]}")
    # without the clip the first would hold: 6 parts of 31 (level - 100) and one of 4(P + Q) + 5,000
    check(31 * -100 + 4 * total + 5000 - level > 0, "the case needs the clip")


@test
def sync_timing_loop_exact():
    regs = sync.SyncRegs(pll_dwell=20, verify_win=64)
    timing = lambda n: 3000 + 37 * (n % 5) - 40
    trace = sync_walk(0, 0, 200, regs=regs, timing=timing)
    expected = expected_timing(trace, regs, timing)
    for c, (integ, corr, _) in expected.items():
        check(trace[c + sync.LOOP_DELAY]["timing_int"] == integ, f"I at {c + sync.LOOP_DELAY}")
        check(trace[c + sync.LOOP_DELAY - 1]["timing_int"] != integ or trace[c - 11]["timing_int"] == integ,
              f"I early at {c + sync.LOOP_DELAY - 1}")
        check(trace[c + sync.LOOP_DELAY + 1]["timing_corr"] == corr, f"corr at {c + sync.LOOP_DELAY + 1}")
    check(sum(1 for _, _, e in expected.values() if e == 0) < len(expected) // 4, "gate mostly open")


@test
def sync_timing_reference():
    regs = sync.SyncRegs()
    # R starts at zero and moves by floor((Y_on - R) / 2^k)
    ref = [0, 0]
    detector = sync.TimingDetector()
    rng = np.random.default_rng(81)
    for n in range(200):
        yon = (int(rng.integers(-30000, 30000)), int(rng.integers(-30000, 30000)))
        early = (int(rng.integers(-30000, 30000)), int(rng.integers(-30000, 30000)))
        late = (int(rng.integers(-30000, 30000)), int(rng.integers(-30000, 30000)))
        e = detector.strobe((yon[0], yon[1], early[0], late[0], early[1], late[1], 6), regs)
        product = (late[0] - early[0]) * ref[0] + (late[1] - early[1]) * ref[1]
        want = 0 if detector.gated else max(-32767, min(32767, product // 2 ** 14))
        check(e == want, f"strobe {n}: {e} against {want}")
        ref = [ref[0] + (yon[0] - ref[0]) // 8, ref[1] + (yon[1] - ref[1]) // 8]
        check(list(detector.reference) == ref, f"reference after strobe {n}")
        check(max(abs(v) for v in ref) <= 30000, "R within the range of Y_on")
    # a static carrier phase turns R with Y_on, so the error does not change
    for angle in (0.0, 0.4, -0.7):
        detector = sync.TimingDetector()
        turn = np.exp(1j * angle)
        yon, early, late = 25600 * turn, (20000 + 1000j) * turn, (21500 + 1000j) * turn
        for _ in range(60):
            e = detector.strobe((round(yon.real), round(yon.imag), round(early.real), round(late.real),
                                 round(early.imag), round(late.imag), 6), regs)
        check(abs(e - 1500 * 25600 / 16384) < 3, f"phase {angle}: error {e}")
    # the error scale halves from pair to pair, 2^-14, 2^-15 and 2^-16
    for pair, scale in ((0, 14), (1, 15), (2, 16), (3, 14)):
        detector = sync.TimingDetector()
        detector.reference = (20000, -10000)
        e = detector.strobe((0, 0, 1000, 5000, 300, -700, 6), sync.SyncRegs(index_pair=pair))
        check(e == (4000 * 20000 + (-1000) * (-10000)) >> scale, f"pair {pair}: error {e}")
    # a marked strobe gives zero and still moves R and the run count
    detector = sync.TimingDetector()
    detector.reference = (20000, 0)
    check(detector.strobe((8000, 0, 1000, 5000, 0, 0, 6), regs, marked=True) == 0
          and detector.reference == (20000 + (8000 - 20000) // 8, 0), "marked strobe")


@test
def sync_information_gate():
    regs = sync.SyncRegs()

    def gates(symbols, run=2, enable=1, prefix=(0, 3, 1, 0, 3)):
        regs = sync.SyncRegs(tim_info_run=run, tim_info_en=enable)
        detector = sync.TimingDetector()
        sequence = list(prefix) + list(symbols)
        closed = []
        for n in range(1, len(sequence)):
            detector.strobe((25600, 0, 0, 0, 0, 0, 4 * sequence[n - 1] + sequence[n]), regs)
            closed.append(detector.gated)
        return closed[len(prefix) - 1:]

    # constant and alternating stretches close from their fourth symbol,
    # the fill (a, b, -a, -b) never
    for name, stretch in (("constant", [2] * 40), ("alternating", [1, 2] * 20), ("fill", [2, 3, 1, 0] * 10)):
        closed = gates(stretch)
        if name == "fill":
            check(not any(closed), "fill keeps the gate open")
        else:
            check(closed == [False] * 3 + [True] * 37, f"{name}: {closed[:6]}")
    # the first varying symbol opens the gate again
    closed = gates([2] * 10 + [0, 3, 1])
    check(closed[10:] == [False] * 3, f"varying symbols after a constant stretch: {closed[9:]}")
    # run settings 0, 1 and 7, and the gate disabled
    check(all(gates([2, 3, 1, 0] * 5, run=0)), "run setting 0 closes every strobe")
    check(gates([2] * 12, run=1) == [False] * 2 + [True] * 10, "run setting 1")
    check(gates([2] * 12, run=7) == [False] * 8 + [True] * 4, "run setting 7")
    check(not any(gates([2] * 12, enable=0)), "gate disabled")
    # random data closes 1/16 of the strobes
    rng = np.random.default_rng(82)
    closed = gates(list(rng.integers(0, 4, size=16000)))
    check(abs(np.mean(closed) - 1 / 16) < 0.01, f"random data: {np.mean(closed):.4f} closed")
    # the sync pattern opens from its fourth symbol, after a periodic payload too
    cfg = fs.config_from_registers()
    pattern = [int(u) for u in stimulus.bits_to_symbols(np.array(stimulus.pattern_bits(cfg)), cfg)]
    for payload in ([2] * 20, [1, 2] * 10, list(rng.integers(0, 4, size=20))):
        closed = gates(payload + pattern)
        check(not any(closed[len(payload) + 3:]), f"pattern after {payload[:4]}: {closed[len(payload):]}")


@test
def sync_marked_symbols():
    # a marked symbol gives the timing loop a zero error: I holds and the
    # correction falls back to I, in the tracking gear to the mean of I
    regs = sync.SyncRegs(pll_dwell=20, verify_win=64)
    marked = lambda n: n % 7 == 3 or 150 <= n < 168
    timing = lambda n: 3000 + 37 * (n % 5) - 40
    trace = sync_walk(0, 0, 240, regs=regs, timing=timing, marked=marked)
    expected = expected_timing(trace, regs, timing, marked)
    for c, (integ, corr, _) in expected.items():
        check(trace[c + sync.LOOP_DELAY]["timing_int"] == integ, f"I at {c + sync.LOOP_DELAY}")
        check(trace[c + sync.LOOP_DELAY + 1]["timing_corr"] == corr, f"corr at {c + sync.LOOP_DELAY + 1}")
        if marked(c // 20) and not trace[c]["gear"]:
            check(corr == integ, f"p cleared by the marked symbol at {c}")
    check(len(expected) > 100, f"{len(expected)} symbols taken")
    coasting = [c for c, (integ, corr, _) in expected.items() if trace[c]["gear"] and marked(c // 20) and corr != integ]
    check(len(coasting) > 4, f"{len(coasting)} marked symbols of TRACK step on a mean apart from I")

    # a dropout whose symbols are all marked leaves the locks, the verify
    # window and TRACK as they were
    plain = state_changes(sync_walk(1, 0, 1200))
    masked = sync_walk(1, 0, 1200, drop=(300, 1100), marked=lambda n: 300 <= n < 1100)
    check(state_changes(masked) == plain, f"marked dropout: {state_changes(masked)} against {plain}")
    check(all(t["car_lock"] and t["tim_lock"] and t["trl_lock"] for t in masked[20 * 600:]), "locks held")
    unmarked = state_changes(sync_walk(1, 0, 1200, drop=(300, 1100)))
    check(unmarked != plain, "the same dropout unmarked changes the states")


@test
def qm_marked_symbols():
    rng = np.random.default_rng(71)
    y_re = rng.integers(20000, 30000, size=400)
    y_im = rng.integers(-3000, 3000, size=400)
    marks = np.zeros(400, dtype=bool)
    marks[[3, 4, 5, 100, 255, 256]] = True
    loud_re, loud_im = y_re.copy(), y_im.copy()
    loud_re[marks], loud_im[marks] = -131072, 131071
    sums, end = qm.marked_window(loud_re, loud_im, marks, 8)
    check(end == 256 + 6, f"a window of 2^8 unmarked symbols ends at {end}")
    check(sums == qm.window_sums(y_re[~marks][:256], y_im[~marks][:256]), "marked symbols left out of both moments")
    check(qm.marked_window(y_re, y_im, np.ones(400, dtype=bool), 8) is None, "no window without unmarked symbols")


# ----------------------------------------------------------------------------
# Vector files
# ----------------------------------------------------------------------------
@test
def vectors_replay():
    """A generated input file replayed alone gives the same outputs."""
    script = os.path.join(os.path.dirname(os.path.abspath(__file__)), "gen_vectors.py")
    for unit, outputs in (("fs", ["fs_bytes.txt", "fs_state.txt"]), ("in", ["in_w16_out.txt"])):
        with tempfile.TemporaryDirectory() as first, tempfile.TemporaryDirectory() as second:
            subprocess.run([sys.executable, "-B", script, "--unit", unit, "--out", first, "--length", "2000"],
                           check=True, capture_output=True)
            source = os.path.join(first, "in_w16_in.txt" if unit == "in" else unit + "_in.txt")
            subprocess.run([sys.executable, "-B", script, "--unit", unit, "--out", second, "--input", source],
                           check=True, capture_output=True)
            for name in outputs:
                with open(os.path.join(first, name)) as a, open(os.path.join(second, name)) as b:
                    check(a.read() == b.read(), f"{unit} {name}")



@test
def vectors_in_clipped():
    """The input streams blank a clipped burst on both halves and pass every
    stretch held on one half, at each width."""
    import gen_vectors
    count = 20000
    reset = conditioner.settings_from_registers()
    with tempfile.TemporaryDirectory() as folder:
        for path in gen_vectors.GENERATORS["in"](folder, 1, count):
            gen_vectors.REPLAYS["in"](path, folder)
            blank = [int(row[2]) for row in gen_vectors.read_lines(path.replace("_in.txt", "_out.txt"))]
            name = os.path.basename(path)
            check(len(blank) == count, f"{name}: {len(blank)} samples")
            burst = int(0.60 * count)
            check(sum(blank[burst:burst + 50]) >= 40, f"{name}: clipped burst at {burst} not blanked")
            for where, lead, size, _ in gen_vectors.IN_ONE_RAIL:
                start = int(where * count)
                check(not any(blank[start - 8:start + lead + size + 8]), f"{name}: one-half stretch at {start} blanked")
            for where, size, value in gen_vectors.IN_AT_THRESHOLD:
                start = int(where * count)
                expected = size - reset.clip_run + 1 + reset.imp_hold if value == 0x7FF0 else 0
                check(sum(blank[start:start + size + 8]) == expected, f"{name}: stretch at {value:#x}")


# ----------------------------------------------------------------------------
# Acquisition controller: loss statistic and frequency check
# ----------------------------------------------------------------------------
def acq_walk(symbols, regs=None, increments=None, level=None, report=None, drop=None, settings=None, right_hyp=1,
             quiet=False):
    """The walk of sync_walk (coarse peak at phase 1, hypothesis 0) with hooks.

    increments(symbol, state, right) gives the verify increment or None for
    the default, level(symbol, state, loaded) the NCO frequency, which
    otherwise follows each load, and settings(clock) the registers of a
    clock or None for regs. With quiet every decided symbol of TRACK
    carries a blank mark, as in sync_walk.
    """
    regs = regs or sync.SyncRegs(pll_dwell=20, verify_win=64)
    report = report or (lambda symbol, model, good: firm_report(model, good))
    model = sync.Sync()
    slips = 0

    def answer(mode, hyp_sel):
        if mode == sync.MODE_FINE:
            return (TRUE_FINE, hyp_sel, 20000)
        if slips % 4 == 1:
            return (TRUE_COARSE, 0, 50000)
        return (slips % 3 + 1, 1, 5000 - 100 * slips)

    stub = sync.SearchStub(8, 16, answer)
    trace = []
    grid = [sync.MODE_OFF, 0]
    loaded = 0
    for c in range(20 * symbols):
        symbol = c // 20
        good = not (drop and drop[0] <= symbol < drop[1])
        clock_regs = (settings(c) if settings else None) or regs
        inputs = sync.SyncInputs()
        inputs.tick = c % 20 == 5
        inputs.done = stub.done(c)
        if c % 20 == 9:
            # decided symbols of period three, which keep the information gate open
            pair = 4 * ((symbol + 2) % 3) + symbol % 3
            # an on-time magnitude estimate of exactly the reference of pair 0,
            # so that the threshold scale stays at 1.0 in TRACK
            inputs.dec = (25328, 100, 3000, 3000, 0, 0, pair) if good else (-2000, 5000, 3000, 9000, 0, 0, pair)
            inputs.dec_blank = quiet and model.state == sync.TRACK
        if c % 20 == 11:
            inputs.metric = 20000 if good else -500
        if c % 20 == 13 and symbol % 64 == 63:
            inputs.res = report(symbol, model, good)
        if c % 20 == 15 and grid[0] == sync.MODE_VERIFY:
            right = good and grid[1] == right_hyp
            inputs.inc = increments(symbol, model.state, right) if increments else None
            if inputs.inc is None:
                inputs.inc = (regs.verify_peak + 200, regs.verify_res + 200) if right else (0, -2000)
        inputs.freq = level(symbol, model.state, loaded) if level else loaded
        out = model.clock(inputs, clock_regs)
        out["nco"] = inputs.freq
        stub.observe(c, inputs.tick, out)
        if out["freq_load"]:
            loaded = out["freq_word"]
        if out["srch_start"]:
            grid = [out["srch_mode"], out["hyp_sel"]]
        slips += out["slip"]
        trace.append(out)
    return trace


def entries(trace, state):
    """Clocks of every entry to a state."""
    return [c for c in range(1, len(trace)) if trace[c]["state"] == state and trace[c - 1]["state"] != state]


def track_pattern(regs, others, single, every=32):
    """In TRACK one increment of sum single per part, the others of sum others."""
    def increments(symbol, state, right):
        if state != sync.TRACK:
            return None
        total = single if symbol % every == 0 else others
        return (regs.verify_peak, total - regs.verify_peak)
    return increments


@test
def sync_loss_clip():
    """Loss increments clipped to 4(P + Q) less T (loops chapter, section 4.5, track_loss_clip)."""
    # the unit case: P = 320, Q = 384, k = 7
    regs = sync.SyncRegs(pll_dwell=20, verify_win=64, verify_res=384, hold_level=7)
    limit, level = 4 * (320 + 384), (320 + 384) * 7 >> 4
    track = entries(acq_walk(700, regs), sync.TRACK)[0]
    trace = acq_walk(track // 20 + 300, regs, quiet=True, increments=track_pattern(regs, level - 100, limit + 5000))
    check(entries(trace, sync.LOST), "one clipped increment per part, the others 100 below: LOST")
    trace = acq_walk(track // 20 + 300, regs, quiet=True, increments=track_pattern(regs, level - 100, limit))
    check(entries(trace, sync.LOST), "the same at the limit")
    trace = acq_walk(track // 20 + 420, regs, quiet=True, increments=track_pattern(regs, level + 110, -limit - 5000))
    check(not entries(trace, sync.LOST), "one increment per part below -L, the others 110 above: TRACK")

    regs = sync.SyncRegs(pll_dwell=20, verify_win=64)
    check(regs.hold_level == 10, "loss level resets to 10")
    total = regs.verify_peak + regs.verify_res
    limit, level = 4 * total, total * 10 >> 4
    check((limit, level) == (2560, 400), "L and T at the reset thresholds")
    plain = entries(acq_walk(700, regs), sync.TRACK)
    check(len(plain) == 1, "walk to TRACK")
    track = plain[0]

    # one clipped increment per part lifts no span that the others pull down
    trace = acq_walk(track // 20 + 300, regs, quiet=True, increments=track_pattern(regs, level - 100, limit + 5000))
    lost = entries(trace, sync.LOST)
    tick_192 = 20 * ((track - 7) // 20 + 192) + 5
    check(entries(trace, sync.TRACK) == [track] and lost and lost[0] == tick_192 + 4,
          f"LOST four clocks after tick 192 of TRACK: {lost[:1]}, tick at {tick_192}")

    # a negative one is held at -L, so the others carry the span
    trace = acq_walk(track // 20 + 420, regs, quiet=True, increments=track_pattern(regs, level + 110, -limit - 5000))
    check(not entries(trace, sync.LOST) and trace[-1]["state"] == sync.TRACK, "stays in TRACK for 400 ticks")

    # at the limits: 31 (T - 69) + L - T = +21 stays, 31 (T - 70) + L - T = -10 goes
    for others, single, stays in ((level - 69, limit, True), (level - 69, limit + 5000, True),
                                  (level - 70, limit, False), (level - 70, limit + 1, False),
                                  (level + 96, -limit, True), (level + 96, -limit - 9000, True),
                                  (level + 95, -limit - 1, False)):
        trace = acq_walk(track // 20 + 260, regs, quiet=True, increments=track_pattern(regs, others, single))
        check(bool(entries(trace, sync.LOST)) != stays, f"others {others}, one {single}: stays {stays}")

    # x exactly at T keeps the span at zero; the statistic disabled flags nothing
    trace = acq_walk(track // 20 + 260, regs, quiet=True, increments=track_pattern(regs, level, level))
    check(not entries(trace, sync.LOST), "span of zero stays")
    quiet = sync.SyncRegs(pll_dwell=20, verify_win=64, hold_enable=0)
    trace = acq_walk(track // 20 + 260, quiet, quiet=True, increments=track_pattern(quiet, level - 100, level - 100))
    check(not entries(trace, sync.LOST), "nothing flagged with the statistic disabled")


@test
def sync_loss_settings_clock():
    """L and T come from P, Q and k five clocks before the increment (loops chapter, section 4.5)."""
    regs = sync.SyncRegs(pll_dwell=20, verify_win=64)
    level = (regs.verify_peak + regs.verify_res) * regs.hold_level >> 4
    track = entries(acq_walk(700, regs), sync.TRACK)[0]
    at_level = track_pattern(regs, level, level)
    target = 20 * (track // 20 + 40) + 15

    def pulse(when, **change):
        other = sync.SyncRegs(pll_dwell=20, verify_win=64, **change)
        return lambda c: other if c == when else None

    for change, lost_expected in (({"hold_level": 12}, True), ({"verify_peak": 330}, True),
                                  ({"verify_res": 322}, True), ({"hold_level": 9}, False)):
        for back, used in ((4, False), (5, True), (6, False)):
            trace = acq_walk(track // 20 + 260, regs, quiet=True, increments=at_level, settings=pulse(target - back, **change))
            flagged = bool(entries(trace, sync.LOST))
            check(flagged == (used and lost_expected), f"{change} {back} clocks before the increment: {flagged}")

    # a clip limit from five clocks back: x = 2,564 and one loss of -2,162 in the same part
    # give -2 with L = 2,560 and +2 with P + Q raised by one (L = 2,564, T unchanged)
    raised = sync.SyncRegs(pll_dwell=20, verify_win=64, verify_res=regs.verify_res + 1)
    first = target // 20

    def increments(symbol, state, right):
        if state != sync.TRACK:
            return None
        x = {first: 4 * (regs.verify_peak + raised.verify_res), first + 1: level - 2162}.get(symbol, level)
        return (regs.verify_peak, x - regs.verify_peak)

    for back, stays in ((4, False), (5, True), (6, False)):
        pattern = {target - back: raised}
        trace = acq_walk(track // 20 + 260, regs, quiet=True, increments=increments, settings=pattern.get)
        check(bool(entries(trace, sync.LOST)) != stays, f"limit from {back} clocks before")


@test
def sync_loss_quiet():
    """The short span needs the quiet flag, the long span does not (loops chapter, section 4.5)."""
    regs = sync.SyncRegs(pll_dwell=20, verify_win=64)
    level = (regs.verify_peak + regs.verify_res) * regs.hold_level >> 4
    track = entries(acq_walk(700, regs), sync.TRACK)[0]
    first_tick = (track - 7) // 20
    below = track_pattern(regs, level - 1, level - 1)
    trace = acq_walk(track // 20 + 700, regs, quiet=True, increments=below)
    lost = entries(trace, sync.LOST)
    check(lost and lost[0] == 20 * (first_tick + 192) + 5 + 4, f"quiet: LOST {lost[:1]}, tick 192 expected")
    trace = acq_walk(track // 20 + 700, regs, increments=below)
    lost = entries(trace, sync.LOST)
    check(lost and lost[0] == 20 * (first_tick + 512) + 5 + 4, f"signal: LOST {lost[:1]}, tick 512 expected")
    # the quiet mean at the reference of pair 0 and at a quarter below it
    model = sync.Sync()
    model.quiet_mean = 20620 << sync.AMP_FRAC
    model.amp_clock(0, sync.TRACK, sync.SyncInputs(), regs, None, False)
    check(not model.quiet_next, "U at the level: q clear")
    model.quiet_mean = 20619 << sync.AMP_FRAC
    model.amp_clock(1, sync.TRACK, sync.SyncInputs(), regs, None, False)
    check(model.quiet_next, "U one below the level: q set")
    # the first mark of a lone run leaves U alone, a mark within the spacing counts as zero
    model = sync.Sync()
    start = 25000 << sync.AMP_FRAC
    model.quiet_mean = start
    dec = (25328, 100, 3000, 3000, 0, 0, 0)
    for c in range(8):
        model.amp_clock(c, sync.TRACK, sync.SyncInputs(), regs, dec if c == 0 else None, c == 0)
    check(model.quiet_mean == start and model.quiet_run == 32, "first mark of a run skipped")
    model.quiet_run = 0
    for c in range(8, 16):
        model.amp_clock(c, sync.TRACK, sync.SyncInputs(), regs, dec if c == 8 else None, c == 8)
    check(model.quiet_mean == start - (start >> sync.QUIET_SHIFT), "mark within the spacing taken as zero")


def drift_after_verify(delta, ticks, shift=sync.AVG_SHIFT):
    """D seen by the decision on tick N when the NCO jumps by delta at the entry to VERIFY."""
    a = 0
    for _ in range(ticks - 1):
        a += ((delta << shift) - a) >> shift
    return a >> shift


def step_at_verify(delta):
    def level(symbol, state, loaded):
        if state != sync.VERIFY:
            return loaded
        return loaded + delta
    return level


@test
def sync_verify_frequency_check():
    """A drifting average restarts the verify window once (loops chapter, section 5.6, verify_drift)."""
    regs = sync.SyncRegs(pll_dwell=20, verify_win=64)
    plain = acq_walk(700, regs)
    verify, track = entries(plain, sync.VERIFY)[0], entries(plain, sync.TRACK)[0]
    check(track - verify == 20 * 64, "one window without drift")

    # the limit is +-2^19 of floor(A / 64) - M, both two clocks before the decision
    for sign in (1, -1):
        low, high = 0, 1 << 22
        while high - low > 1:
            middle = (low + high) // 2
            low, high = (middle, high) if drift_after_verify(sign * middle, 64) * sign <= sync.FREQ_LIMIT else (low, middle)
        check(drift_after_verify(sign * low, 64) == sign * sync.FREQ_LIMIT, "boundary step found")
        trace = acq_walk(verify // 20 + 200, regs, level=step_at_verify(sign * low))
        check(entries(trace, sync.TRACK) == [track], f"D = {sign * sync.FREQ_LIMIT} passes")
        trace = acq_walk(verify // 20 + 200, regs, level=step_at_verify(sign * high))
        check(drift_after_verify(sign * high, 64) == sign * (sync.FREQ_LIMIT + 1), "one past the limit")
        check(entries(trace, sync.TRACK) == [track + 20 * 64], f"D = {sign * (sync.FREQ_LIMIT + 1)} restarts once")
        restart = track
        check(not any(t["srch_start"] for t in trace[restart - 40:restart + 40]), "verify grid not restarted")
        check(all(t["hyp_sel"] == trace[verify]["hyp_sel"] for t in trace[verify:restart + 20 * 64]), "hypothesis kept")

    # a drift of 20,000 per tick from the entry to PLL restarts the 64-tick window once and then
    # enters TRACK whatever the check, 4,000 per tick passes the first window
    def ramp(rate):
        start = {}

        def level(symbol, state, loaded):
            if state in (sync.PLL, sync.VERIFY):
                start.setdefault("symbol", symbol)
                return loaded + rate * (symbol - start["symbol"])
            return loaded
        return level

    trace = acq_walk(verify // 20 + 300, regs, level=ramp(20000))
    check(entries(trace, sync.TRACK) == [track + 20 * 64] and len(entries(trace, sync.SEARCH)) == 1,
          "drift of 20,000: TRACK after exactly two windows")
    trace = acq_walk(verify // 20 + 300, regs, level=ramp(4000))
    check(entries(trace, sync.TRACK) == [track], "drift of 4,000: TRACK after one window")

    # a drift that stops in the first window passes in the second
    def settle(symbol, state, loaded):
        return loaded + 1000000 if state == sync.VERIFY else loaded
    trace = acq_walk(verify // 20 + 300, regs, level=settle)
    check(entries(trace, sync.TRACK) == [track + 20 * 64], "restart measures from its own mark")


@test
def sync_one_restart_per_round():
    """A switch and the frequency check share one restart (loops chapter, section 5.6)."""
    regs = sync.SyncRegs(pll_dwell=20, verify_win=64)
    plain = acq_walk(700, regs)
    verify = entries(plain, sync.VERIFY)[0]
    first_report = [s for s in range(verify // 20, 700) if s % 64 == 63][0]

    def strong_at(symbols):
        def report(symbol, model, good):
            if symbol in symbols:
                return (1 - model.hyp, 30000 if model.hyp == 0 else -30000)
            return firm_report(model, good)
        return report

    def drifting(rate):
        def level(symbol, state, loaded):
            return loaded + rate * symbol if state == sync.VERIFY else loaded
        return level

    # about twice the limit over a window, and about six times
    steady = drifting(16000)
    gross = drifting(60000)

    # switch, then a window that passes with a drifting frequency: TRACK, the narrow check is not applied
    # again, while a move beyond 2^21 fails the round
    window_end = 20 * (first_report + 64) + 7
    trace = acq_walk(verify // 20 + 300, regs, report=strong_at({first_report}), right_hyp=0)
    check(entries(trace, sync.TRACK) == [window_end], "switch, then TRACK without drift")
    trace = acq_walk(verify // 20 + 300, regs, report=strong_at({first_report}), level=steady, right_hyp=0)
    check(entries(trace, sync.TRACK) == [window_end], "switch then drift: TRACK at the end of the second window")
    trace = acq_walk(verify // 20 + 300, regs, report=strong_at({first_report}), level=gross, right_hyp=0)
    search = [c for c in entries(trace, sync.SEARCH) if c > verify]
    check(not entries(trace, sync.TRACK) and search and search[0] == window_end,
          f"switch then gross drift: SEARCH at the end of the second window {search[:1]}")

    # frequency restart, then a strong report in the second window: SEARCH at once
    second = verify + 20 * 64
    report_in_second = [s for s in range(second // 20, 700) if s % 64 == 63][0]
    trace = acq_walk(verify // 20 + 300, regs, report=strong_at({report_in_second}), level=steady)
    search = [c for c in entries(trace, sync.SEARCH) if c > verify]
    check(search and search[0] == 20 * report_in_second + 13 + sync.REPORT_DELAY + 1,
          f"drift then strong report: SEARCH at once {search[:1]}")

    # LOST verify windows ignore the check
    def lost_drift(symbol, state, loaded):
        return loaded + 80000 * symbol if state == sync.LOST else loaded
    trace = acq_walk(2400, sync.SyncRegs(), level=lost_drift, drop=(1500, 2000))
    names = [sync.STATE_NAMES[trace[c]["state"]] for c in range(1, len(trace)) if trace[c]["state"] != trace[c - 1]["state"]]
    check(names[-2:] == ["LOST", "TRACK"], f"relock in LOST with a drifting frequency: {names}")


# ----------------------------------------------------------------------------
# Runner
# ----------------------------------------------------------------------------
@test
def sync_timing_step():
    """Frame search without a pattern in TRACK: a late step of 96 ticks, a
    new PLL and VERIFY, an early step that ends 85/64 sample before the
    first one started, then no more in the round. A frame lock ends the
    steps of the round."""
    regs = sync.SyncRegs(pll_dwell=20, verify_win=64)
    delta = regs.farrow_step >> sync.STEP_SHIFT
    trace = sync_walk(3, 1, 1200, regs=regs, hunt=lambda symbol, model: symbol >= 300)
    changes = state_changes(trace)
    names = [name for _, name in changes]
    check(names == ["SEARCH", "FINE", "PLL", "VERIFY", "TRACK", "STEP", "PLL", "VERIFY", "TRACK", "STEP", "PLL",
                    "VERIFY", "TRACK"], f"walk with steps {changes}")
    # ticks come on clock 5 of each symbol
    entries = [c for c in range(1, len(trace)) if trace[c]["state"] == sync.STEP and trace[c - 1]["state"] != sync.STEP]
    check(entries and entries[0] // 20 == 300, f"first step at symbol {changes[5][0]}")
    for k, begin in enumerate(entries):
        end = next(c for c in range(begin, len(trace)) if trace[c]["state"] != sync.STEP)
        ticks = sum(1 for c in range(begin, end) if c % 20 == 5)
        # the loop holds I at B here, so the second step undoes the first
        # and goes 85 ticks further, one tick late for the registered sum
        expected = sync.STEP_LATE_TICKS if k == 0 else (sync.STEP_LATE_TICKS + sync.STEP_TARGET, )
        check(ticks == expected if k == 0 else ticks - expected[0] in (0, 1, 2), f"step {k} lasted {ticks} ticks")
        check(trace[end]["state"] == sync.PLL and trace[end]["srch_start"] and not trace[end]["freq_load"],
              "PLL after a step, verify grid started, no frequency load")
        stepped = trace[begin + 40]["timing_int"]
        restored = trace[end + 3]["timing_int"]
        check(stepped - restored == (delta if k == 0 else -delta), f"step {k}: {stepped} against {restored}")
        check(all(t["freq_hold"] and not t["lost"] and not t["out_en"] for t in trace[begin + 1:end]),
              "STEP controls")
    check(sum(t["ev_lock"] for t in trace) == 3 and sum(t["ev_lost"] for t in trace) == 0, "events")
    off = sync_walk(3, 1, 800, regs=sync.SyncRegs(pll_dwell=20, verify_win=64, step_enable=0),
                    hunt=lambda symbol, model: symbol >= 300)
    check(all(t["state"] != sync.STEP for t in off), "step taken with the enable low")
    framed = sync_walk(3, 1, 800, regs=regs, hunt=lambda symbol, model: symbol >= 300,
                       frame_locked=lambda symbol: 200 <= symbol < 250)
    check(all(t["state"] != sync.STEP for t in framed), "step taken after a frame lock")


def main():
    selected = sys.argv[1:]
    passed = failed = 0
    for func in TESTS:
        if selected and func.__name__ not in selected:
            continue
        try:
            func()
            passed += 1
            print(f"PASS {func.__name__}")
        except Exception:
            failed += 1
            print(f"FAIL {func.__name__}")
            traceback.print_exc()
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
