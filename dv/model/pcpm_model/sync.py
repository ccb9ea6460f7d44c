# ============================================================================
# sync.py : timing loop, lock detectors and acquisition controller
# ============================================================================

from collections import defaultdict
from dataclasses import dataclass

IDLE, SEARCH, FLL, PLL, VERIFY, TRACK, LOST = range(7)
STATE_NAMES = ("IDLE", "SEARCH", "FLL", "PLL", "VERIFY", "TRACK", "LOST")
RUNNING = (PLL, VERIFY, TRACK)
LOOP_DELAY = 5             # strobe to I and p, corr one clock later
FLAG_DELAY = {"car": 5, "tim": 6, "trl": 5}
REPORT_DELAY = 2           # resolver report to the controller
RESOLVER_DELAY = 4         # resolver report to sync_trellis_lock
TICK_DELAY = 1             # ssp_srch_valid to its decision
SLIP_DELAY = 4             # last tick of dwells 0 to 2 to sync_slip
RETURN_SLIP_DELAY = 2      # tick to each final slip
SEARCH_GUARD = 4
SETTLE_TICKS = 16

# decoded outputs per state: fll_en, pll_en, gear, freq_hold, out_en
DECODE = {
    IDLE: (0, 0, 0, 0, 0),
    SEARCH: (1, 0, 0, 0, 0),
    FLL: (1, 0, 0, 0, 0),
    PLL: (0, 1, 0, 0, 0),
    VERIFY: (0, 1, 0, 0, 0),
    TRACK: (0, 1, 1, 0, 1),
    LOST: (0, 1, 0, 1, 0),
}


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
    search_dwell: int = 128
    fll_dwell: int = 500
    pll_dwell: int = 500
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
    fll_settle: int = 0x0020


@dataclass
class SyncInputs:
    dec: tuple = None          # (yon_re, yon_im, ye_re, yl_re)
    srch: tuple = None         # (a, b)
    res: tuple = None          # (winner, margin)
    metric: int = None
    fll_err: int = 0
    restart: bool = False
    commit: bool = False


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


class Sync:
    """Clock-by-clock model of pcpm_sync."""

    def __init__(self):
        self.cycle = 0
        self.state = IDLE
        self.entered = False
        self.hyp = 0
        self.integ = 0
        self.prop = 0
        self.corr = 0
        self.detectors = {name: Window(name != "tim") for name in ("car", "tim", "trl")}
        self.resolver = 1
        self.events = defaultdict(list)
        self.lock_prev = (0, 0, 0)
        self.slip_at = set()
        self.start_state(IDLE)

    # controller bookkeeping
    def start_state(self, state):
        self.ticks = 0
        self.settled = 0
        self.verify_ok = True
        self.search = {"d": 0, "phase": "guard", "a": 0, "b": 0, "best": None, "hyp": 0, "slips": 0}
        self.lost_ticks = 0
        self.lost_part = "pll"

    def locks(self):
        d = self.detectors
        return d["car"].flag, d["tim"].flag, d["trl"].flag & self.resolver

    def schedule(self, when, kind, value=None):
        self.events[when].append((kind, value))

    def clear_all(self, c):
        for name in self.detectors:
            self.detectors[name].clear()
        self.resolver = 1
        self.integ = 0
        self.prop = 0
        for when in list(self.events):
            self.events[when] = [e for e in self.events[when] if e[0] == "tick"]

    def clock(self, inputs, regs):
        c = self.cycle
        state = self.state
        pending = self.events.pop(c, [])
        locks = self.locks()
        fll_en, pll_en, gear, freq_hold, out_en = DECODE[state]
        outputs = {
            "state": state, "fll_en": fll_en, "pll_en": pll_en, "dc_freeze": pll_en, "gear": gear,
            "freq_hold": freq_hold, "lost": int(state == LOST), "out_en": out_en,
            "loop_clear": int(self.entered and state in (IDLE, SEARCH)),
            "slip": int(c in self.slip_at), "hyp_sel": self.hyp,
            "timing_corr": self.corr, "timing_int": self.integ,
            "car_lock": locks[0], "tim_lock": locks[1], "trl_lock": locks[2],
            "ev_lock": int(self.entered and state == TRACK), "ev_lost": int(self.entered and state == LOST),
        }
        self.slip_at.discard(c)
        clear = outputs["loop_clear"] or state == IDLE

        # scheduled register writes of this clock
        report_seen = None
        tick = None
        integ_next, prop_next = self.integ, self.prop
        flag_writes = {}
        resolver_next = self.resolver
        for kind, value in pending:
            if kind == "loop":
                integ_next, prop_next = value
            elif kind == "flag":
                flag_writes[value[0]] = value[1]
            elif kind == "report":
                report_seen = value
            elif kind == "tick":
                tick = value
            elif kind == "resolver":
                resolver_next = value

        # timing detector and loop filter
        if inputs.dec is not None and not clear:
            yon_re, yon_im, ye_re, yl_re = inputs.dec
            d = yl_re - ye_re
            if state in RUNNING:
                e = max(-32767, min(32767, d))
                kp, ki = (regs.tim_kp_trk, regs.tim_ki_trk) if gear else (regs.tim_kp_acq, regs.tim_ki_acq)
                w = e << 14
                base = self.pending_integ(c)
                self.schedule(c + LOOP_DELAY - 1, "loop", (sat(base + (w >> ki), 26), w >> kp))
            self.detect("car", yon_re - abs(yon_im), regs.car_win, regs.car_on, regs.car_off, c)
            self.detect("tim", abs(d), regs.tim_win, regs.tim_on, regs.tim_off, c)
        if inputs.metric is not None and not clear:
            self.detect("trl", inputs.metric, regs.trl_win, regs.trl_on, regs.trl_off, c)
        if inputs.res is not None and not clear:
            winner, margin = inputs.res
            lead = margin if self.hyp == 0 else -margin
            firm = winner == self.hyp and -lead >= regs.res_switch
            strong = winner != self.hyp and lead >= regs.res_switch
            self.schedule(c + RESOLVER_DELAY - 1, "resolver", int(not strong))
            self.schedule(c + REPORT_DELAY, "report", (firm, strong))
        if inputs.srch is not None:
            self.schedule(c + TICK_DELAY, "tick", (inputs.srch[0], inputs.srch[1], inputs.fll_err))

        # controller
        self.decide(c, tick, inputs, regs, state, locks, report_seen)

        # end of clock
        for name, flag in flag_writes.items():
            self.detectors[name].flag = flag
        if self.switched:
            resolver_next = 1
        self.resolver = resolver_next
        if state not in RUNNING:
            prop_next = 0
        self.corr = sat(self.integ + self.prop, 26)
        self.integ, self.prop = integ_next, prop_next
        if clear:
            self.clear_all(c)
        self.lock_prev = locks
        self.entered = self.next_state_entered
        self.state = self.next_state_value
        self.cycle += 1
        return outputs

    def pending_integ(self, c):
        """Integrator value that a new strobe adds to, after writes in flight."""
        value = self.integ
        for when in sorted(self.events):
            for kind, item in self.events[when]:
                if kind == "loop":
                    value = item[0]
        return value

    def detect(self, name, value, log2, on, off, c):
        flag = self.detectors[name].add(value, log2, on, off)
        if flag is not None:
            self.schedule(c + FLAG_DELAY[name] - 1, "flag", (name, flag))

    def go(self, state):
        self.next_state_value = state
        self.next_state_entered = True
        self.start_state(state)

    def decide(self, c, tick, inputs, regs, state, locks, report_seen):
        self.next_state_value = state
        self.next_state_entered = False
        self.switched = False
        fell = any(p == 1 and n == 0 for p, n in zip(self.lock_prev, locks))

        if not regs.enable:
            if state != IDLE:
                self.go(IDLE)
            return
        if inputs.restart or inputs.commit:
            self.go(SEARCH)
            return
        if state == IDLE:
            self.go(SEARCH)
            return
        if state == SEARCH:
            if tick:
                self.search_tick(c, tick, regs)
            return
        firm = report_seen is not None and report_seen[0]
        strong = report_seen is not None and report_seen[1]
        if state == FLL:
            if strong:
                self.switch(c)
            if firm or strong:
                self.go(PLL)
                return
            if tick:
                self.ticks += 1
                settled = regs.fll_settle != 0 and abs(tick[2]) < regs.fll_settle
                self.settled = self.settled + 1 if settled else 0
                if self.ticks >= max(regs.fll_dwell, 1) or self.settled >= SETTLE_TICKS:
                    self.go(PLL)
            return
        if state == PLL:
            if strong:
                self.switch(c)
            if tick:
                self.ticks += 1
                if self.ticks >= max(regs.pll_dwell, 1):
                    self.go(VERIFY)
            return
        if state == VERIFY:
            if strong:
                self.switch(c)
                self.go(PLL)
                return
            cleared = fell or (report_seen is not None and not firm)
            if cleared:
                self.verify_ok = False
            if tick:
                self.ticks += 1
                if self.ticks >= max(regs.verify_win, 1):
                    if self.verify_ok and not cleared and all(locks):
                        self.go(TRACK)
                    else:
                        self.go(SEARCH)
            return
        if state == TRACK:
            if not all(locks):
                self.go(LOST)
            return
        if state == LOST:
            cleared = fell or (report_seen is not None and not firm)
            if cleared:
                self.verify_ok = False
            if tick:
                self.lost_ticks += 1
                self.ticks += 1
                passed = False
                if self.ticks >= max(regs.lost_win, 1):
                    if self.lost_part == "pll":
                        self.lost_part = "verify"
                        self.verify_ok = True
                    else:
                        passed = self.verify_ok and not cleared and all(locks)
                        self.lost_part = "pll"
                    self.ticks = 0
                if passed:
                    self.go(TRACK)
                elif self.lost_ticks >= max(regs.lost_timeout, 1):
                    self.go(SEARCH)

    def switch(self, c):
        # The switching report leaves the resolver flag set, so its own clear,
        # due one clock later, is turned into a set.
        self.hyp ^= 1
        self.switched = True
        when = c + RESOLVER_DELAY - 1 - REPORT_DELAY
        self.events[when] = [("resolver", 1) if kind == "resolver" else (kind, value)
                             for kind, value in self.events[when]]

    def search_tick(self, c, tick, regs):
        s = self.search
        self.ticks += 1
        if s["phase"] == "guard":
            if self.ticks >= SEARCH_GUARD:
                s["phase"] = "dwell"
                self.ticks = 0
            return
        if s["phase"] == "dwell":
            s["a"] += tick[0]
            s["b"] += tick[1]
            if self.ticks < max(regs.search_dwell, 1):
                return
            hyp, value = (1, s["b"]) if s["b"] > s["a"] else (0, s["a"])
            if s["d"] == 0 or value > s["best"]:
                s["best"], s["hyp"], s["index"] = value, hyp, s["d"]
            s["a"] = s["b"] = 0
            self.ticks = 0
            if s["d"] < 3:
                self.slip_at.add(c + SLIP_DELAY - TICK_DELAY)
                s["d"] += 1
                s["phase"] = "guard"
            else:
                s["phase"] = "final"
                s["slips"] = (s["index"] + 1) % 4
            return
        if s["slips"] > 0:
            s["slips"] -= 1
            self.slip_at.add(c + RETURN_SLIP_DELAY - TICK_DELAY)
            return
        # Below dwell 3 the return takes a whole symbol more, which swaps the parity
        # of every later symbol and with it the bank of each hypothesis.
        self.hyp = s["hyp"] ^ int(s["index"] < 3)
        self.go(FLL)
