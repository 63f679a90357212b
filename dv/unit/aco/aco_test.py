"""Scenario generator and checker for the wci_aco unit testbench.

The generator only builds stimulus. Every expected pin value, status pulse and level comes from
AcoModel, driven with the handovers, commits, table writes and resets the testbench logged.
"""

import bisect
import math
import os
import random
import sys

ROOT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..")
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
import wci_aco_model as model  # noqa: E402

SAMPLE = 4000
HANDOVER = 51
COMMIT = 512
ACCESS = 1500
PDM_PERIOD = 50
PDM_PHASE = 25
TICKS = 80

# first pdm tick at or after this many cycles from the handover takes the sample
TAKE_AFTER = 26
# the levels are compared in this cycle of the period, after the schedule and before a commit
LEVEL_PHASE = 500

FULL = (1 << 19) - 1
LOW = -(1 << 19)
UNITY = 1 << 16
COEF_MAX = (1 << 17) - 1
COEF_MIN = -(1 << 17)
GAIN_MAX = 0xFFFF


def take_cycle(handover):
    earliest = handover + TAKE_AFTER
    return earliest + (PDM_PHASE - earliest) % PDM_PERIOD


if take_cycle(HANDOVER) - HANDOVER != model.take_offset(HANDOVER):
    raise SystemExit("the model takes the sample at another tick than the interface specification")


class Scenario:
    def __init__(self, name):
        self.name = name
        self.rng = random.Random(f"aco-{name}")
        self.items = []
        self.cfg = dict(model.RESET_CFG)
        self.sections = model.reset_sections()
        self.value = 0

    def at(self, cycle, text):
        self.items.append((cycle, len(self.items), text))

    def play(self, period, values):
        """One input value per sample period from period on, returns the period after the last."""
        for value in values:
            value = int(value)
            if not LOW <= value <= FULL:
                raise ValueError(f"{self.name}: input {value} out of range")
            if value != self.value:
                self.at(period * SAMPLE, f"x {value & 0xFFFFF:x}")
                self.value = value
            period += 1
        return period

    def hold(self, period, count, value=0):
        return self.play(period, [value] * count)

    def commit(self, period, section1=None, section2=None, **fields):
        """Committed blocks change in the commit cycle of the period, after that period's handover."""
        unknown = set(fields) - set(model.CFG_FIELDS)
        if unknown:
            raise ValueError(f"unknown aco fields {sorted(unknown)}")
        self.cfg.update(fields)
        if section1 is not None:
            self.sections[0] = list(section1)
        if section2 is not None:
            self.sections[1] = list(section2)
        words, section_words = model.encode(self.cfg, self.sections)
        image = " ".join(f"{word:x}" for word in list(words) + list(section_words))
        self.at(period * SAMPLE + COMMIT, f"cfg {image}")

    def commit_only(self, period):
        self.at(period * SAMPLE + COMMIT, "commit")

    def write(self, period, k, value, phase=ACCESS):
        self.at(period * SAMPLE + phase, f"write {k:x} {value & 0xFFFFFFFF:x}")

    def read(self, period, k, phase=ACCESS + 20):
        self.at(period * SAMPLE + phase, f"read {k:x}")

    def table(self, period, gains, phase=ACCESS):
        for k, value in enumerate(gains):
            self.write(period, k, value, phase + 4 * k)

    def reset(self, period, phase, length):
        self.at(period * SAMPLE + phase, f"reset {length:x}")
        self.cfg = dict(model.RESET_CFG)
        self.sections = model.reset_sections()

    def text(self, end_period):
        lines = [f"{cycle} {text}" for cycle, _, text in sorted(self.items)]
        lines.append(f"{end_period * SAMPLE} end")
        return "\n".join(lines) + "\n"


def tone(frequency, amplitude, count, phase=0.0):
    return [round(amplitude * math.sin(2 * math.pi * frequency * n / 16000 + phase)) for n in range(count)]


def word_input(word):
    """Input whose delay-line word is exactly word with both sections passing it."""
    return max(LOW, min(FULL, 16 * word))


def lowpass(frequency):
    """Second-order Butterworth low-pass by the bilinear transform, quantized to Q2.16."""
    w = math.tan(math.pi * frequency / 16000)
    norm = 1 / (1 + math.sqrt(2) * w + w * w)
    b = [w * w * norm, 2 * w * w * norm, w * w * norm]
    a = [2 * (w * w - 1) * norm, (1 - math.sqrt(2) * w + w * w) * norm]
    return [round(v * UNITY) for v in b + a]


def saturation_edges(b0):
    """Inputs around the two limits of a section with only b0 set: the last one inside and the
    first one beyond, on each side."""
    def q(x):
        return (b0 * x + (1 << 15)) >> 16
    edges = []
    x = 0
    while q(x) <= FULL and x < FULL:
        x += max(1, (FULL - q(x)) * UNITY // b0 // 2)
    while q(x) > FULL:
        x -= 1
    edges += [x, x + 1]
    x = 0
    while q(x) >= LOW and x > LOW:
        x -= max(1, (q(x) - LOW) * UNITY // b0 // 2)
    while q(x) < LOW:
        x += 1
    edges += [x, x - 1]
    return edges


# scenarios

QUICK = {"fade_shift": 0, "delay": 0}


def build_biquad():
    """Rounding ties and both limits of each section, with the fades made short so that every
    coefficient set is a change in ON."""
    s = Scenario("biquad")
    passing = [UNITY, 0, 0, 0, 0]
    half_integrator = [UNITY // 2, 0, 0, -UNITY, 0]

    # ties in section 1, summed by section 2 so that the rounding direction shows in the word
    s.commit(0, section1=[UNITY // 2, 0, 0, 0, 0], section2=[UNITY, 0, 0, -UNITY, 0], enable=1,
             attack_shift=2, release_shift=6, **QUICK)
    p = s.play(1, [1, -1] * 150 + [s.rng.choice([-7, -5, -3, 3, 5, 7]) for _ in range(200)])
    p = s.play(p, [-1, -3] * 100 + [-5, 1] * 100)

    # ties in section 2, before and after the residue of a tie has been fed back
    s.commit(p - 1, section1=passing, section2=half_integrator)
    p = s.play(p, [1, -1, 3, -3] * 100 + [-1] * 100)
    s.commit(p - 1, section2=[UNITY // 2, 0, 0, 0, 0])
    p = s.play(p, [2, 2, 1, 2, 2, -1, 2, 2, 3, 2, 2, -3] * 40)

    # both limits of section 1, exactly at and one step beyond each
    b0 = COEF_MAX
    s.commit(p - 1, section1=[b0, 0, 0, 0, 0], section2=passing)
    edges = saturation_edges(b0)
    p = s.play(p, edges * 40 + [FULL, LOW, 0] * 30)

    # both limits of section 2, section 1 inside its range
    s.commit(p - 1, section1=passing, section2=[b0, 0, 0, 0, 0])
    p = s.play(p, edges * 40 + [FULL, LOW] * 30)

    # largest accumulator terms: every coefficient at a limit, inputs and states at full scale
    s.commit(p - 1, section1=[COEF_MIN] * 5,
             section2=[COEF_MAX, COEF_MIN, COEF_MAX, COEF_MIN, COEF_MIN])
    p = s.play(p, ([LOW] * 6 + [FULL] * 6) * 12 + [s.rng.choice([LOW, FULL]) for _ in range(100)])
    s.commit(p - 1, section1=[COEF_MAX] * 5, section2=[COEF_MIN] * 5)
    p = s.play(p, ([FULL] * 5 + [LOW] * 5) * 12 + [s.rng.choice([LOW, FULL, 0]) for _ in range(100)])

    # feedback at the stable edge drives each section into its limits from the states
    s.commit(p - 1, section1=[UNITY // 4, 0, 0, COEF_MIN, UNITY - 1], section2=passing)
    p = s.play(p, [4096] * 20 + [0] * 200)
    s.commit(p - 1, section1=passing, section2=[UNITY // 8, UNITY // 8, 0, COEF_MIN + 2, UNITY - 2])
    p = s.play(p, [-40000] * 10 + [0] * 200)

    # a real crossover with a loud tone and noise
    s.commit(p - 1, section1=lowpass(1000), section2=lowpass(1000))
    p = s.play(p, [a + s.rng.randint(-40000, 40000) for a in tone(900, 480000, 300)])
    s.commit(p, enable=0)
    return s, p + 12


def build_gain():
    """Gain entries at the interpolation edges, levels over the detector range and a ceiling that
    clips. With both detector shifts at 0 the envelope follows each word, so the input picks i
    and f directly."""
    s = Scenario("gain")
    rng = s.rng
    gains = [rng.randrange(0, GAIN_MAX + 1) for _ in range(32)]
    gains[0] = 0
    gains[1] = GAIN_MAX
    gains[28] = 0
    gains[29] = GAIN_MAX
    gains[30] = 1
    gains[31] = 0x8000
    s.table(0, [g | (rng.randrange(1 << 16) << 16) for g in gains])
    s.commit(1, enable=1, attack_shift=0, release_shift=0, ceiling=32767, **QUICK)

    # every leading-one position of the word with mantissas giving f = 0, 31 and others
    words = [0, 1, 2, 3, 5, 7, 31, 32766, 32767]
    for position in range(15):
        for mantissa in (0, 1, 12, 13, 16, 30, 31):
            if position >= 5:
                low_bits = rng.randrange(1 << (position - 5))
                words.append((1 << position) | (mantissa << (position - 5)) | low_bits)
            else:
                words.append((1 << position) | (mantissa >> (5 - position)))
    values = []
    for word in words:
        values += [word_input(word), word_input(-word), word_input(word)]
    values += [LOW, FULL, LOW]
    p = s.play(3, values)

    # the ceiling low, at zero and at full scale
    for ceiling in (1000, 0, 1, 32767, 20000):
        s.commit(p - 1, ceiling=ceiling)
        p = s.play(p, [word_input(w) for w in words[::3]] + [word_input(-w) for w in words[1::3]])

    # the detector with its own time constants, tone bursts over the level range
    for attack, release in ((4, 10), (0, 15), (15, 0), (1, 3)):
        s.commit(p - 1, attack_shift=attack, release_shift=release, ceiling=30000)
        for amplitude in (300, 3000, 40000, 500000):
            p = s.play(p, tone(700, amplitude, 60) + [rng.randint(-amplitude, amplitude) for _ in range(20)])
        p = s.hold(p, 40)

    # a new table swapped in while on
    s.table(p, [rng.randrange(0, GAIN_MAX + 1) for _ in range(32)])
    s.commit_only(p + 1)
    p = s.play(p, [word_input(w) for w in words] + tone(300, 300000, 100))
    s.commit(p, enable=0)
    return s, p + 12


def build_modulator():
    """Inputs at and beyond the stable range of the modulator, at unity gain and ceiling, so that
    the output sample is the delay-line word."""
    s = Scenario("modulator")
    rng = s.rng
    s.commit(0, enable=1, **QUICK)
    p = 1
    top = 32767
    # steady levels at the input limit, just inside it and at full scale
    for word in (31456, 31457, 31458, 31459, 32767, -31457, -31458, -32768, 16384, -24000, 0):
        p = s.hold(p, 60, word_input(word))
    # full-scale square waves
    for half in (1, 2, 3, 4, 8, 20, 40):
        p = s.play(p, ([word_input(top)] * half + [word_input(-top)] * half) * max(3, 60 // half))
    # steps between the extremes and silence
    steps = [word_input(top)] * 30 + [word_input(-top)] * 30 + [0] * 20 + [word_input(top)] * 5 + [0] * 5
    p = s.play(p, steps)
    # a 500 Hz tone at -6 dB of the stable range and a full-scale tone near half the sample rate
    p = s.play(p, tone(500, 16 * 15729, 200))
    p = s.play(p, tone(7900, FULL, 100))
    # the sequence that came closest to an integrator bound in a search over full-scale inputs
    search = [32153, 32767, 32767, 32767, 2106, 32767, -32767, 32767, 8711, 32767, 19525, 20823,
              27864, -32767, -16849, -32767, -3737, -32767, -14177, 32767, 32767, 24430, -32767,
              32767, 32767, -32767, -32767, 32767, -21317, -18488, 10669, 31897, 32767]
    p = s.play(p, [word_input(w) for w in search] * 4)
    p = s.play(p, [rng.choice([LOW, FULL, rng.randint(LOW, FULL)]) for _ in range(200)])
    s.commit(p, enable=0)
    return s, p + 12


def build_enable():
    """Enables with D = 0, 1, 128, 200 and 255. The first session writes every delay-line word with
    loud audio, so a fill that read the RAM instead of zero would move the detector and the clip
    count."""
    s = Scenario("enable")
    rng = s.rng
    # a compressing table, a ceiling and a slow release make every word the detector sees count
    s.table(0, [max(1024, 16384 - 480 * k) for k in range(32)])
    p = s.hold(0, 3)
    s.commit(2, enable=1, delay=0, fade_shift=2, attack_shift=3, release_shift=10, ceiling=20000)
    p = s.play(p, tone(900, 500000, 300))
    s.commit(p - 1, enable=0)
    p = s.play(p, tone(900, 500000, 10))
    p = s.hold(p, 5)
    for delay, fade in ((1, 2), (200, 4), (255, 1), (0, 0)):
        s.commit(p - 1, enable=1, delay=delay, fade_shift=fade)
        audio = tone(rng.choice((250, 600, 1500)), rng.choice((20000, 60000)), delay + (1 << fade) + 40)
        p = s.play(p, audio)
        s.commit(p - 1, enable=0)
        p = s.play(p, audio[:(1 << fade) + 6])
        p = s.hold(p, 4)
    # re-enabled at once after the unit went off, with old audio at every delay-line word
    s.commit(p - 1, enable=1, delay=128, fade_shift=3)
    p = s.play(p, [rng.randint(-20000, 20000) for _ in range(180)])
    s.commit(p, enable=0)
    return s, p + 20


def build_changes():
    """Setting changes in every state: disable in mid-fade-in, a D change, a table swap and a
    coefficient commit in ON, a commit during FILL, a commit that changes nothing, disables in
    FILL with the pins on and off."""
    s = Scenario("changes")
    rng = s.rng
    audio = tone(700, 300000, 4000)

    def run(p, count):
        return s.play(p, [audio[(p + k) % len(audio)] + rng.randint(-2000, 2000) for k in range(count)])

    # fills every delay-line word first
    s.table(0, [max(1024, 12288 - 320 * k) for k in range(32)])
    s.commit(1, enable=1, delay=0, fade_shift=3)
    p = run(2, 270)
    # disable in mid-fade-in
    s.commit(p - 1, enable=0)
    p = run(p, 12)
    s.commit(p - 1, enable=1, delay=10)
    p = run(p, 14)
    s.commit(p - 1, enable=0)
    p = run(p, 30)

    # on, then a D change, a table swap and a coefficient commit
    s.commit(p - 1, enable=1, delay=10)
    p = run(p, 40)
    s.commit(p - 1, delay=20)
    p = run(p, 50)
    s.table(p, [rng.randrange(2048, 8192) for _ in range(32)])
    p = run(p, 10)
    s.commit_only(p - 1)
    p = run(p, 50)
    s.commit(p - 1, section1=lowpass(800))
    p = run(p, 50)

    # a commit without a change to D, the table or the coefficients keeps the unit on
    s.commit(p - 1, attack_shift=1, release_shift=2, ceiling=25000)
    p = run(p, 8)
    s.commit_only(p - 1)
    p = run(p, 8)

    # two changes while fading out are taken together at the bottom
    s.commit(p - 1, delay=5)
    p = run(p, 2)
    s.write(p, 3, 0x3000)
    s.commit(p, section2=lowpass(300))
    p = run(p, 40)
    s.commit_only(p - 1)
    p = run(p, 40)

    # accesses in the schedule cycles, on tick cycles and next to the commit reach the pending copy only
    for k, phase in enumerate((HANDOVER + 1, HANDOVER + 17, HANDOVER + 18, HANDOVER + 23, PDM_PHASE + 50,
                               COMMIT - 3, COMMIT + 1)):
        s.write(p + k, 12 + k, 0x2000 + 0x100 * k, phase)
        s.read(p + k, 12 + k, phase + 4)
    p = run(p, 10)
    s.commit_only(p - 1)
    p = run(p, 40)

    # a write acked in a commit cycle waits for the next commit
    s.write(p, 5, 0x1800, COMMIT - 1)
    s.commit_only(p)
    p = run(p, 20)
    s.commit_only(p - 1)
    p = run(p, 40)

    # commits during FILL restart the fill at the next handover
    s.commit(p - 1, delay=60)
    p = run(p, 12)
    s.commit(p - 1, delay=40)
    p = run(p, 20)
    s.write(p, 7, 0x0800)
    s.commit_only(p + 1)
    p = run(p, 72)

    # fade shift changed in mid-fade, and a disable taken back before the bottom
    s.commit(p - 1, delay=2, fade_shift=5)
    p = run(p, 45)
    s.commit(p - 1, fade_shift=2)
    p = run(p, 10)
    s.commit(p - 1, enable=0)
    p = run(p, 1)
    s.commit(p - 1, enable=1)
    # writes without a commit during that fade out are loaded with the refill, nothing else pends
    s.table(p, [6144 - 96 * k for k in range(32)])
    s.write(p + 2, 20, 0x5000)
    p = run(p, 30)

    # ENABLE back in the flush does not shorten it, the unit goes off and starts again
    s.commit(p - 1, enable=0)
    p = run(p, 5)
    s.commit(p - 1, enable=1)
    p = run(p, 40)

    # disable in FILL with the pins on, after a bottom
    s.commit(p - 1, delay=50)
    p = run(p, 20)
    s.commit(p - 1, enable=0)
    p = run(p, 12)

    # disable in the first FILL, before the pins are on
    s.commit(p - 1, enable=1, delay=30)
    p = run(p, 10)
    s.commit(p - 1, enable=0)
    p = run(p, 6)
    s.commit(p - 1, enable=1, delay=0)
    p = run(p, 20)
    s.commit(p, enable=0)
    return s, p + 12


def build_fade_shift():
    """FADE_SHIFT 0, 12 and above 12, where the step is one gain unit per sample."""
    s = Scenario("fade_shift")
    rng = s.rng
    audio = tone(440, 200000, 1000)

    def run(p, count):
        return s.play(p, [audio[(p + k) % len(audio)] for k in range(count)])

    s.commit(0, enable=1, delay=0, fade_shift=0)
    p = run(1, 10)
    s.commit(p - 1, enable=0)
    p = run(p, 8)
    s.commit(p - 1, enable=1, fade_shift=12)
    p = run(p, 4096 + 10)
    s.commit(p - 1, fade_shift=13)
    s.commit(p - 1 + 10, enable=0)
    p = run(p, 300)
    s.commit(p - 1, enable=1, fade_shift=15)
    p = run(p, 10)
    s.commit(p - 1, fade_shift=0, enable=0)
    p = run(p, 10)
    s.commit(p - 1, enable=1, fade_shift=14)
    p = run(p, 120)
    s.commit(p - 1, fade_shift=6, delay=rng.randrange(1, 4))
    p = run(p, 140)
    s.commit(p, enable=0)
    return s, p + 80


def build_clocking():
    """No clock while off, with table accesses and commits in that time, resets in mid-output
    and table accesses in the first cycle after a reset."""
    s = Scenario("clocking")
    rng = s.rng
    audio = tone(1200, 350000, 400)
    s.table(1, [4096 + 64 * k for k in range(32)])
    s.read(2, 5)
    s.read(2, 40, ACCESS + 40)
    s.write(2, 33, 0x1234, ACCESS + 60)
    s.read(2, 1, ACCESS + 80)
    s.read(2, 33, ACCESS + 100)
    s.write(3, 6, 0xABCD5678)
    s.read(3, 6)
    s.read(3, 1023, ACCESS + 40)
    s.commit(4, attack_shift=3)
    s.commit_only(5)
    p = s.play(0, audio[:8])

    s.commit(p - 1, enable=1, delay=0, fade_shift=1)
    p = s.play(p, audio[:300])
    # reset in mid-output, a table write in the first cycle after it
    s.reset(p, 2100, 7)
    s.write(p, 9, 0x2222, 2107)
    s.read(p, 9, 2120)
    p = s.play(p, audio[:4])
    s.commit(p - 1, enable=1, delay=3, fade_shift=1)
    p = s.play(p, audio[:30])
    # reset in the middle of the schedule, then at once a read
    s.reset(p, HANDOVER + 12, 3)
    s.read(p, 9, HANDOVER + 15)
    p = s.play(p, audio[:3])
    s.commit(p - 1, enable=1, delay=0, fade_shift=2)
    p = s.play(p, audio[:20])
    # reset in the flush, just after a pdm tick
    s.commit(p - 1, enable=0)
    p = s.play(p, audio[:5])
    s.reset(p, 26, 2)
    s.write(p, 31, 0x0, 28)
    p = s.play(p, audio[:3])
    s.commit(p - 1, enable=1, delay=2, fade_shift=0)
    p = s.play(p, audio[:40])
    s.commit(p - 1, enable=0)
    p = s.play(p, audio[:10])
    # accesses and commits while off
    for k in range(6):
        s.write(p + k, rng.randrange(32), rng.randrange(1 << 32), 300 + 500 * k)
        s.read(p + k, rng.randrange(40), 2600)
    s.commit_only(p + 1)
    s.commit(p + 2, ceiling=12345)
    p = s.hold(p, 8)
    return s, p


BUILDERS = {
    "biquad": build_biquad,
    "gain": build_gain,
    "modulator": build_modulator,
    "enable": build_enable,
    "changes": build_changes,
    "fade_shift": build_fade_shift,
    "clocking": build_clocking,
}


# observed run

class Observed:
    def __init__(self, path):
        self.commits = []
        self.handovers = []
        self.accesses = []
        self.events = []
        self.levels = []
        self.ticks = {}
        self.inputs = {}
        self.busy = []
        self.resets = []
        self.releases = []
        self.errors = []
        self.end = None
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if not fields:
                    continue
                kind = fields[0]
                if kind == "C":
                    words = [int(word, 16) for word in fields[3:]]
                    self.commits.append((int(fields[1]), int(fields[2]), words))
                elif kind == "H":
                    self.handovers.append((int(fields[1]), int(fields[2])))
                elif kind == "A":
                    start, ack, write, addr = (int(v) for v in fields[1:5])
                    self.accesses.append((start, ack, write, addr, int(fields[5], 16), int(fields[6], 16),
                                          int(fields[7])))
                elif kind == "S":
                    self.events.append(tuple(int(v) for v in fields[1:5]))
                elif kind == "L":
                    self.levels.append(tuple(int(v) for v in fields[1:4]))
                elif kind == "P":
                    period = int(fields[1])
                    en, data = fields[2][::-1], fields[3][::-1]
                    for j in range(TICKS):
                        self.ticks[period * TICKS + j] = (int(en[j]), int(data[j]))
                elif kind == "X":
                    period = int(fields[1])
                    for j, value in enumerate(fields[2:]):
                        self.inputs[period * TICKS + j] = int(value)
                elif kind == "B":
                    period = int(fields[1])
                    for run in fields[3:]:
                        start, length = (int(v) for v in run.split(":"))
                        self.busy.append((period * SAMPLE + start, length))
                elif kind == "R":
                    self.resets.append(int(fields[1]))
                elif kind == "Z":
                    self.releases.append(int(fields[1]))
                elif kind == "E":
                    self.errors.append(" ".join(fields[1:]))
                elif kind == "Q":
                    self.end = int(fields[1])
        self.level_cycles = [cycle for cycle, _, _ in self.levels]
        self.reset_spans = []
        for start in self.resets:
            release = min([r for r in self.releases if r > start], default=None)
            self.reset_spans.append((start, release if release is not None else self.end or start))

    def level(self, cycle):
        index = bisect.bisect_right(self.level_cycles, cycle) - 1
        return self.levels[index][1:] if index >= 0 else (0, 0)

    def in_reset(self, cycle):
        return any(start <= cycle < release for start, release in self.reset_spans)


class Entry:
    """One handover as the model saw it: the state before, the result and the state after, and
    the crossover sections that saturated."""

    def __init__(self, cycle, before, cfg, result, after, saturated):
        self.cycle = cycle
        self.before = before
        self.cfg = cfg
        self.result = result
        self.after = after
        self.saturated = saturated
        self.take = take_cycle(cycle)


class Check:
    def __init__(self, name):
        self.name = name
        self.failures = []
        self.counts = {}
        self.enables = []
        self.probes = None
        self.entries = []
        self.segments = []
        self.off = []
        self.commit_probes = []
        self.settled_falls = set()
        self.observed_peaks = [0, 0]

    def fail(self, text):
        self.failures.append(text)

    def count(self, key, amount=1):
        self.counts[key] = self.counts.get(key, 0) + amount


class Probes:
    """Which corners the model went through: ties and limits of each section, and the gain
    interpolation points. They are worked out again here from the model's states, so that a
    scenario that misses its corner fails, and the saturations give the overflow pulses to
    expect, one for each saturated section."""

    def __init__(self):
        self.section = {}
        self.points = set()
        self.saturated = 0

    def attach(self, unit):
        crossover = unit.crossover
        gain = unit.gain

        def probed_crossover(x):
            p1, p2, w1, w2, y1, y2 = unit.filter_state
            coefficients = [list(section) for section in unit.sections]
            residues = [list(pair) for pair in unit.residues]
            y, overflow = crossover(x)
            w = unit.filter_state[2]
            for index, (p, states) in enumerate(((x, (p1, p2, w1, w2)), (w, (w1, w2, y1, y2)))):
                b0, b1, b2, a1, a2 = coefficients[index]
                total = b0 * p + b1 * states[0] + b2 * states[1] - a1 * states[2] - a2 * states[3]
                total += 2 * residues[index][0] - residues[index][1]
                raw = (total + (1 << 15)) >> 16
                marks = []
                if total & 0xFFFF == 0x8000:
                    marks.append("tie")
                if raw > FULL:
                    marks.append("above")
                elif raw == FULL:
                    marks.append("top")
                if raw < LOW:
                    marks.append("below")
                elif raw == LOW:
                    marks.append("bottom")
                if raw > FULL or raw < LOW:
                    self.saturated += 1
                for mark in marks:
                    key = (index + 1, mark)
                    self.section[key] = self.section.get(key, 0) + 1
            if bool(overflow) != (self.saturated > 0):
                raise SystemExit(f"model overflow {overflow} against {self.saturated} saturated sections")
            return y, overflow

        def probed_gain(d, cfg):
            g = gain(d, cfg)
            envelope = unit.envelope
            if envelope:
                position = envelope.bit_length() - 1
                mantissa = (envelope << 5 >> position) & 31
                level = 64 * position + model.LOG_TABLE[mantissa]
            else:
                level = 0
            u = min(max(level - 512, 0), 1023)
            self.points.add((u >> 5, u & 31))
            return g

        unit.crossover = probed_crossover
        unit.gain = probed_gain
        return unit


def replay(obs, check):
    """Drives the model with the logged stimulus, in cycle order, one model per reset segment."""
    events = []
    for cycle in obs.resets:
        events.append((cycle, 0, "reset", None))
    # a write acked in a commit cycle reaches the table after the commit has looked at the flag
    for cycle, reset_values, words in obs.commits:
        events.append((cycle, 1, "commit", (reset_values, words)))
    for access in obs.accesses:
        events.append((access[1], 2, "write" if access[2] else "read", access))
    for cycle, x in obs.handovers:
        events.append((cycle, 3, "sample", x))
    events.sort(key=lambda item: (item[0], item[1]))

    handover_cycles = {cycle for cycle, _ in obs.handovers}
    probes = Probes()
    unit = probes.attach(model.AcoModel())
    cfg, sections = model.decode([0, 0], [0] * 10)
    segment = []
    check.segments = [(0, segment)]

    def finish(unit):
        check.count("unwritten reads", unit.unknown_reads)

    for cycle, _, kind, payload in events:
        if kind == "reset":
            finish(unit)
            unit = probes.attach(model.AcoModel())
            segment = []
            check.segments.append((cycle, segment))
        elif kind == "commit":
            reset_values, words = payload
            settled_before = unit.state == model.ON and not unit.pending(cfg, sections)
            swap_before = unit.swap_pending
            cfg, sections = model.decode(words[:2], words[2:])
            if not reset_values:
                unit.commit()
                settled = unit.state == model.ON and not unit.pending(cfg, sections)
                # the change that a commit makes shows from the cycle after the commit cycle
                check.commit_probes.append((cycle, settled_before))
                check.commit_probes.append((cycle + 1, settled))
                if settled_before and not settled:
                    if cfg["delay"] != unit.delay:
                        check.settled_falls.add("DELAY")
                    if [list(map(int, section)) for section in sections] != unit.sections:
                        check.settled_falls.add("coefficients")
                    if unit.swap_pending and not swap_before:
                        check.settled_falls.add("table swap")
        elif kind in ("write", "read"):
            start, ack, write, addr, wdata, rdata, error = payload
            if write and ack in handover_cycles:
                check.fail(f"table write acked in the handover cycle {ack}, "
                           "its order against a load is not defined")
            if write:
                expect_error = unit.table_write(addr, wdata)
                check.count("table writes")
            else:
                expected, expect_error = unit.table_read(addr)
                check.count("table reads")
                if rdata != expected:
                    check.fail(f"table read of entry {addr} in cycle {start}: {rdata:#x}, "
                               f"expected {expected:#x}")
            if error != int(expect_error):
                check.fail(f"table {'write' if write else 'read'} of entry {addr} in cycle {start}: "
                           f"error {error}, expected {int(expect_error)}")
        else:
            before = unit.state
            probes.saturated = 0
            result = unit.sample(payload, cfg, sections)
            entry = Entry(cycle, before, cfg, result, unit.state, probes.saturated)
            segment.append(entry)
            check.entries.append(entry)
    finish(unit)
    check.probes = probes


def steps(entry):
    """Modulator steps from the sample's take tick, only the take itself for the sample that turns
    the unit off."""
    if not entry.result.take:
        return 0
    return 1 if entry.result.state == model.FLUSH and entry.after == model.OFF else TICKS


def compare(obs, check):
    replay(obs, check)
    if check.counts.get("unwritten reads"):
        check.fail(f"{check.counts['unwritten reads']} reads of delay-line words never written "
                   "reached the model")

    # expected pins and modulator inputs per tick, cut at a reset
    expected = {}
    modulator = {}
    for index, (reset_cycle, segment) in enumerate(check.segments):
        cut = check.segments[index + 1][0] if index + 1 < len(check.segments) else None
        for entry in segment:
            if not entry.result.take:
                continue
            for j in range(TICKS):
                tick_cycle = entry.take + j * PDM_PERIOD
                if cut is not None and tick_cycle + 1 >= cut:
                    break
                tick = tick_cycle // PDM_PERIOD
                expected[tick] = (int(entry.result.en[j]), int(entry.result.bits[j]))
                if j < steps(entry):
                    modulator[tick] = int(entry.result.xm[j])

    reported = 0
    for tick in sorted(obs.ticks):
        want = expected.get(tick, (0, 0))
        seen = obs.ticks[tick]
        check.count("pin ticks")
        if seen != want:
            reported += 1
            if reported <= 5:
                check.fail(f"tick in cycle {tick * PDM_PERIOD + PDM_PHASE}: rcv_en_o {seen[0]} "
                           f"rcv_data_o {seen[1]}, expected {want[0]} {want[1]}")
    if reported > 5:
        check.fail(f"pins differ after {reported} ticks in all")
    check.count("high bits", sum(bit for _, bit in obs.ticks.values()))

    reported = 0
    for tick, want in sorted(modulator.items()):
        if tick not in obs.inputs:
            continue
        check.count("x_m ticks")
        if obs.inputs[tick] != want:
            reported += 1
            if reported <= 5:
                check.fail(f"x_m {obs.inputs[tick]} at the tick in cycle {tick * PDM_PERIOD + PDM_PHASE}, "
                           f"expected {want}")
    if reported > 5:
        check.fail(f"x_m differs at {reported} ticks in all")

    check_modulator(obs, check)
    check_pulses(obs, check)
    check_levels(obs, check)
    check.off = check_off_clock(obs, check)
    check_enables(obs, check)
    check_fades(check)


def check_modulator(obs, check):
    """The modulator rule run on the unit's own x_m, apart from the model: every bit while the pins
    are on, and an overload pulse in the cycle after exactly those ticks that reach a bound."""
    predicted = set()
    peaks = [0, 0]
    reported = 0
    for _, segment in check.segments:
        m1 = m2 = 0
        for entry in segment:
            if entry.before == model.OFF and entry.result.state != model.OFF:
                m1 = m2 = 0
            for j in range(steps(entry)):
                tick = (entry.take + j * PDM_PERIOD) // PDM_PERIOD
                if tick not in obs.inputs or tick not in obs.ticks:
                    continue
                bit = 1 if m2 >= 0 else 0
                feedback = model.FULL_SCALE if bit else -model.FULL_SCALE
                m1 += obs.inputs[tick] - feedback
                m2 += m1 - feedback
                peaks = [max(peaks[0], abs(m1)), max(peaks[1], abs(m2))]
                en, data = obs.ticks[tick]
                if data != (bit & en):
                    reported += 1
                    if reported <= 3:
                        check.fail(f"rcv_data_o {data} after the tick in cycle "
                                   f"{tick * PDM_PERIOD + PDM_PHASE}, the modulator on the observed x_m "
                                   f"gives {bit & en}")
                if abs(m1) >= model.M1_BOUND or abs(m2) >= model.M2_BOUND:
                    predicted.add(tick * PDM_PERIOD + PDM_PHASE + 1)
                    m1 = m2 = 0
    seen = {cycle for cycle, _, overload, _ in obs.events if overload}
    if seen != predicted:
        check.fail(f"overload_event in cycles {sorted(seen)[:4]}, the bounds are reached after the ticks "
                   f"before {sorted(predicted)[:4]}")
    check.observed_peaks = peaks


def check_pulses(obs, check):
    """clip_event and overflow_event counted per sample, overload_event per take window. Every cycle
    a pulse is high counts, as in wci_ctl. A reset drops the schedule, so of a sample cut by a reset
    only the pulses before it are left unchecked."""
    handovers = [entry.cycle for entry in check.entries]
    takes = [entry.take for entry in check.entries]
    seen = {}
    for cycle, overflow, overload, clip in obs.events:
        index = bisect.bisect_right(handovers, cycle) - 1
        if (clip or overflow) and index < 0:
            check.fail(f"clip or overflow pulse in cycle {cycle} before any handover")
        elif clip or overflow:
            seen.setdefault(("clip", index), []).extend([cycle] * clip)
            seen.setdefault(("overflow", index), []).extend([cycle] * overflow)
        if overload:
            index = bisect.bisect_right(takes, cycle - 1) - 1
            if index < 0:
                check.fail(f"overload pulse in cycle {cycle} before any take")
            else:
                seen.setdefault(("overload", index), []).append(cycle)
    reported = 0
    for index, entry in enumerate(check.entries):
        start = entry.cycle
        cut = min([r for r in obs.resets if r > start], default=None)
        if cut is not None and cut < start + SAMPLE + TICKS * PDM_PERIOD:
            check.count("samples cut by a reset")
        for name, want in (("clip", int(entry.result.clip)), ("overflow", entry.saturated),
                           ("overload", int(entry.result.overload))):
            cycles = seen.get((name, index), [])
            if cut is not None and cut < start + SAMPLE + TICKS * PDM_PERIOD:
                late = [cycle for cycle in cycles if cycle >= cut]
                if late:
                    reported += 1
                    check.fail(f"{name}_event in cycle {late[0]} after the reset in cycle {cut}")
                continue
            check.count(f"{name}_event", want)
            if len(cycles) != want:
                reported += 1
                if reported <= 8:
                    check.fail(f"sample handed over in cycle {entry.cycle}: {len(cycles)} {name}_event "
                               f"cycles, expected {want}")
    if reported > 8:
        check.fail(f"{reported} pulse counts differ in all")


def check_levels(obs, check):
    """settled between the schedule and the commit phase of each period, and in every commit cycle
    and the cycle after it."""
    reported = 0
    for probe, want in check.commit_probes:
        if obs.end is not None and probe >= obs.end or obs.in_reset(probe):
            continue
        check.count("settled probes")
        settled = obs.level(probe)[1]
        if settled != int(want):
            reported += 1
            if reported <= 5:
                check.fail(f"settled {settled} in cycle {probe}, at a commit, expected {int(want)}")
    for entry in check.entries:
        probe = entry.cycle - HANDOVER + LEVEL_PHASE
        if obs.end is not None and probe >= obs.end or any(entry.cycle < r <= probe for r in obs.resets):
            continue
        check.count("settled probes")
        settled = obs.level(probe)[1]
        if settled != int(bool(entry.result.settled)):
            reported += 1
            if reported <= 5:
                check.fail(f"settled {settled} in cycle {probe}, expected {int(bool(entry.result.settled))}")
    if reported > 5:
        check.fail(f"settled differs in {reported} periods in all")


def check_off_clock(obs, check):
    """busy_o is low in every cycle while the unit is off, except in the handover cycle of a sample
    with ENABLE set. Reset cycles are left out, the gate is open in reset anyway."""
    off = []
    for index, (reset_cycle, segment) in enumerate(check.segments):
        if index == 0:
            off_start = 0
        else:
            off_start = min([r for r in obs.releases if r > reset_cycle], default=None)
        cut = check.segments[index + 1][0] if index + 1 < len(check.segments) else obs.end
        for entry in segment:
            if off_start is not None:
                if entry.result.state == model.OFF:
                    continue
                off.append((off_start, entry.cycle))
                off_start = None
            if entry.after == model.OFF:
                # straight from FILL while the pins are off, else after the take of the last flush sample
                off_start = entry.cycle + 1 if entry.result.state == model.OFF else entry.take + 1
        if off_start is not None and cut is not None:
            off.append((off_start, cut))

    offenders = []
    for begin, end in off:
        check.count("off cycles", end - begin)
        for run_begin, length in obs.busy:
            for cycle in range(max(begin, run_begin), min(end, run_begin + length)):
                if not obs.in_reset(cycle):
                    offenders.append(cycle)
    if offenders:
        check.fail(f"busy_o high in {len(offenders)} cycles while off, first in cycle {offenders[0]}")
    return off


def check_enables(obs, check):
    """From every enable out of OFF with an uninterrupted fill: phi is 0 up to new sample D + 1 and
    positive at D + 2, and rcv_en_o rises exactly at the take tick of new sample D + 1."""
    for _, segment in check.segments:
        for index, entry in enumerate(segment):
            if entry.before != model.OFF or entry.result.state == model.OFF:
                continue
            delay = entry.cfg["delay"]
            run = segment[index:index + delay + 2]
            if [item.result.state for item in run] != [model.FILL] * (delay + 1) + [model.FADE_IN]:
                continue
            check.enables.append(delay)
            phis = [item.result.phi for item in run]
            if any(phis[:delay + 1]) or phis[delay + 1] == 0:
                check.fail(f"model: enable in cycle {entry.cycle} with D = {delay} gives phi {phis[:3]} "
                           f"to {phis[-3:]}")
            rise = run[delay].take // PDM_PERIOD
            before = [obs.ticks.get(t, (0, 0)) for t in range(entry.take // PDM_PERIOD - 1, rise)]
            if any(en or data for en, data in before):
                check.fail(f"enable in cycle {entry.cycle} with D = {delay}: pins high before the take "
                           "of new sample D + 1")
            if obs.ticks.get(rise, (0, 0))[0] != 1:
                check.fail(f"enable in cycle {entry.cycle} with D = {delay}: rcv_en_o low after the "
                           f"take tick in cycle {run[delay].take}")


def check_fades(check):
    """No fade gain step is larger than the step of its fade shift."""
    for _, segment in check.segments:
        previous = 0
        for entry in segment:
            step = 1 << (12 - min(entry.cfg["fade_shift"], 12))
            if abs(entry.result.phi - previous) > step:
                check.fail(f"model: phi steps from {previous} to {entry.result.phi} at the handover in cycle "
                           f"{entry.cycle}")
            previous = entry.result.phi


def transitions(check):
    found = {}
    for entry in check.entries:
        key = (entry.before, entry.result.state, entry.after)
        found[key] = found.get(key, 0) + 1
    return found


def reached_biquad(obs, check):
    wanted = [(section, mark) for section in (1, 2) for mark in ("tie", "above", "top", "below", "bottom")]
    missing = [f"section {section} {mark}" for section, mark in wanted
               if not check.probes.section.get((section, mark))]
    if check.counts.get("overflow_event", 0) == 0:
        missing.append("an overflow pulse")
    return missing


def reached_gain(obs, check):
    points = check.probes.points
    missing = []
    for name, hit in (("f = 0", any(f == 0 and i > 0 for i, f in points)),
                      ("f = 31", any(f == 31 for i, f in points)),
                      ("i = 0", any(i == 0 for i, f in points)),
                      ("i = 29, f = 31", (29, 31) in points),
                      ("clip pulses", check.counts.get("clip_event", 0) > 0)):
        if not hit:
            missing.append(name)
    if len({i for i, f in points}) < 30:
        missing.append(f"only {len({i for i, f in points})} of the 30 reachable values of i")
    return missing


def reached_modulator(obs, check):
    xm = [int(value) for entry in check.entries for value in entry.result.xm[:steps(entry)]]
    missing = []
    if max(xm) < model.STABLE_RANGE or min(xm) > -model.STABLE_RANGE:
        missing.append("the input limit on both sides")
    if check.counts.get("overload_event", 0):
        missing.append("no overload")
    return missing


def reached_enable(obs, check):
    return [f"an enable with D = {delay}" for delay in (0, 1, 200, 255) if delay not in check.enables]


def reached_changes(obs, check):
    found = transitions(check)
    wanted = {
        "a change or disable in ON": (model.ON, model.FADE_OUT, model.FADE_OUT),
        "a disable in FADE_IN": (model.FADE_IN, model.FADE_OUT, model.FADE_OUT),
        "a bottom with ENABLE set": (model.FADE_OUT, model.FADE_OUT, model.FILL),
        "FILL to FLUSH": (model.FILL, model.FLUSH, model.FLUSH),
        "FILL to OFF": (model.FILL, model.OFF, model.OFF),
        "FLUSH to OFF": (model.FLUSH, model.FLUSH, model.OFF),
    }
    missing = [name for name, key in wanted.items() if not found.get(key)]
    if not any(entry.result.state == model.FLUSH and entry.cfg["enable"] for entry in check.entries):
        missing.append("ENABLE set again during FLUSH")
    if not any(a.result.state == model.FILL and b.before == model.FILL and b.result.state == model.FILL
               and a.cfg["delay"] != b.cfg["delay"] for a, b in zip(check.entries, check.entries[1:])):
        missing.append("a DELAY commit during FILL")
    commits = {cycle for cycle, reset_values, _ in obs.commits if not reset_values}
    if not any(access[2] and access[1] in commits for access in obs.accesses):
        missing.append("a table write acked in a commit cycle")
    for change in ("DELAY", "coefficients", "table swap"):
        if change not in check.settled_falls:
            missing.append(f"settled falling after a commit of {change}")
    return missing


def reached_fade_shift(obs, check):
    phis = [entry.result.phi for entry in check.entries]
    missing = []
    if not any(a == 0 and b == 4096 for a, b in zip(phis, phis[1:])):
        missing.append("a one-sample fade")
    longest = run = 0
    for a, b in zip(phis, phis[1:]):
        run = run + 1 if b == a + 1 else 0
        longest = max(longest, run)
    if longest < 4095:
        missing.append(f"a fade of 4096 unit steps (longest {longest})")
    return missing


def reached_clocking(obs, check):
    missing = []
    if len(obs.resets) < 3:
        missing.append("three resets")
    if not any(access[0] in obs.releases for access in obs.accesses):
        missing.append("a table access in the first cycle after a reset")
    if not any(access[6] for access in obs.accesses):
        missing.append("a table access answered with error")
    if check.counts.get("off cycles", 0) < 10 * SAMPLE:
        missing.append("ten sample periods off")
    pins_on = [r for r in obs.resets if obs.ticks.get((r - PDM_PHASE - 1) // PDM_PERIOD, (0, 0))[0]]
    if len(pins_on) < 2:
        missing.append("two resets with the pins on")
    return missing


REACHED = {
    "biquad": reached_biquad,
    "gain": reached_gain,
    "modulator": reached_modulator,
    "enable": reached_enable,
    "changes": reached_changes,
    "fade_shift": reached_fade_shift,
    "clocking": reached_clocking,
}


def main():
    if len(sys.argv) != 5 or sys.argv[1] not in ("gen", "check"):
        raise SystemExit("usage: aco_test.py gen|check <build> <scenario> <out>")
    action, build, case, out = sys.argv[1:]
    if case not in BUILDERS:
        raise SystemExit(f"unknown scenario {case}")
    if action == "gen":
        scenario, end = BUILDERS[case]()
        with open(out + ".scn", "w") as handle:
            handle.write(scenario.text(end))
        return
    obs = Observed(out + ".obs")
    check = Check(case)
    if obs.end is None:
        check.fail("the testbench did not finish its log")
    for text in obs.errors[:5]:
        check.fail(f"testbench: {text}")
    compare(obs, check)
    missing = REACHED[case](obs, check)
    if missing:
        check.fail("case not reached: " + ", ".join(missing))
    counts = ", ".join(f"{value} {key}" for key, value in sorted(check.counts.items()))
    peaks = (f"M1 and M2 peaks {check.observed_peaks[0] / model.M1_BOUND:.2f} and "
             f"{check.observed_peaks[1] / model.M2_BOUND:.2f} of their bounds")
    if check.failures:
        print(f"{case}: FAIL ({counts}; {peaks})")
        for text in check.failures:
            print(f"  {text}")
        sys.exit(1)
    print(f"{case}: passed ({counts}; {peaks})")


if __name__ == "__main__":
    main()
