# ============================================================================
# conditioner.py : bit-accurate input DC removal, AGC and blanker
# ============================================================================

from dataclasses import dataclass, field, replace

A_MAX = (1 << 20) - 1
FULL_SCALE = 0x7FF0
P_RESET = 1 << 25          # power reference at reset
P_SHIFT = 6                # power reference time constant, 2^6 samples
E_SHIFT = 12               # modulus error to 16 bits
STEP_LEFT = 9              # step scale ahead of the working shift
LEAD_REF = 25              # leading one of M at which the step is not scaled
LEAD_MIN = 16              # smallest leading one of M the step is scaled for
SHIFT_MIN = 5              # smallest DC shift, with margin on stability
STEP_MAX = (1 << 34) - 1   # step range ahead of its placement, 35 bits
DC_FRAC = 19               # fraction bits of both DC estimates
DC_SHIFT_MAX = 19          # larger DC shifts act as 19
COARSE_MAX = 16            # working shift stops here, finer steps above
EST_MAX = (1 << 34) - 8    # clamp of the constant-modulus estimate
STEP_DELAY = 3             # samples from a step to the sample that applies it
GEAR_START = 2             # gear after reset and while disabled
GEAR_WAIT = 256            # moving samples of gear 2, for M to settle
SEL_SHIFT = 6              # selection: estimates apart by more than sqrt(M / 2^6)


def sat16(value):
    return max(-32768, min(32767, value))


def sat_step(value):
    return max(-STEP_MAX - 1, min(STEP_MAX, value))


def geared_shift(dc_shift, gear):
    """DC shift in use: the register's, at least SHIFT_MIN, one lower in
    gear 1 and never below SHIFT_MIN."""
    shift = max(SHIFT_MIN, min(DC_SHIFT_MAX, dc_shift))
    return shift - 1 if gear == 1 and shift > SHIFT_MIN else shift


def working_shift(power, shift):
    """Right shift of the scaled step: the geared DC shift plus the leading
    one of the modulus mean M, at least LEAD_MIN, so that the loop gain is
    M / 2^lead times 2^-shift whatever the level."""
    lead = max(LEAD_MIN, power.bit_length() - 1)
    return shift + lead - LEAD_REF + STEP_LEFT - 3


def sat_modulus(error, power):
    """Modulus error clamped to twice the power of two of M's leading one,
    so that a step after a level rise is no larger than at the level of M."""
    limit = 1 << (max(LEAD_MIN, power.bit_length() - 1) + 1)
    return max(-limit, min(limit - 1, error))


def sat_estimate(value):
    return max(-(1 << 34), min(EST_MAX, value))


def mean_step(error, shift):
    """Step of the input mean: the error over 2^shift, on a grid of 8 up
    to a shift of 16 (a 16-bit fraction), finer by one bit per shift above."""
    clear = min(3, DC_FRAC - shift)
    return (error >> (shift + clear)) << clear


@dataclass
class InputSettings:
    sample_w: int = 16
    dc_shift: int = 12
    dc_enable: bool = True
    agc_ref: int = 0x2000
    agc_attack: int = 6
    agc_decay: int = 6
    agc_enable: bool = True
    imp_mult: int = 0x30
    imp_hold: int = 4
    imp_max_run: int = 64
    imp_enable: bool = True
    imp_lockout: int = 0x400
    clip_run: int = 3
    clip_enable: bool = True
    dc_freeze: bool = False


def settings_from_registers(in_dc=0x10C, in_agc=0x01662000, in_imp=0x01400430, in_lockout=0x400,
                            in_clip=0x103, sample_w=16, dc_freeze=False):
    return InputSettings(
        sample_w=sample_w,
        dc_shift=in_dc & 0x1F, dc_enable=bool((in_dc >> 8) & 1),
        agc_ref=in_agc & 0xFFFF, agc_attack=(in_agc >> 16) & 0xF, agc_decay=(in_agc >> 20) & 0xF,
        agc_enable=bool((in_agc >> 24) & 1),
        imp_mult=in_imp & 0xFF, imp_hold=(in_imp >> 8) & 0xFF, imp_max_run=(in_imp >> 16) & 0xFF,
        imp_enable=bool((in_imp >> 24) & 1), imp_lockout=in_lockout & 0xFFFF,
        clip_run=in_clip & 0xFF, clip_enable=bool((in_clip >> 8) & 1), dc_freeze=dc_freeze)


@dataclass
class InputStage:
    """Sample-by-sample model of pcpm_in from the accepted transfers."""
    est: list = field(default_factory=lambda: [0, 0])
    mean: list = field(default_factory=lambda: [0, 0])
    use_cm: bool = False
    compares: list = field(default_factory=lambda: [False] * STEP_DELAY)
    power: int = P_RESET
    steps: list = field(default_factory=lambda: [[0, 0]] * STEP_DELAY)
    gear: int = GEAR_START
    gear_count: int = 0
    acc: int = 1 << 16
    hold: int = 0
    run: int = 0
    lock: int = 0
    blanking: bool = False
    clip_count: int = 0

    def sample(self, word, s):
        """One accepted tdata word under settings s. Returns the outputs."""
        mask = ~((1 << (16 - s.sample_w)) - 1)
        raw = [word & 0xFFFF, (word >> 16) & 0xFFFF]
        x = [((v ^ 0x8000) - 0x8000) & mask for v in raw]

        # clipped run on the raw rails
        rails = [v >= FULL_SCALE or v <= -FULL_SCALE for v in x]
        both = all(rails)
        either = any(rails)
        start = both and self.clip_count + 1 == s.clip_run
        clip = s.clip_enable and (start or (self.blanking and either))
        locked = self.lock != 0
        sure = (s.imp_enable and self.run < s.imp_max_run
                and ((clip and not locked) or (self.blanking and self.hold != 0)))
        self.clip_count = min(self.clip_count + 1, 255) if both else 0

        # DC removal by the input mean (ya) and the constant-modulus estimate
        # (yc) as the earlier samples left them; the output path takes the
        # selected one
        ya = [sat16(v - (e >> DC_FRAC)) if s.dc_enable else v for v, e in zip(x, self.mean)]
        yc = [sat16(v - (e >> DC_FRAC)) if s.dc_enable else v for v, e in zip(x, self.est)]
        cm_now = self.use_cm

        # input mean update, held on a sure blank
        for rail in range(2):
            if not s.dc_enable:
                self.mean[rail] = 0
            elif not s.dc_freeze and not sure:
                self.mean[rail] = sat_estimate(self.mean[rail] + mean_step(
                    (x[rail] << DC_FRAC) - self.mean[rail], min(DC_SHIFT_MAX, s.dc_shift)))

        # constant-modulus estimate takes the step of the sample STEP_DELAY
        # back, and the selection the compare of that sample
        old = self.steps.pop(0)
        far = self.compares.pop(0)
        for rail in range(2):
            if not s.dc_enable:
                self.est[rail] = 0
            elif not s.dc_freeze:
                self.est[rail] = sat_estimate(self.est[rail] + old[rail])
        if not s.dc_enable:
            self.use_cm = False
        elif not s.dc_freeze:
            self.use_cm = far

        # gain and level
        gain = self.acc >> 4
        ga = [sat16((v * gain + 2048) >> 12) for v in ya]
        gc = [sat16((v * gain + 2048) >> 12) for v in yc]
        g = gc if cm_now else ga
        level = abs(g[0]) + abs(g[1])
        error = s.agc_ref - level

        # impulse blanker
        over = 16 * level > s.imp_mult * s.agc_ref
        trigger = s.imp_enable and (over or clip) and not locked
        want = s.imp_enable and (trigger or (self.blanking and self.hold != 0))
        step = want and self.run >= s.imp_max_run
        blank = want and not step
        if blank:
            self.run += 1
            self.hold = s.imp_hold if trigger else self.hold - 1
        else:
            self.run = 0
            self.hold = 0
        if step:
            self.lock = s.imp_lockout
        elif locked:
            self.lock -= 1
        impulse = blank and not self.blanking

        # DC step: constant-modulus error of its gained sample times its
        # corrected sample, none on a blanked, frozen or disabled sample;
        # selection compare against M before this sample's update
        power = gc[0] * gc[0] + gc[1] * gc[1]
        gap = (ga[0] - gc[0]) ** 2 + (ga[1] - gc[1]) ** 2
        self.compares.append((gap << SEL_SHIFT) > self.power)
        modulus_error = power - self.power
        shift = geared_shift(s.dc_shift, self.gear)
        fine = max(0, shift - COARSE_MAX)
        step_shift = working_shift(self.power, shift - fine)
        error16 = sat16(sat_modulus(modulus_error, self.power) >> E_SHIFT)
        if not blank:
            self.power += modulus_error >> P_SHIFT
        moves = s.dc_enable and not s.dc_freeze and not blank

        # gear: GEAR_START while disabled, 2 for GEAR_WAIT moving samples,
        # 1 for 2^shift, then 0
        if not s.dc_enable:
            self.gear = GEAR_START
            self.gear_count = 0
        elif moves and self.gear != 0:
            if self.gear_count >= (GEAR_WAIT if self.gear == 2 else 1 << shift) - 1:
                self.gear -= 1
                self.gear_count = 0
            else:
                self.gear_count += 1
        self.steps.append([sat_step(((error16 * v) << STEP_LEFT) >> step_shift) << (3 - fine)
                           if moves else 0 for v in yc])
        self.blanking = blank

        # gain update
        if s.agc_enable and not blank:
            shift = s.agc_attack if error < 0 else s.agc_decay
            self.acc = max(0, min(A_MAX, self.acc + (error >> shift)))

        out = (0, 0) if blank else (g[0], g[1])
        removed = self.est if self.use_cm else self.mean
        return {"i": out[0], "q": out[1], "blank": int(blank), "impulse": int(impulse),
                "gain": self.acc >> 4, "dc_i": removed[0] >> DC_FRAC, "dc_q": removed[1] >> DC_FRAC,
                "dc_sel": int(self.use_cm), "blanking": int(self.blanking)}


def run(words, settings, per_sample=None):
    """Process a word stream. per_sample maps an index to new settings."""
    stage = InputStage()
    outputs = []
    s = settings
    for n, word in enumerate(words):
        if per_sample and n in per_sample:
            s = replace(s, **per_sample[n])
        outputs.append(stage.sample(int(word), s))
    return outputs
