import math

import numpy as np

# formats and sizes
SAMPLE_W = 20
WORD_W = 16
COEF_W = 18
COEF_FRAC = 16
GAIN_W = 16
UNITY = 4096
GAIN_ENTRIES = 32
DELAY_DEPTH = 256
ENVELOPE_W = 24
TICKS_PER_SAMPLE = 80

# output stages
FULL_SCALE = 32768
STABLE_RANGE = 24576
CIC_GAIN_NUM = 6400
CIC_GAIN_DEN = 8192
CIC_GAIN = CIC_GAIN_NUM / CIC_GAIN_DEN
CIC_SHIFT = 13
INTEGRATOR_W = 30
M1_BOUND = 1 << 17
M2_BOUND = 1 << 19

# timing in cycles
CYCLES_PER_SAMPLE = 4000
PDM_PERIOD = 50
PDM_PHASE = 25
SCHEDULE_CYCLES = 26
TAKE_RULE = 26
FIRST_BIT_TICKS = 4

# states
OFF = "OFF"
FILL = "FILL"
FADE_IN = "FADE_IN"
ON = "ON"
FADE_OUT = "FADE_OUT"
FLUSH = "FLUSH"
STATES = (OFF, FILL, FADE_IN, ON, FADE_OUT, FLUSH)
FLUSH_SAMPLES = 3
FADE_SHIFT_MAX = 12

CFG_FIELDS = ("enable", "fade_shift", "attack_shift", "release_shift", "delay", "ceiling")
SECTION_FIELDS = ("b0", "b1", "b2", "a1", "a2")
RESET_CFG = {"enable": 0, "fade_shift": 6, "attack_shift": 4, "release_shift": 10, "delay": 0, "ceiling": 32767}
RESET_SECTION = [1 << COEF_FRAC, 0, 0, 0, 0]

LOG_TABLE = tuple(int(math.floor(64 * math.log2(1 + k / 32) + 0.5)) for k in range(32))


def saturate(value, width):
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    return low if value < low else high if value > high else value


def wrap(value, width):
    half = 1 << (width - 1)
    return ((value + half) & ((half << 1) - 1)) - half


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# register words

def decode(cfg_words, section_words):
    word0, word1 = (int(word) & 0xFFFFFFFF for word in cfg_words)
    cfg = {
        "enable": word0 & 1,
        "fade_shift": (word0 >> 8) & 0xF,
        "attack_shift": (word0 >> 16) & 0xF,
        "release_shift": (word0 >> 20) & 0xF,
        "delay": (word0 >> 24) & 0xFF,
        "ceiling": word1 & 0x7FFF,
    }
    words = [int(word) for word in section_words]
    if len(words) != 10:
        raise ValueError("ten section words expected, got %d" % len(words))
    sections = [[signed(word, COEF_W) for word in words[5 * index:5 * index + 5]] for index in range(2)]
    return cfg, sections


def encode(cfg, sections):
    word0 = ((cfg["enable"] & 1) | (cfg["fade_shift"] & 0xF) << 8 | (cfg["attack_shift"] & 0xF) << 16
             | (cfg["release_shift"] & 0xF) << 20 | (cfg["delay"] & 0xFF) << 24)
    word1 = cfg["ceiling"] & 0x7FFF
    section_words = [value & ((1 << COEF_W) - 1) for section in sections for value in section]
    return [word0, word1], section_words


def reset_sections():
    return [list(RESET_SECTION), list(RESET_SECTION)]


# cycles from the handover at phase c of the sample period to the take tick, and to the first bit
def take_offset(handover_phase):
    earliest = handover_phase + TAKE_RULE
    return earliest + (PDM_PHASE - earliest) % PDM_PERIOD - handover_phase


def fixed_delay(handover_phase, delay=0):
    return take_offset(handover_phase) + FIRST_BIT_TICKS * PDM_PERIOD + CYCLES_PER_SAMPLE * delay


# one handover

class AcoSample:
    __slots__ = ("x", "s", "phi", "state", "clip", "overflow", "take", "en", "bits", "xm", "overload", "settled")

    def __init__(self, x, s, phi, state, clip, overflow, take, en, bits, xm, overload, settled):
        self.x = x
        self.s = s
        self.phi = phi
        self.state = state
        self.clip = clip
        self.overflow = overflow
        self.take = take
        self.en = en
        self.bits = bits
        self.xm = xm
        self.overload = overload
        self.settled = settled

    def __repr__(self):
        return "AcoSample(x=%d s=%d phi=%d %s clip=%d overflow=%d take=%d en=%d overload=%d)" % (
            self.x, self.s, self.phi, self.state, self.clip, self.overflow, self.take, int(self.en[0]),
            self.overload)


class AcoModel:
    def __init__(self):
        self.state = OFF
        self.phi = 0
        self.count = 0
        self.flush_count = 0
        self.output_on = False
        self.pending_gains = [UNITY] * GAIN_ENTRIES
        self.active_gains = [UNITY] * GAIN_ENTRIES
        self.written = False
        self.swap_pending = False
        self.delay = RESET_CFG["delay"]
        self.sections = reset_sections()
        self.ram = [None] * DELAY_DEPTH
        self.write_pointer = 0
        self.unknown_reads = 0
        self.peak_m1 = 0
        self.peak_m2 = 0
        self.clear()

    def clear(self):
        self.filter_state = [0, 0, 0, 0, 0, 0]
        self.residues = [[0, 0], [0, 0]]
        self.envelope = 0
        self.comb = [0, 0, 0]
        self.integrators = [0, 0, 0]
        self.m1 = 0
        self.m2 = 0

    # host and commit

    # both return the error flag of the response, a write in a commit cycle comes after that commit()
    def table_write(self, k, value):
        if not 0 <= k < GAIN_ENTRIES:
            return True
        self.pending_gains[k] = int(value) & ((1 << GAIN_W) - 1)
        self.written = True
        return False

    def table_read(self, k):
        if not 0 <= k < GAIN_ENTRIES:
            return 0, True
        return self.pending_gains[k], False

    def commit(self):
        if self.state != OFF and self.written:
            self.swap_pending = True
            self.written = False

    def pending(self, cfg, sections):
        return self.swap_pending or cfg["delay"] != self.delay or [list(map(int, section)) for section in
                                                                   sections] != self.sections

    def load(self, cfg, sections):
        self.delay = int(cfg["delay"])
        self.sections = [[int(value) for value in section] for section in sections]
        self.active_gains = list(self.pending_gains)
        self.written = False
        self.swap_pending = False
        self.count = 0

    # sample schedule

    # the rounding residue e = total - 2^16 q of each section returns as 2 e1 - e2
    def section(self, index, total):
        e1, e2 = self.residues[index]
        total += 2 * e1 - e2
        rounded = (total + (1 << 15)) >> 16
        self.residues[index] = [total - (rounded << 16), e1]
        overflow = not -(1 << 19) <= rounded < 1 << 19
        return saturate(rounded, SAMPLE_W), overflow

    def crossover(self, x):
        p1, p2, w1, w2, y1, y2 = self.filter_state
        b0, b1, b2, a1, a2 = self.sections[0]
        w, overflow1 = self.section(0, b0 * x + b1 * p1 + b2 * p2 - a1 * w1 - a2 * w2)
        b0, b1, b2, a1, a2 = self.sections[1]
        y, overflow2 = self.section(1, b0 * w + b1 * w1 + b2 * w2 - a1 * y1 - a2 * y2)
        self.filter_state = [x, p1, w, w1, y, y1]
        return y, overflow1 or overflow2

    # a word that was never written is a defect of the fill rule, so it is counted and read as zero
    def delay_line(self, y, filling):
        self.ram[self.write_pointer] = saturate((y + 8) >> 4, WORD_W)
        word = self.ram[(self.write_pointer - self.delay) % DELAY_DEPTH]
        self.write_pointer = (self.write_pointer + 1) % DELAY_DEPTH
        if filling:
            return 0
        if word is None:
            self.unknown_reads += 1
            return 0
        return word

    def gain(self, d, cfg):
        target = min(abs(d), 32767) << 8
        envelope = self.envelope
        if target > envelope:
            envelope += (target - envelope) >> cfg["attack_shift"]
        else:
            envelope -= (envelope - target) >> cfg["release_shift"]
        self.envelope = envelope

        if envelope == 0:
            level = 0
        else:
            position = envelope.bit_length() - 1
            if position >= 5:
                mantissa = (envelope >> (position - 5)) & 31
            else:
                mantissa = (envelope << (5 - position)) & 31
            level = 64 * position + LOG_TABLE[mantissa]
        index = min(max(level - 512, 0), 1023)
        low = index >> 5
        fraction = index & 31
        high = min(low + 1, GAIN_ENTRIES - 1)
        gains = self.active_gains
        return gains[low] + (((gains[high] - gains[low]) * fraction + 16) >> 5)

    def process(self, x, cfg, phi, filling):
        y, overflow = self.crossover(x)
        d = self.delay_line(y, filling)
        g = self.gain(d, cfg)
        amplified = (d * g + 2048) >> 12
        ceiling = cfg["ceiling"]
        clip = amplified > ceiling or amplified < -ceiling
        limited = min(max(amplified, -ceiling), ceiling)
        return (limited * phi + 2048) >> 12, clip, overflow

    # output stages

    # closed form of the three integrators over the ticks from the take, of which the first steps ones step
    def interpolate(self, s, steps=TICKS_PER_SAMPLE):
        i1, i2, i3 = self.integrators
        c1 = s - self.comb[0]
        c2 = c1 - self.comb[1]
        c3 = c2 - self.comb[2]
        self.comb = [s, c1, c2]

        first = i1 + c3
        before = np.minimum(np.arange(TICKS_PER_SAMPLE, dtype=np.int64), steps) - 1
        third = i3 + i2 + before * (i2 + i1) + first * before * (before - 1) // 2
        third[0] = i3
        half = 1 << (INTEGRATOR_W - 1)
        third = ((third + half) & ((half << 1) - 1)) - half
        last = steps - 1
        self.integrators = [wrap(first, INTEGRATOR_W), wrap(i2 + i1 + last * first, INTEGRATOR_W),
                            wrap(i3 + i2 + last * (i2 + i1) + first * last * (last - 1) // 2, INTEGRATOR_W)]
        return np.clip((third + 4096) >> CIC_SHIFT, -STABLE_RANGE, STABLE_RANGE).astype(np.int32)

    def modulate(self, inputs):
        m1 = self.m1
        m2 = self.m2
        peak1 = self.peak_m1
        peak2 = self.peak_m2
        bits = []
        overload = 0
        for value in inputs:
            if m2 >= 0:
                bits.append(1)
                m1 += value - FULL_SCALE
                m2 += m1 - FULL_SCALE
            else:
                bits.append(0)
                m1 += value + FULL_SCALE
                m2 += m1 + FULL_SCALE
            if -M1_BOUND < m1 < M1_BOUND and -M2_BOUND < m2 < M2_BOUND:
                if m1 > peak1 or -m1 > peak1:
                    peak1 = abs(m1)
                if m2 > peak2 or -m2 > peak2:
                    peak2 = abs(m2)
            else:
                peak1 = max(peak1, abs(m1))
                peak2 = max(peak2, abs(m2))
                m1 = 0
                m2 = 0
                overload += 1
        self.m1 = m1
        self.m2 = m2
        self.peak_m1 = peak1
        self.peak_m2 = peak2
        return np.array(bits, dtype=np.int8), overload

    def idle(self, x):
        zeros = np.zeros(TICKS_PER_SAMPLE, dtype=np.int8)
        return AcoSample(int(x), 0, 0, OFF, False, False, False, zeros, zeros.copy(),
                         np.zeros(TICKS_PER_SAMPLE, dtype=np.int32), 0, False)

    # One handover, with cfg and sections as committed in its cycle. state is the state the sample is
    # processed in, and en, bits and xm cover the 80 ticks from its take tick.
    def sample(self, x, cfg, sections):
        x = int(x)
        enable = bool(cfg["enable"])
        step = 1 << (FADE_SHIFT_MAX - min(int(cfg["fade_shift"]), FADE_SHIFT_MAX))
        sections = [[int(value) for value in section] for section in sections]

        # decisions at the handover
        state = self.state
        if state == OFF:
            if not enable:
                return self.idle(x)
            self.clear()
            self.load(cfg, sections)
            state = FILL
        elif state == FILL:
            if not enable:
                if not self.output_on:
                    self.state = OFF
                    return self.idle(x)
                state = FLUSH
                self.flush_count = 0
            elif self.count == 0 or self.pending(cfg, sections):
                self.load(cfg, sections)
        elif state in (ON, FADE_IN):
            if not enable or self.pending(cfg, sections):
                state = FADE_OUT

        # fade gain of this sample
        if state == FADE_IN:
            phi = min(self.phi + step, UNITY)
        elif state == ON:
            phi = UNITY
        elif state == FADE_OUT:
            phi = max(self.phi - step, 0)
        else:
            phi = 0
        self.phi = phi

        filling = state == FILL and self.count + 1 <= self.delay
        s, clip, overflow = self.process(x, cfg, phi, filling)

        # next state
        following = state
        steps = TICKS_PER_SAMPLE
        if state == FILL:
            self.count += 1
            if self.count == self.delay + 1:
                following = FADE_IN
                self.output_on = True
        elif state == FADE_IN:
            if phi == UNITY:
                following = ON
        elif state == FADE_OUT:
            if phi == 0:
                following = FILL if enable else FLUSH
                self.count = 0
                self.flush_count = 0
        elif state == FLUSH:
            self.flush_count += 1
            if self.flush_count == FLUSH_SAMPLES:
                following = OFF
                self.output_on = False
                steps = 1
        self.state = following

        # the ticks from the take
        xm = self.interpolate(s, steps)
        bits, overload = self.modulate(xm[:steps].tolist())
        if self.output_on:
            en = np.ones(TICKS_PER_SAMPLE, dtype=np.int8)
        else:
            en = np.zeros(TICKS_PER_SAMPLE, dtype=np.int8)
            bits = np.zeros(TICKS_PER_SAMPLE, dtype=np.int8)
        settled = following == ON and not self.pending(cfg, sections)
        return AcoSample(x, s, phi, state, clip, overflow, True, en, bits, xm, overload, settled)

    def run(self, inputs, cfg, sections):
        return [self.sample(x, cfg, sections) for x in inputs]


def stream(samples):
    bits = np.concatenate([item.bits for item in samples if item.take])
    en = np.concatenate([item.en for item in samples if item.take])
    xm = np.concatenate([item.xm for item in samples if item.take])
    return bits, en, xm
