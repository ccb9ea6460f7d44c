# ============================================================================
# sync.py : timing loop, lock detectors and acquisition controller
# ============================================================================

import math
from collections import defaultdict
from dataclasses import dataclass

IDLE, SEARCH, FINE, PLL, VERIFY, TRACK, LOST, STEP = range(8)
STATE_NAMES = ("IDLE", "SEARCH", "FINE", "PLL", "VERIFY", "TRACK", "LOST", "STEP")
RUNNING = (PLL, VERIFY, TRACK)
TIMING_RUNS = (FINE, PLL, VERIFY, TRACK)
LOOP_DELAY = 9             # strobe to I and p, corr one clock later
RUN_MAX = 7                # top of the information gate's run count
RES_COUNT_MAX = 65535      # gated less open strobes since the last report
ERROR_SCALE = {0: 14, 1: 15, 2: 16, 3: 14}     # s of the timing error per committed index pair
FLAG_DELAY = {"car": 5, "tim": 6, "trl": 5}
REPORT_DELAY = 2           # resolver report to the controller
RESOLVER_DELAY = 4         # resolver report to sync_trellis_lock
TICK_DELAY = 1             # ssp_srch_valid to its decision
SLIP_DELAY = 4             # srch_done of dwells 0 to 2 to sync_slip and the next start
RETURN_SLIP_DELAY = 2      # tick to each final slip
FINE_DELAY = 4             # fine srch_done to the first clock of PLL
PICK_DELAY = 4             # srch_done of dwell 3 to the first tick decision that counts
SRCH_GUARD = 8             # guard of every dwell of pcpm_srch, symbols
INC_DELAY = 1              # srch_inc_valid to its add into the verify sums
HISTORY_TICKS = 64         # ticks between copies of the loops in TRACK
HISTORY_DEPTH = 5          # copies kept, LOST of a settled lock loads the oldest
AVG_SHIFT = 6              # frequency average for TRACK, 64-tick time constant
HOLD_PART = 32             # ticks per part of the hold span
HOLD_PARTS = 6             # parts in the short hold span
HOLD_LONG_PARTS = 16       # parts in the long hold span, judged without the quiet flag
TAIL_TICKS = 64            # last ticks of a verify window held to the hold level
MARK_ENTRIES = 16          # blank marks of the latest symbols, by tag
GUARD_LEN = 32             # increments of a settling guard from the first mark of a run
GUARD_SPACE = 512          # increments from one guard start to the next possible one
MEAN_SHIFT = 6             # history mean H of I, 64-tick time constant
COAST_FRAC = 6             # fraction bits of the coasting mean M of I
COAST_SHIFT_FIRST = 6      # first shift of M, grows after 2^shift taken strobes
COAST_SHIFT_LAST = 12      # last shift of M
COAST_SHIFT_LONG = 10      # from this shift of M on the loop history takes M instead of H
CLOSED_MAX = 63            # closed-strobe count of the tracking gear, its top and reset value
CLOSED_STEP = 4            # its step on a closed strobe, down one on an open one
CLOSED_LIMIT = 8           # the mean takes an open strobe only below this count
LOSS_CLIP = 4              # peak + resolver clipped to this many times P + Q
LOSS_REG_DELAY = 2         # P, Q and k of the loss increment, clocks before it
FREQ_LIMIT = 1 << 19       # frequency check of VERIFY, 0.049% of Rs
FREQ_GROSS = 1 << 21       # frequency move that fails a window after a restart
MOVE_LIMIT = 24            # timing check of VERIFY, in steps of 1/64 sample
PULL_MIN = 1 << 16         # young mean this far from the oldest copy runs the loop in LOST
AMP_MAG_MAX = 65535        # on-time magnitude estimate limit
AMP_FRAC = 12              # fraction bits of the amplitude mean
AMP_GEAR_FIRST = 6         # gear set by a clear, 64-symbol time constant
AMP_GEAR_LAST = 12         # settled gear, 4,096-symbol time constant
AMP_UPDATE_DELAY = 5       # ssp_dec_valid to the end of the clock of the mean update
AMP_SCALE_DELAY = 3        # mean and pair to the scale, and P, Q, k and s to P', Q', k'
AMP_REF = {0: 25378, 1: 25008, 2: 23826, 3: 25378}     # reference amplitude A_n per index pair
LOOP_SHIFT = 3                                          # shift of the loop amplitude mean
QUIET_SHIFT = 6                                         # shift of the quiet mean U
QUIET_RUN_LEN = 32         # strobes after the first mark of a lone run whose marks U skips
QUIET_RUN_SPACE = 512      # strobes from one such run start to the next possible one
AMP_RECIP = {0: 42310, 1: 42936, 2: 45066, 3: 42310}   # ceil(2^30 / A_n)
ACQ_SHIFT = 6              # acquisition mean V, 64-symbol time constant
ESN0_Q = {0: 262, 1: 202, 2: 121, 3: 262}    # Es/N0 of each pair's float 1e-3 point, sixteenths
RATIO_REF_Q = 80           # 5 input samples per symbol in sixteenths
FLOOR_ONE = 1 << 15        # floor scale of 1.0
STEP_MAX = 2               # timing steps per round
STEP_LATE_TICKS = 96       # ticks of the first step, 1.5 samples later
STEP_EARLY_LIMIT = 320     # most ticks of the second step
STEP_TARGET = 85           # the second step ends 85/64 sample before the first one's start
STEP_NEAR = 32             # a move under 32/64 sample after the first step skips the second
STEP_SHIFT = 8             # the step moves the Farrow step by 1/256 of its nominal value
STEP_BASE_AGE = 3          # the mean B of a step is that of this many clocks before the decision
MODE_OFF, MODE_COARSE, MODE_FINE, MODE_VERIFY = 0, 1, 2, 3
MASK32 = (1 << 32) - 1

# decoded outputs per state: search grid, pll_en, gear, freq_hold, out_en
DECODE = {
    IDLE: (MODE_OFF, 0, 0, 0, 0),
    SEARCH: (MODE_COARSE, 0, 0, 0, 0),
    FINE: (MODE_FINE, 0, 0, 0, 0),
    PLL: (MODE_VERIFY, 1, 0, 0, 0),
    VERIFY: (MODE_VERIFY, 1, 0, 0, 0),
    TRACK: (MODE_VERIFY, 1, 1, 0, 1),
    LOST: (MODE_VERIFY, 1, 0, 1, 0),
    STEP: (MODE_VERIFY, 1, 0, 1, 0),
}
# states whose entry starts a dwell of pcpm_srch
STARTS = (IDLE, SEARCH, FINE, PLL)


def sat(value, bits):
    top = 1 << (bits - 1)
    return max(-top, min(top - 1, value))


@dataclass
class SyncRegs:
    enable: bool = True
    tim_kp_acq: int = 3
    tim_ki_acq: int = 11
    tim_kp_trk: int = 5
    tim_ki_trk: int = 13
    coarse_step: int = 393
    fine_step: int = 66
    pll_dwell: int = 256
    verify_win: int = 256
    lost_timeout: int = 1500
    lost_win: int = 64
    car_win: int = 6
    tim_win: int = 6
    trl_win: int = 6
    car_on: int = 0x2000
    car_off: int = 0x1000
    tim_on: int = 0x3000
    tim_off: int = 0x4000
    trl_on: int = 0x2000
    trl_off: int = 0x1000
    res_switch: int = 0x4000
    verify_peak: int = 320
    verify_res: int = 320
    fll_settle: int = 32
    hold_enable: int = 1
    hold_level: int = 10
    tim_info_en: int = 1
    tim_info_run: int = 2
    tim_info_shift: int = 3
    index_pair: int = 0
    step_enable: int = 1
    farrow_step: int = 0x50000000
    cic_factor: int = 1
    hb_mode: int = 0


def magnitude(dec):
    """On-time magnitude estimate max + min/2, limited to 16 bits."""
    re, im = abs(dec[0]), abs(dec[1])
    return min(max(re, im) + (min(re, im) >> 1), AMP_MAG_MAX)


def input_ratio_q(regs):
    """Committed input samples per symbol in sixteenths, R h D / 2^16."""
    cic = min(max(regs.cic_factor, 1), 64)
    decim = 2 * cic if regs.hb_mode == 1 else cic
    return (decim * (regs.farrow_step >> 8)) >> 16


def floor_scale(regs):
    """Threshold floor f in units of 2^-15: the pair's signal amplitude share at
    the committed input ratio relative to that at 5 input samples per symbol."""
    ratio = input_ratio_q(regs)
    if ratio <= RATIO_REF_Q:
        return FLOOR_ONE
    esn0 = ESN0_Q[regs.index_pair & 3]
    return math.isqrt(((esn0 + RATIO_REF_Q) << 30) // (esn0 + ratio))


def floor_scaled(value, regs):
    return (value * floor_scale(regs)) >> 15


@dataclass
class SyncInputs:
    dec: tuple = None          # (yon_re, yon_im, ye_re, yl_re[, ye_im, yl_im, pair])
    tick: bool = False
    done: tuple = None         # (index, hyp, contrast)
    res: tuple = None          # (winner, margin)
    metric: int = None
    restart: bool = False
    commit: bool = False
    inc: tuple = None          # (peak, resolver) of srch_inc_valid
    freq: int = None           # new level of nco_freq
    dec_blank: bool = False    # ssp_dec_blank with dec
    inc_blank: bool = False    # srch_inc_blank with inc
    rot: tuple = None          # (sym_id, blank) of ssp_rot_valid
    metric_id: int = None      # vit_metric_sym_id with metric
    hunt_long: bool = False    # fs_hunt_long, frame search found no pattern over its length
    frame_locked: bool = False # frame state LOCK or FLYWHEEL, or the PN tester in sync


class Window:
    """Windowed mean with hysteresis."""

    def __init__(self, high_good):
        self.high_good = high_good
        self.clear()

    def clear(self):
        self.total = 0
        self.count = 0
        self.flag = 0

    def add(self, value, log2, on, off):
        """Returns the new flag when the window closes, else None."""
        self.total += value
        self.count += 1
        if self.count < (1 << log2):
            return None
        mean = self.total >> log2
        self.total = 0
        self.count = 0
        if self.high_good:
            if mean >= on:
                return 1
            if mean < off:
                return 0
        else:
            if mean <= on:
                return 1
            if mean > off:
                return 0
        return self.flag


class TimingDetector:
    """Early-late error against the running mean R of the on-time
    correlations, and the information gate on the decided pairs."""

    def __init__(self):
        self.reference = (0, 0)
        self.run = 0
        self.kept = 0
        self.gated = False

    def strobe(self, dec, regs, marked=False, scale=(256, 0)):
        """dec is (yon_re, yon_im, ye_re, yl_re[, ye_im, yl_im, pair]).
        Returns the loop error e of the strobe, zero for a marked one, which
        still moves R and the run count."""
        yon_re, yon_im, ye_re, yl_re = dec[:4]
        ye_im, yl_im, pair = dec[4:7] if len(dec) >= 7 else (0, 0, 0)
        d_re, d_im = yl_re - ye_re, yl_im - ye_im
        ref_re, ref_im = self.reference
        t_re, t_im = (scaled_reference(part, *scale) for part in self.reference)
        shift = ERROR_SCALE[regs.index_pair & 3]
        e_ref = max(-32767, min(32767, (d_re * t_re + d_im * t_im) >> shift))

        # run of strobes whose U(n) repeats U(n-2)
        self.run = min(self.run + 1, RUN_MAX) if (pair & 3) == self.kept else 0
        self.kept = (pair >> 2) & 3
        self.gated = bool(regs.tim_info_en) and self.run >= regs.tim_info_run

        k = regs.tim_info_shift
        self.reference = (ref_re + ((yon_re - ref_re) >> k), ref_im + ((yon_im - ref_im) >> k))
        return 0 if self.gated or marked else e_ref


def loop_scale(clamp, reference):
    """Mantissa q and exponent m of Q = 2^13 A_n / A_l, q = Q / 2^(m+5)."""
    if clamp * 8 <= reference:
        quotient = 0xFFFF
    elif reference < clamp:
        quotient = 1 << 13
    else:
        quotient = (reference << 13) // clamp
    exp = 2 if quotient >= 1 << 15 else 1 if quotient >= 1 << 14 else 0
    return quotient >> (exp + 5), exp


def scaled_reference(value, mant, exp):
    """One part of T = R q^2 2^(2m - 16), each product floored."""
    return (((value * mant) >> 8) * mant >> 8) << (2 * exp)


def coarse_word(index, step):
    return ((2 * index - 7) * step * (1 << 13)) & MASK32


def fine_word(coarse, index, step):
    return (coarse + (index - 7) * step * (1 << 14)) & MASK32


def signed32(value):
    value &= MASK32
    return value - (1 << 32) if value >> 31 else value


class Sync:
    """Clock-by-clock model of pcpm_sync."""

    def __init__(self):
        self.cycle = 0
        self.state = IDLE
        self.entered = False
        self.entry = 0
        self.hyp = 0
        self.integ = 0
        self.prop = 0
        self.corr = 0
        self.detectors = {name: Window(name != "tim") for name in ("car", "tim", "trl")}
        self.resolver = 1
        self.firm_last = False
        self.events = defaultdict(list)
        self.lock_prev = (0, 0, 0)
        self.lost_armed = False
        self.lost_pull = False
        self.lost_far = False
        self.lost_young = False
        self.slip_at = set()
        self.start_at = set()
        self.word = 0
        self.load = False
        self.load_next = None
        self.coarse = 0
        self.sums = [0, 0]
        self.tail = 0
        self.tail_restart = False
        self.nco_freq = 0
        self.fll_en = 0
        self.fll_on = False
        self.tim_clear_on_search = True
        self.history = [(0, 0)] * HISTORY_DEPTH
        self.marks = [0] * MARK_ENTRIES
        self.guard = 0                     # settling guard count q of the loss statistic
        self.guard_space = 0               # spacing count r of the guard starts
        self.detector = TimingDetector()
        self.gate_s0 = False               # gate of the last strobe, one clock on
        self.gate_s1 = False               # and two clocks on
        self.dec_s0 = False
        self.res_count = 0
        self.integ_mean = 0                # history mean H of I with MEAN_SHIFT fraction bits
        self.coast = False                 # the last strobe in the filter coasts
        self.base = 0                      # base of the step: I, or the mean of I while coasting
        self.coast_take = False            # the last strobe in the filter feeds the coasting mean
        self.coast_mean = 0                # coasting mean of I with COAST_FRAC fraction bits
        self.coast_diff = 0
        self.coast_step = False
        self.coast_inc = 0
        self.coast_add = False
        self.coast_shift = COAST_SHIFT_FIRST
        self.coast_count = 0
        self.coast_closed = CLOSED_MAX
        self.freq_avg = 0
        self.mark = 0
        self.drift = 0
        self.freq_ok = False
        self.freq_near = False
        self.loss_regs = []
        self.amp_mean = 0                  # amplitude mean with AMP_FRAC fraction bits
        self.amp_gear = 0
        self.amp_gear_count = 0
        self.amp_pending = None            # (clock of the update, magnitude)
        self.amp_hist = [(0, 0, 0, 0, 0)] * (2 * AMP_SCALE_DELAY)   # (P, Q, k, pair, mean) of past clocks
        self.acq_mean = 0                  # acquisition mean V with AMP_FRAC fraction bits
        self.acq_pending = None
        self.acq_clamp = 0                 # A_c, one clock behind V
        self.tim_scale = FLOOR_ONE         # A_c / A_n at the last clock outside TRACK
        self.loop_scale = (256, 0)         # (q, m) of A_n / A_l; the 18-clock pass is not timed
        self.loop_mean = 0                 # short mean of every unmarked estimate, AMP_FRAC fraction bits
        self.loop_pending = None
        self.loop_clamp = 0                # A_l
        self.quiet_mean = 0                # U, every estimate with a marked one as zero, AMP_FRAC fraction bits
        self.quiet_pending = None
        self.quiet_run = 0                 # strobes left in which U skips a mark
        self.quiet_space = 0               # strobes before the next run can start
        self.quiet_next = False            # the quiet flag of the next clock
        self.quiet = False                 # the quiet flag of this clock
        self.history_ticks = 0
        self.steps = 0                     # timing steps of the round
        self.steps_off = False             # a frame lock or a skipped second step ends them
        self.step_base = 0
        self.step_ref = 0                  # B of the first step
        self.step_hyp = 0
        self.step_move = 0                 # timing moved since the first step, sum of corr - B per tick
        self.step_diff = 0
        self.step_near = False
        self.step_reached = False
        self.step_tick = False
        self.move_ref = 0                  # mean where the timing check's span starts
        self.move_diff = 0
        self.move_sum = 0
        self.move_ok = True
        self.step_move_clear = False
        self.mean_line = [0] * (STEP_BASE_AGE + 1)
        self.hold_clear()
        self.start_state(IDLE)

    def hold_clear(self):
        self.hold_ticks = 0
        self.hold_part = 0
        self.hold_parts = [0] * HOLD_LONG_PARTS
        self.hold_delta = 0
        self.hold_long_delta = 0
        self.hold_step = False
        self.hold_span = 0
        self.hold_long = 0
        self.hold_count = 0

    def hold_update(self, tick, inc):
        """Parts of the hold spans at the end of a TRACK clock. The spans follow one clock later."""
        part_end = tick and self.hold_ticks == HOLD_PART - 1
        if tick:
            self.hold_ticks = (self.hold_ticks + 1) % HOLD_PART
        if self.hold_step:
            self.hold_span += self.hold_delta
            self.hold_long += self.hold_long_delta
            self.hold_count = min(self.hold_count + 1, HOLD_LONG_PARTS)
        if part_end:
            self.hold_delta = self.hold_part - self.hold_parts[HOLD_PARTS - 1]
            self.hold_long_delta = self.hold_part - self.hold_parts[-1]
            self.hold_parts = [self.hold_part] + self.hold_parts[:-1]
            self.hold_part = inc if inc is not None else 0
        elif inc is not None:
            self.hold_part += inc
        self.hold_step = part_end

    # controller bookkeeping
    def start_state(self, state):
        self.ticks = 0
        self.restarted = False
        self.fll_on = False
        self.search = {"d": 0, "phase": "dwell", "best": None, "slips": 0}
        self.lost_ticks = 0
        self.lost_part = "pll"

    def locks(self):
        d = self.detectors
        return d["car"].flag, d["tim"].flag, d["trl"].flag & self.resolver

    def schedule(self, when, kind, value=None):
        self.events[when].append((kind, value))

    def clear_all(self, c, timing):
        for name in self.detectors:
            self.detectors[name].clear()
        self.resolver = 1
        keep = ("tick", "fine_end", "inc", "load_timing") + (() if timing else ("loop", "mean"))
        if timing:
            self.integ = 0
            self.prop = 0
            self.coast = False
            self.coast_take = False
            self.base = 0
        for when in list(self.events):
            self.events[when] = [e for e in self.events[when] if e[0] in keep]

    def clock(self, inputs, regs):
        c = self.cycle
        state = self.state
        pending = self.events.pop(c, [])
        locks = self.locks()
        mode, pll_en, gear, freq_hold, out_en = DECODE[state]
        # In a LOST that pulls the timing loop runs on the carrier lock of the
        # clock before, once the lock has been low in this LOST. A clock with
        # the loop stopped drops every strobe in its pipeline.
        timing_run = state in TIMING_RUNS or (state == LOST and self.lost_pull and self.lost_armed
                                              and bool(self.lock_prev[0]))
        armed_next = False if (self.entered and state == LOST) else (self.lost_armed or not self.lock_prev[0])
        if not timing_run:
            pending = [e for e in pending if e[0] != "loop"]
            for when in [w for w in self.events if w > c]:
                self.events[when] = [e for e in self.events[when] if e[0] != "loop"]
        start = (self.entered and state in STARTS) or c in self.start_at
        outputs = {
            "state": state, "srch_mode": mode, "srch_start": int(start),
            "freq_load": int(self.load), "freq_word": signed32(self.word),
            "pll_en": pll_en, "dc_freeze": pll_en, "gear": gear,
            "freq_hold": freq_hold, "lost": int(state == LOST), "out_en": out_en,
            "loop_clear": int(self.entered and state in (IDLE, SEARCH)),
            "slip": int(c in self.slip_at), "hyp_sel": self.hyp,
            "timing_corr": self.corr, "timing_int": self.integ,
            "car_lock": locks[0], "tim_lock": locks[1], "trl_lock": locks[2],
            "ev_lock": int(self.entered and state == TRACK), "ev_lost": int(self.entered and state == LOST),
            "fll_en": self.fll_en,
        }
        self.slip_at.discard(c)
        self.start_at.discard(c)
        clear = outputs["loop_clear"] or state == IDLE
        tim_clear = state == IDLE or (outputs["loop_clear"] and self.tim_clear_on_search)
        if inputs.freq is not None:
            self.nco_freq = inputs.freq

        # scheduled register writes of this clock
        report_seen = None
        tick = False
        fine_end = None
        search_final = None
        inc_add = None
        integ_next, prop_next = self.integ, self.prop
        coast_next, take_next = self.coast, False
        closed_next = self.coast_closed
        base_next = self.base
        mean_step = None
        timing_load = None
        flag_writes = {}
        resolver_next = self.resolver
        for kind, value in pending:
            if kind == "loop":
                integ_next, prop_next, coast_next, take_next = value
                take_next = take_next and self.coast_closed < CLOSED_LIMIT
                base_next = (self.coast_mean >> COAST_FRAC) if coast_next else integ_next
                if coast_next:
                    closed_next = min(self.coast_closed + CLOSED_STEP, CLOSED_MAX)
                elif value[3]:
                    closed_next = max(self.coast_closed - 1, 0)
            elif kind == "flag":
                flag_writes[value[0]] = value[1]
            elif kind == "report":
                report_seen = value
            elif kind == "tick":
                tick = True
            elif kind == "resolver":
                resolver_next = value
            elif kind == "fine_end":
                fine_end = value
            elif kind == "search_final":
                search_final = value
            elif kind == "inc":
                inc_add = value
            elif kind == "mean":
                mean_step = value
            elif kind == "load_timing":
                # the load drops every strobe still in the loop pipeline
                integ_next, prop_next = value, 0
                coast_next, take_next = False, False
                closed_next = self.coast_closed
                base_next = value
                timing_load = value
                for when in [w for w in self.events if w > c]:
                    self.events[when] = [e for e in self.events[when] if e[0] != "loop"]

        # In TRACK a strong report right after a firm one keeps the flag
        if state != TRACK:
            self.firm_last = False
        elif report_seen is not None:
            firm, strong = report_seen
            if strong and self.firm_last:
                when = c + RESOLVER_DELAY - 1 - REPORT_DELAY
                self.events[when] = [("resolver", 1) if kind == "resolver" else (kind, value)
                                     for kind, value in self.events[when]]
            self.firm_last = firm

        # Marked symbols reach no loop or statistic. The timing loop still
        # takes the strobe with a zero error, which clears p; the other
        # strobes are masked. The mark table is read before this clock's write.
        dec = inputs.dec
        marked = dec is not None and inputs.dec_blank
        metric = inputs.metric
        if metric is not None and inputs.metric_id is not None and self.marks[inputs.metric_id % MARK_ENTRIES]:
            metric = None
        inc = None if inputs.inc_blank else inputs.inc
        if inputs.rot is not None:
            self.marks[inputs.rot[0] % MARK_ENTRIES] = int(bool(inputs.rot[1]))

        # Timing detector and information gate take every strobe, whatever
        # the state and the clears
        if dec is not None:
            self.last_error = self.detector.strobe(dec, regs, marked, self.loop_scale)

        # loop filter
        if dec is not None and not clear:
            yon_re, yon_im = dec[:2]
            if timing_run and timing_load is None:
                e = self.last_error
                narrow = gear or state == LOST
                kp, ki = (regs.tim_kp_trk, regs.tim_ki_trk) if narrow else (regs.tim_kp_acq, regs.tim_ki_acq)
                w = e << 14
                base = self.pending_integ(c)
                shut = bool(gear) and (self.detector.gated or marked)
                self.schedule(c + LOOP_DELAY - 1, "loop", (sat(base + (w >> ki), 26), w >> kp, shut,
                                                          bool(gear) and not shut))
            if not marked and not self.detector.gated:
                self.detect("car", yon_re - abs(yon_im), regs.car_win, floor_scaled(regs.car_on, regs),
                            floor_scaled(regs.car_off, regs), c)
                self.detect("tim", abs(dec[3] - dec[2]), regs.tim_win, (regs.tim_on * self.tim_scale) >> 15,
                            (regs.tim_off * self.tim_scale) >> 15, c)
        if metric is not None and not clear and not self.gate_s1:
            self.detect("trl", metric, regs.trl_win, floor_scaled(regs.trl_on, regs),
                        floor_scaled(regs.trl_off, regs), c)
        # A report is dropped when at least half the strobes since the last
        # one were gated
        if inputs.res is not None and not clear and self.res_count < 0:
            winner, margin = inputs.res
            lead = margin if self.hyp == 0 else -margin
            switch = floor_scaled(regs.res_switch, regs)
            firm = winner == self.hyp and -lead >= switch
            strong = winner != self.hyp and lead >= switch
            self.schedule(c + RESOLVER_DELAY - 1, "resolver", int(not strong))
            self.schedule(c + REPORT_DELAY, "report", (firm, strong))
        if inputs.tick:
            self.schedule(c + TICK_DELAY, "tick")
            # the mean takes this tick's I one clock later, unless a timing
            # clear or load falls in this clock
            if not (clear and tim_clear) and timing_load is None:
                self.schedule(c + 1, "mean", ((self.integ << MEAN_SHIFT) - self.integ_mean) >> MEAN_SHIFT)
        settings = self.amp_clock(c, state, inputs, regs, dec, marked)
        if not self.loss_regs:
            self.loss_regs = [settings] * LOSS_REG_DELAY
        # Settling guard: an unmarked increment within 64 of the first mark of
        # a run is floored at -T in the hold parts
        floor = False
        if inputs.inc is not None:
            floor = not inputs.inc_blank and self.guard > 0 and inputs.inc[0] + inputs.inc[1] < 0
            if inputs.inc_blank and self.guard_space == 0:
                self.guard, self.guard_space = GUARD_LEN, GUARD_SPACE
            else:
                self.guard = max(self.guard - 1, 0)
                self.guard_space = max(self.guard_space - 1, 0)
        if inc is not None:
            loss = self.loss_increment(inc, regs)
            self.schedule(c + INC_DELAY, "inc", (inc[0] - settings[0], inc[1] - settings[1], loss,
                                                 -self.loss_level() if floor else loss))
        self.loss_regs = [settings] + self.loss_regs[:LOSS_REG_DELAY - 1]

        # controller, the gap of the clock before
        far_next = abs(self.history_integ() - self.history[-1][0]) >= PULL_MIN
        self.mean_line = [self.history_integ()] + self.mean_line[:-1]
        average = self.freq_avg >> AVG_SHIFT
        self.window_start = False
        self.tail_restart = False
        if search_final is not None and search_final == self.entry and state == SEARCH:
            self.search["phase"] = "final"
        self.decide(c, tick, inputs.done, fine_end, inputs, regs, state, locks, report_seen)

        # timing check over the last 64 ticks of a verify window, the move
        # one register behind, the difference two
        delta_move = regs.farrow_step >> STEP_SHIFT
        move_start = self.window_start or (state == VERIFY and self.tail_restart)
        self.move_ok = -MOVE_LIMIT * delta_move <= self.move_sum <= MOVE_LIMIT * delta_move
        if move_start:
            self.move_sum = 0
        elif tick:
            self.move_sum += self.move_diff
        self.move_diff = self.corr - self.move_ref
        if move_start:
            self.move_ref = self.history_integ()

        # frequency check, two registers behind the average and the mark
        self.freq_ok = -FREQ_LIMIT <= self.drift <= FREQ_LIMIT
        self.freq_near = -FREQ_GROSS <= self.drift <= FREQ_GROSS
        self.drift = average - self.mark
        if self.window_start:
            self.mark = average
        if tick and state in (PLL, VERIFY, LOST):
            self.freq_avg += ((self.nco_freq << AVG_SHIFT) - self.freq_avg) >> AVG_SHIFT
        if self.window_start:
            self.sums = [0, 0]
        elif inc_add is not None:
            self.sums = [self.sums[0] + inc_add[0], self.sums[1] + inc_add[1]]
        if self.window_start:
            self.tail = 0
        elif self.tail_restart:
            self.tail = inc_add[2] if inc_add is not None else 0
        elif inc_add is not None:
            self.tail += inc_add[2]
        if state == TRACK:
            self.hold_update(tick, None if inc_add is None else inc_add[3])
        else:
            self.hold_clear()
        nxt = self.next_state_value
        pll_kept = nxt == PLL and state == PLL and not self.next_state_entered
        self.fll_en_next = int((pll_kept and self.fll_on) or nxt in (VERIFY, LOST))

        # timing move since the first step, two registers behind the correction
        delta = regs.farrow_step >> STEP_SHIFT
        self.step_near = -STEP_NEAR * delta < self.step_move < STEP_NEAR * delta
        self.step_reached = self.step_move <= -STEP_TARGET * delta
        if self.step_move_clear:
            self.step_move = 0
            self.step_move_clear = False
        elif self.step_tick:
            self.step_move += self.step_diff
        self.step_tick = tick
        self.step_diff = self.corr - self.step_ref

        # end of clock
        step = (1 if self.gate_s0 else -1) if self.dec_s0 else 0
        base = 0 if inputs.res is not None else self.res_count
        self.res_count = max(-RES_COUNT_MAX, min(RES_COUNT_MAX, base + step))
        self.gate_s1 = self.gate_s0
        if dec is not None:
            self.gate_s0 = self.detector.gated
        self.dec_s0 = dec is not None
        for name, flag in flag_writes.items():
            self.detectors[name].flag = flag
        self.resolver = resolver_next
        if not timing_run or (clear and tim_clear):
            prop_next = 0
            coast_next, take_next = False, False
            closed_next = self.coast_closed
            base_next = self.integ if timing_load is None else base_next
        self.corr = sat(self.base + self.prop, 26)
        self.coast_closed = closed_next
        self.coast_update(gear)
        self.integ, self.prop = integ_next, prop_next
        self.coast, self.coast_take = coast_next, take_next
        self.base = base_next
        if timing_load is not None:
            self.integ_mean = timing_load << MEAN_SHIFT
        elif clear and tim_clear:
            self.integ_mean = 0
        elif mean_step is not None:
            self.integ_mean += mean_step
        if clear:
            self.clear_all(c, tim_clear)
        self.fll_en = self.fll_en_next
        self.lock_prev = locks
        self.lost_armed = armed_next
        self.lost_far = far_next
        self.entered = self.next_state_entered
        if self.entered:
            self.entry += 1
        self.state = self.next_state_value
        self.load = self.load_next is not None
        if self.load:
            self.word = self.load_next
        self.load_next = None
        self.cycle += 1
        return outputs

    def coast_update(self, gear):
        """Coasting mean of I at the end of a clock, from the values of the clock."""
        if not gear:
            self.coast_mean = self.integ << COAST_FRAC
            self.coast_step = False
            self.coast_add = False
            self.coast_shift = COAST_SHIFT_FIRST
            self.coast_count = 0
            self.coast_closed = CLOSED_MAX
            return
        step, add, diff, inc = self.coast_step, self.coast_add, self.coast_diff, self.coast_inc
        self.coast_step = self.coast_take
        self.coast_add = step
        if self.coast_take:
            self.coast_diff = (self.integ << COAST_FRAC) - self.coast_mean
        if step:
            self.coast_inc = diff >> self.coast_shift
        if add:
            self.coast_mean += inc
            if self.coast_shift < COAST_SHIFT_LAST:
                if self.coast_count == (1 << self.coast_shift) - 1:
                    self.coast_shift += 1
                    self.coast_count = 0
                else:
                    self.coast_count += 1

    def pending_integ(self, c):
        """Integrator value that a new strobe adds to, after writes in flight."""
        value = self.integ
        for when in sorted(self.events):
            for kind, item in self.events[when]:
                if kind == "loop":
                    value = item[0]
        return value

    def amp_clock(self, c, state, inputs, regs, dec, marked):
        """Amplitude mean and scaled thresholds: returns P', Q' and k' of this clock."""
        # P'(c) from P, Q, k and s of clock c - 3, s(t) from the mean and pair of
        # clock t - 3; each entry of the history holds the values of one clock,
        # the latest first, with the mean as it stood in that clock
        peak, res, level_k, _, _ = self.amp_hist[AMP_SCALE_DELAY - 1]
        _, _, _, pair, mean = self.amp_hist[2 * AMP_SCALE_DELAY - 1]
        scale = ((mean >> AMP_FRAC) * AMP_RECIP[pair]) >> 15
        out = ((peak * scale) >> 15, (res * scale) >> 15, level_k)
        visible = self.amp_mean
        reference = AMP_REF[regs.index_pair & 3]
        clamp = self.acq_clamp
        source = self.amp_mean if state == TRACK else self.acq_mean
        self.acq_clamp = min(max(source >> AMP_FRAC, floor_scaled(reference, regs)), reference)
        self.loop_scale = loop_scale(self.loop_clamp, reference)
        self.loop_clamp = min(max(self.loop_mean >> AMP_FRAC, floor_scaled(reference, regs)), reference)
        # q of this clock was formed from U and A_f of the clock before
        self.quiet = self.quiet_next
        level = floor_scaled(reference, regs)
        self.quiet_next = (self.quiet_mean >> AMP_FRAC) < level - (level >> 3) - (level >> 4)
        if self.quiet_pending is not None and self.quiet_pending[0] == c:
            self.quiet_mean += ((self.quiet_pending[1] << AMP_FRAC) - self.quiet_mean) >> QUIET_SHIFT
            self.quiet_pending = None
        if dec is not None:
            start = marked and self.quiet_space == 0
            free = start or (marked and self.quiet_run > 0)
            if start:
                self.quiet_run, self.quiet_space = QUIET_RUN_LEN, QUIET_RUN_SPACE
            else:
                self.quiet_run = max(self.quiet_run - 1, 0)
                self.quiet_space = max(self.quiet_space - 1, 0)
            if not free:
                self.quiet_pending = (c + AMP_UPDATE_DELAY, 0 if marked else magnitude(dec))
        if self.loop_pending is not None and self.loop_pending[0] == c:
            self.loop_mean += ((self.loop_pending[1] << AMP_FRAC) - self.loop_mean) >> LOOP_SHIFT
            self.loop_pending = None
        if dec is not None and not marked:
            self.loop_pending = (c + AMP_UPDATE_DELAY, magnitude(dec))
        if state != TRACK:
            self.tim_scale = (clamp * AMP_RECIP[regs.index_pair & 3]) >> 15
        if state in (IDLE, TRACK, STEP) or inputs.restart or inputs.commit:
            held = state == TRACK and not (inputs.restart or inputs.commit)
            self.acq_mean = (clamp if held else reference) << AMP_FRAC
            self.acq_pending = None
        else:
            if self.acq_pending is not None and self.acq_pending[0] == c:
                self.acq_mean += ((self.acq_pending[1] << AMP_FRAC) - self.acq_mean) >> ACQ_SHIFT
                self.acq_pending = None
            if dec is not None and not marked:
                self.acq_pending = (c + AMP_UPDATE_DELAY, magnitude(dec))
        if state != TRACK or inputs.restart or inputs.commit:
            self.amp_mean = clamp << AMP_FRAC
            self.amp_gear, self.amp_gear_count = AMP_GEAR_FIRST, 0
            self.amp_pending = None
        else:
            if self.amp_pending is not None and self.amp_pending[0] == c:
                mag = self.amp_pending[1]
                self.amp_mean += ((mag << AMP_FRAC) - self.amp_mean) >> self.amp_gear
                if self.amp_gear != AMP_GEAR_LAST:
                    if self.amp_gear_count == (1 << self.amp_gear) - 1:
                        self.amp_gear, self.amp_gear_count = self.amp_gear + 1, 0
                    else:
                        self.amp_gear_count += 1
                self.amp_pending = None
            if dec is not None and not marked and state == TRACK:
                self.amp_pending = (c + AMP_UPDATE_DELAY, magnitude(dec))
        self.amp_hist = [(regs.verify_peak, regs.verify_res, regs.hold_level, regs.index_pair & 3,
                          visible)] + self.amp_hist[:-1]
        return out

    def loss_increment(self, inc, regs):
        """Peak + resolver clipped to +-L less the level T, from P', Q' and k' two clocks back."""
        peak, res, _ = self.loss_regs[LOSS_REG_DELAY - 1]
        limit = LOSS_CLIP * (peak + res)
        return max(-limit, min(limit, inc[0] + inc[1])) - self.loss_level()

    def loss_level(self):
        """The level T of an increment of this clock."""
        peak, res, level_k = self.loss_regs[LOSS_REG_DELAY - 1]
        return (peak + res) * level_k >> 4

    def detect(self, name, value, log2, on, off, c):
        flag = self.detectors[name].add(value, log2, on, off)
        if flag is not None:
            self.schedule(c + FLAG_DELAY[name] - 1, "flag", (name, flag))

    def go(self, state):
        self.next_state_value = state
        self.next_state_entered = True
        self.start_state(state)
        if state in (IDLE, SEARCH):
            self.steps = 0
            self.steps_off = False

    def decide(self, c, tick, done, fine_end, inputs, regs, state, locks, report_seen):
        self.next_state_value = state
        self.next_state_entered = False
        tail_ok = not regs.hold_enable or self.tail >= 0
        passing = self.sums[0] >= 0 and self.sums[1] >= 0 and tail_ok and all(locks)
        if inputs.frame_locked:
            self.steps_off = True

        if not regs.enable:
            if state != IDLE:
                self.go(IDLE)
            return
        if inputs.restart or inputs.commit:
            self.go(SEARCH)
            self.tim_clear_on_search = True
            return
        if state == IDLE:
            self.go(SEARCH)
            self.tim_clear_on_search = True
            return
        if state == SEARCH:
            if tick:
                self.search_tick(c, regs)
            if done is not None:
                self.search_done(c, done)
            return
        strong = report_seen is not None and report_seen[1]
        if state == FINE:
            # a strong report only clears the resolver flag here
            if done is not None:
                self.schedule(c + FINE_DELAY - 1, "fine_end", (self.entry, done[0]))
            if fine_end is not None and fine_end[0] == self.entry:
                self.go(PLL)
                self.load_next = fine_word(self.coarse, fine_end[1], regs.fine_step)
                self.freq_avg = signed32(self.load_next) << AVG_SHIFT
            return
        if state == PLL:
            if strong:
                self.switch(c)
            if tick:
                self.ticks += 1
                if self.ticks >= regs.fll_settle:
                    self.fll_on = True
                if self.ticks >= max(regs.pll_dwell, 1):
                    self.go(VERIFY)
                    self.window_start = True
            return
        if state == VERIFY:
            if strong and self.restarted:
                # one restart per round
                self.go(SEARCH)
                self.tim_clear_on_search = True
                return
            if strong:
                # the window starts again on the new hypothesis
                self.restarted = True
                self.switch(c)
                self.ticks = 0
                self.window_start = True
                return
            if tick:
                self.ticks += 1
                self.tail_restart = regs.verify_win > TAIL_TICKS and self.ticks == regs.verify_win - TAIL_TICKS
                if self.ticks >= max(regs.verify_win, 1):
                    if passing and ((self.freq_ok and self.move_ok) or (self.restarted and self.freq_near)):
                        self.enter_track()
                    elif passing and not self.restarted:
                        # A drifting frequency or a slipping instant gets one more window
                        # on the same grid and hypothesis. After a restart only a gross
                        # frequency move fails the round.
                        self.restarted = True
                        self.ticks = 0
                        self.window_start = True
                    else:
                        self.go(SEARCH)
                        self.tim_clear_on_search = True
            return
        if state == TRACK:
            if tick:
                self.history_ticks += 1
            short_fail = self.hold_count >= HOLD_PARTS and self.hold_span < 0 and self.quiet
            long_fail = self.hold_count == HOLD_LONG_PARTS and self.hold_long < 0
            hold_fail = regs.hold_enable and (short_fail or long_fail)
            if not all(locks) or hold_fail:
                self.go(LOST)
                # the oldest copy predates the loss, but that of a young lock
                # still carries the acquisition error of I
                self.load_next = self.history[-1][1] & MASK32
                young = self.coast_shift < COAST_SHIFT_LONG
                self.lost_young = young
                self.lost_pull = young and self.lost_far
                self.schedule(c + 1, "load_timing", self.history_integ() if young else self.history[-1][0])
                return
            due = (regs.step_enable and inputs.hunt_long and not inputs.frame_locked and not self.steps_off
                   and self.steps < STEP_MAX)
            if due and self.steps == 1 and self.step_near:
                self.steps_off = True
            elif due:
                # frame search has found no pattern: move the timing by 1/64
                # sample per tick, later on the first step and earlier on the second
                delta = regs.farrow_step >> STEP_SHIFT
                self.step_base = self.mean_line[STEP_BASE_AGE]
                if self.steps == 0:
                    self.step_ref, self.step_hyp = self.step_base, self.hyp
                    self.step_move_clear = True
                else:
                    self.hyp = self.step_hyp
                self.go(STEP)
                self.steps += 1
                self.schedule(c + 1, "load_timing",
                              sat(self.step_base + (delta if self.steps == 1 else -delta), 26))
                return
            if tick and self.history_ticks % HISTORY_TICKS == 0:
                self.history = [(self.history_integ(), self.nco_freq)] + self.history[:-1]
            return
        if state == STEP:
            if tick:
                self.ticks += 1
                limit = STEP_LATE_TICKS if self.steps == 1 else STEP_EARLY_LIMIT
                if self.ticks >= limit or (self.steps == 2 and self.step_reached):
                    self.go(PLL)
                    self.schedule(c + 1, "load_timing", self.step_base)
            return
        if state == LOST:
            if tick:
                self.lost_ticks += 1
                self.ticks += 1
                self.tail_restart = regs.lost_win > TAIL_TICKS and self.ticks == regs.lost_win - TAIL_TICKS
                passed = False
                if self.ticks >= max(regs.lost_win, 1):
                    if self.lost_part == "pll":
                        self.lost_part = "verify"
                        self.window_start = True
                    else:
                        passed = passing
                        self.lost_part = "pll"
                    self.ticks = 0
                if passed:
                    self.enter_track()
                elif self.lost_ticks >= max(regs.lost_timeout, 1):
                    # only a settled lock keeps its restored copy for the search
                    self.go(SEARCH)
                    self.tim_clear_on_search = self.lost_young

    def enter_track(self):
        # the averaged acquisition frequency replaces the last one
        mean = self.freq_avg >> AVG_SHIFT
        self.go(TRACK)
        self.load_next = mean & MASK32
        self.history = [(self.history_integ(), mean)] * HISTORY_DEPTH
        self.history_ticks = 0

    def history_integ(self):
        # the coasting mean M once its window is long, else the history mean H
        if self.coast_shift >= COAST_SHIFT_LONG:
            return self.coast_mean >> COAST_FRAC
        return self.integ_mean >> MEAN_SHIFT

    def switch(self, c):
        # The switching report sets the resolver flag in place of its own
        # clear, so sync_trellis_lock still follows the report by 4 clocks.
        # The verify grid starts again on the new hypothesis.
        self.hyp ^= 1
        self.start_at.add(c + 1)
        when = c + RESOLVER_DELAY - 1 - REPORT_DELAY
        self.events[when] = [("resolver", 1) if kind == "resolver" else (kind, value)
                             for kind, value in self.events[when]]

    def search_done(self, c, done):
        s = self.search
        if s["phase"] != "dwell":
            return
        index, hyp, contrast = done
        if s["d"] == 0 or contrast > s["best"]:
            s["best"], s["index"], s["hyp"], s["b"] = contrast, index, hyp, s["d"]
        if s["d"] < 3:
            self.slip_at.add(c + SLIP_DELAY)
            self.start_at.add(c + SLIP_DELAY)
            s["d"] += 1
        else:
            # the pick takes until the fourth clock, and a tick decided before
            # then is not counted
            s["phase"] = "pick"
            s["slips"] = (s["b"] + 1) % 4
            self.schedule(c + PICK_DELAY, "search_final", self.entry)

    def search_tick(self, c, regs):
        s = self.search
        if s["phase"] != "final":
            return
        if s["slips"] > 0:
            s["slips"] -= 1
            self.slip_at.add(c + RETURN_SLIP_DELAY - TICK_DELAY)
            return
        # Below dwell 3 the return takes a whole symbol more, which swaps the parity
        # of every later symbol and with it the bank of each hypothesis.
        self.hyp = s["hyp"] ^ int(s["b"] < 3)
        self.coarse = coarse_word(s["index"], regs.coarse_step)
        self.load_next = self.coarse
        self.go(FINE)


# ----------------------------------------------------------------------------
# Search unit stand-in
# ----------------------------------------------------------------------------
ROT_DELAY = 2              # ssp_srch_valid to ssp_rot_valid of the same symbol
DONE_DELAY = 13            # last slot to srch_done
SLOTS = {MODE_COARSE: 16, MODE_FINE: 15}


class SearchStub:
    """Dwell timing of pcpm_srch, with the results given by answer(mode, hyp_sel).

    Call done(c) for the srch_done of clock c before the controller runs,
    and observe(c, tick, outputs) with the controller outputs of that clock.
    A result that would reach the controller in the clock of a tick decision
    (listed in avoid) is moved one clock later.
    """

    def __init__(self, coarse_dwell, fine_dwell, answer, avoid=()):
        self.dwell = {MODE_COARSE: max(coarse_dwell, 1), MODE_FINE: max(fine_dwell, 1)}
        self.answer = answer
        self.avoid = set(avoid)
        self.mode = MODE_OFF
        self.rot = set()
        self.results = {}

    def done(self, c):
        return self.results.pop(c, None)

    def observe(self, c, tick, outputs):
        if tick:
            self.rot.add(c + ROT_DELAY)
        if outputs["srch_start"]:
            self.mode = outputs["srch_mode"]
            self.hyp = outputs["hyp_sel"]
            self.counted = 0
            self.results.clear()
            self.rot.discard(c)
            return
        if c not in self.rot:
            return
        self.rot.discard(c)
        if self.mode not in SLOTS or self.counted >= SRCH_GUARD + self.dwell[self.mode]:
            return
        self.counted += 1
        if self.counted == SRCH_GUARD + self.dwell[self.mode]:
            when = c + SLOTS[self.mode] + DONE_DELAY
            while when - TICK_DELAY in self.avoid:
                when += 1
            self.results[when] = self.answer(self.mode, self.hyp)
