# ============================================================================
# fs.py : frame synchronizer and byte output model
# ============================================================================

from dataclasses import dataclass, field

SEARCH, CHECK, LOCK, FLYWHEEL = 0, 1, 2, 3
STATE_NAMES = ("SEARCH", "CHECK", "LOCK", "FLYWHEEL")
FIFO_DEPTH = 256
ADMIT_LIMIT = 254          # largest FIFO count that still admits a byte
VARY_LAG = 4               # bits, two symbols
REPEAT_LAG = 16            # bits, eight symbols, of the repeat test of the judgement
SPAN_HEAD = 20             # bits after a sync pattern left out of the payload span
SPAN_TAIL = 12             # bits before a sync pattern left out of the payload span
JUDGE_MIN = 128            # counted bits of one payload judgement
STEP_MIN = 2               # index change against the symbol two before that counts as a step
DIFFER_MIN = 16            # compared bits that must differ from the bit 16 earlier
DISTANCE_NONE = 127        # best match of a lock before its first
INEXACT_RUN = 2            # inexact sync matches in a row that read as an alias


# ----------------------------------------------------------------------------
# Configuration
# ----------------------------------------------------------------------------
@dataclass
class FrameConfig:
    bit_map: int = 0xE4
    pattern: int = 0xFE6B2840
    sync_len: int = 32
    tolerance: int = 2
    checks: int = 2
    flywheel: int = 3
    frame_len: int = 1024

    @property
    def length(self):
        return min(max(self.sync_len, 16), 64)

    @property
    def frame_bits(self):
        return max(self.frame_len & ~7, 64)


def config_from_registers(bit_map=0xE4, pattern_lo=0xFE6B2840, pattern_hi=0,
                          sync_cfg=0x03020220, frame_len=0x400):
    return FrameConfig(
        bit_map=bit_map & 0xFF,
        pattern=((pattern_hi & 0xFFFFFFFF) << 32) | (pattern_lo & 0xFFFFFFFF),
        sync_len=sync_cfg & 0x7F,
        tolerance=(sync_cfg >> 8) & 0x3F,
        checks=(sync_cfg >> 16) & 0xF,
        flywheel=(sync_cfg >> 24) & 0xF,
        frame_len=frame_len & 0xFFFF,
    )


@dataclass
class Counters:
    frame_lock: int = 0
    frame_loss: int = 0
    overflow: int = 0
    drop_byte: int = 0
    trunc_frame: int = 0
    frame_done: int = 0
    sync_err: int = 0


# ----------------------------------------------------------------------------
# Model
# ----------------------------------------------------------------------------
@dataclass
class FrameSync:
    """Bit-level model of pcpm_fs, one call of step() per decided symbol.

    Level inputs (out_en, lost) apply to the whole symbol, and strobes
    (commit, commit_frame, restart) and a datapath reset (soft_reset)
    occur before its bits. With ready
    False the consumer takes nothing during the symbol; with ready True
    it empties the FIFO first, which holds whenever the consumer is
    ready for the 15 or more clocks between symbols.
    """
    cfg: FrameConfig
    state: int = SEARCH
    history: int = 0
    count: int = 0                 # bits since the last restart
    position: int = 0
    confirmed: int = 0
    aligned: bool = False          # a sync check has matched since the SEARCH match
    misses: int = 0
    counted: int = 0               # payload span bits since the last judgement
    varying: int = 0               # of which differ from the bit two symbols before
    stepping: int = 0              # of which belong to a symbol that steps
    symbols: tuple = (0, 0)        # the last two decided symbols, older first
    timed: bool = False            # lock released for delivery by a passing judgement
    mark_now: bool = False         # alias mark since the last judgement
    mark_last: bool = False        # alias mark in the interval before it
    aliased: bool = False          # the last judgement was held back by marks
    inexact: int = 0               # sync matches in a row with bit errors, up to INEXACT_RUN
    exact_seen: bool = False       # an exact sync match since the last judgement
    compared: int = 0              # span bits compared with the bit 16 earlier
    differing: int = 0             # of which differ from it
    best: int = DISTANCE_NONE      # fewest bit errors of a match of the lock
    copied: bool = False           # another window matched as well as the best
    frame_start: int = -1          # first bit of the frame in the packer
    frame_bytes: list = field(default_factory=list)
    dropping: bool = False
    held: tuple = None
    accepted: int = -1
    fifo_count: int = 0
    overflow: bool = False
    bits: list = field(default_factory=list)
    output: list = field(default_factory=list)
    trace: list = field(default_factory=list)
    counters: Counters = field(default_factory=Counters)

    # packer and FIFO
    def write(self, data, first, last):
        self.output.append((data, first, last))
        self.fifo_count += 1

    def drop(self):
        self.counters.drop_byte += 1
        if not self.overflow:
            self.overflow = True
            self.counters.overflow += 1

    def cut(self):
        if self.held is not None:
            data, first, is_last = self.held
            self.write(data, first, True)
            if not is_last:
                self.counters.trunc_frame += 1
            self.held = None
        self.frame_start = -1
        self.dropping = False
        self.overflow = False

    def byte_out(self, data, index):
        first = index == 0
        last = index == self.cfg.frame_bits // 8 - 1
        if first:
            if self.fifo_count <= ADMIT_LIMIT:
                self.held = (data, True, last)
                self.overflow = False
                self.dropping = False
            else:
                self.dropping = True
                self.drop()
        elif self.dropping:
            self.drop()
        elif self.fifo_count <= ADMIT_LIMIT:
            self.write(*self.held[:2], False)
            self.held = (data, False, last)
        else:
            self.write(self.held[0], self.held[1], True)
            self.counters.trunc_frame += 1
            self.held = None
            self.dropping = True
            self.drop()
        if last and self.held is not None:
            self.write(self.held[0], self.held[1], True)
            self.counters.frame_done += 1
            self.held = None
        if last:
            self.frame_start = -1
            self.dropping = False

    def pack(self, index):
        offset = index - self.frame_start
        self.frame_bytes.append(self.bits[index])
        if offset % 8 == 7:
            data = 0
            for b in self.frame_bytes[-8:]:
                data = (data << 1) | b
            self.byte_out(data, offset // 8)

    # state machine
    def accept(self, bit_index):
        self.accepted = bit_index

    @property
    def frames_held(self):
        return self.state in (LOCK, FLYWHEEL) and not (self.timed and self.aligned)

    def alias_held(self):
        return (self.state != SEARCH and not self.timed and self.aliased
                and self.inexact == INEXACT_RUN)

    def enter_search(self):
        if self.state in (LOCK, FLYWHEEL):
            self.counters.frame_loss += 1
        self.state = SEARCH

    def sync_bit(self, bit, lost, gate, steps=False, mark=False):
        cfg = self.cfg
        length = cfg.length
        n = len(self.bits)
        self.bits.append(bit)
        self.history = ((self.history << 1) | bit) & ((1 << 64) - 1)
        self.count += 1
        self.position = (self.position + 1) % cfg.frame_bits
        mask = (1 << length) - 1
        distance = bin((self.history ^ cfg.pattern) & mask).count("1")
        valid = self.count >= length
        match = valid and distance <= cfg.tolerance
        blind = lost or self.state == SEARCH
        judge = self.position == 0 and self.counted >= JUDGE_MIN
        in_span = length + SPAN_HEAD <= self.position <= cfg.frame_bits - 1 - SPAN_TAIL
        varies = n >= VARY_LAG and bit != self.bits[n - VARY_LAG]
        timed = self.timed
        searching = self.state == SEARCH
        synced = not lost and match and (searching or self.position == length - 1)
        repeat_bit = in_span and self.position >= length + SPAN_HEAD + REPEAT_LAG
        differs = n >= REPEAT_LAG and bit != self.bits[n - REPEAT_LAG]
        # A window off the check position that matches better than every
        # match of the lock becomes the new candidate
        other = (not searching and not lost and self.position != length - 1 and match)
        rematch = other and distance < self.best
        if rematch:
            if self.state in (LOCK, FLYWHEEL):
                self.counters.frame_loss += 1
            self.state = SEARCH
            searching = True
            blind = True
            synced = True
        if synced:
            run = 0 if rematch else self.inexact
            self.inexact = 0 if distance == 0 else min(run + 1, INEXACT_RUN)
        elif searching or lost:
            self.inexact = 0

        if lost:
            self.aligned = False
        elif self.state == SEARCH:
            if match:
                self.position = length - 1
                self.aligned = False
                if cfg.checks == 0:
                    self.state = LOCK
                    self.misses = 0
                    self.counters.frame_lock += 1
                else:
                    self.state = CHECK
                    self.confirmed = 0
        elif self.position == length - 1:
            if self.state == CHECK:
                if match:
                    self.aligned = True
                    if self.confirmed + 1 >= cfg.checks:
                        self.state = LOCK
                        self.misses = 0
                        self.counters.frame_lock += 1
                        if timed:
                            self.accept(n)
                    else:
                        self.confirmed += 1
                else:
                    self.state = SEARCH
            else:
                if distance != 0 or not valid:
                    self.counters.sync_err += 1
                # Frames come only from an alignment that a check has
                # confirmed, which a SEARCH match without checks is not, and
                # an unconfirmed alignment gets no flywheel: its first miss
                # returns to SEARCH, as a miss in CHECK does
                if match:
                    self.state = LOCK
                    self.misses = 0
                    self.aligned = True
                    if timed:
                        self.accept(n)
                elif self.aligned and self.misses < cfg.flywheel:
                    self.state = FLYWHEEL
                    self.misses += 1
                    if timed:
                        self.accept(n)
                else:
                    self.enter_search()

        # The first judgement with a quarter of the payload varying and an
        # eighth stepping releases the lock; a failed one leaves the release
        # as it is
        # A judgement passes only without alias marks back to the judgement
        # before the last
        if searching and not match:
            self.aliased = False
        exact_now = synced and distance == 0
        if synced and (searching or distance < self.best):
            self.best = distance
        copied_now = other and not rematch and distance == self.best
        if blind:
            self.counted = 0
            self.varying = 0
            self.stepping = 0
            self.timed = False
            self.mark_now = self.mark_now or mark
            self.exact_seen = exact_now
            self.compared = 0
            self.differing = 0
            self.copied = False
        elif judge:
            # A payload that repeats every eight symbols needs an exact sync
            # match, because at a carrier alias its patterns carry errors
            marked = self.mark_now or self.mark_last or mark
            unrepeated = self.differing >= DIFFER_MIN and 4 * self.differing >= self.compared
            self.timed = self.timed or (4 * self.varying >= self.counted
                                        and 8 * self.stepping >= self.counted
                                        and not marked
                                        and (unrepeated or (self.exact_seen and not self.copied)))
            self.exact_seen = False
            self.compared = 0
            self.differing = 0
            self.copied = False
            self.aliased = marked
            self.mark_last = self.mark_now or mark
            self.mark_now = mark
            self.counted = 0
            self.varying = 0
            self.stepping = 0
        else:
            self.mark_now = self.mark_now or mark
            self.exact_seen = self.exact_seen or exact_now
            self.copied = self.copied or copied_now
            if repeat_bit:
                self.compared += 1
                self.differing += int(differs)
            if in_span:
                self.counted += 1
                self.varying += int(varies)
                self.stepping += int(steps)
        self.trace.append((n, self.state, self.position, distance if valid else -1))

        # An accepted frame takes its first L bits at once, so its bytes
        # are out by the time its last bit is in.
        if gate and self.accepted == n:
            self.frame_start = n - length + 1
            self.frame_bytes = []
            for index in range(self.frame_start, n):
                self.pack(index)
        if gate and self.frame_start >= 0:
            self.pack(n)
        if self.frame_start < 0 and self.state not in (LOCK, FLYWHEEL):
            self.overflow = False

    def restart(self, loss_event=True):
        if loss_event:
            self.enter_search()
        self.state = SEARCH
        self.history = 0
        self.count = 0
        self.bits = []
        self.accepted = -1
        self.position = 0
        self.confirmed = 0
        self.aligned = False
        self.misses = 0
        self.counted = 0
        self.varying = 0
        self.stepping = 0
        self.timed = False
        self.mark_now = False
        self.mark_last = False
        self.aliased = False
        self.inexact = 0
        self.exact_seen = False
        self.compared = 0
        self.differing = 0
        self.best = DISTANCE_NONE
        self.copied = False

    def step(self, symbol, out_en=True, lost=False, commit=False,
             commit_frame=False, restart=False, ready=True, soft_reset=False,
             alias_mark=False):
        if ready:
            self.fifo_count = 0
        if soft_reset:
            self.restart(loss_event=False)
            self.symbols = (0, 0)
        elif restart or commit_frame:
            self.restart()
        gate = out_en and not lost
        if soft_reset or restart or commit_frame or commit or not gate:
            self.cut()
        dibit = (self.cfg.bit_map >> (2 * symbol)) & 3
        steps = abs(symbol - self.symbols[0]) >= STEP_MIN
        self.symbols = (self.symbols[1], symbol)
        self.sync_bit(dibit >> 1, lost, gate, steps, alias_mark)
        self.sync_bit(dibit & 1, lost, gate, steps, alias_mark)


def frames_from_output(output):
    """Split the byte stream into frames at tlast."""
    frames, current = [], []
    for data, first, last in output:
        current.append((data, first))
        if last:
            frames.append(current)
            current = []
    return frames, current
