import numpy as np
from scipy import signal

import gen_top
from gen_top import model, regs

RATE = gen_top.RATE
SLOT_DELAY = 2400

# Host accesses that see the link status start this many cycles after a slot. Answers, time-outs,
# drops and the first record pulls of a frame all change that status well away from this window.
STATUS_WINDOW = 168

# A reset is placed this many cycles after a boundary, where no forward frame is on the wire.
RESET_AFTER_BOUNDARY = 1000

# The implant answers about 215 ticks after the end of the request frame. Runs that keep resets between
# frames also keep the time-out away from these values.
ANSWER_TICKS = (200, 235)


def log_int(rng, low, high):
    """Integer in [low, high], spread evenly over the decades."""
    value = np.exp(rng.uniform(np.log(low + 1.0), np.log(high + 2.0))) - 1.0
    return int(min(max(int(value), low), high))


def signed_word(value, width):
    return int(value) & ((1 << width) - 1)


class RandomConfig:
    """Configuration drawn for one run and kept up to date through commits and resets."""

    def __init__(self, test):
        self.test = test
        self.rng = test.rng
        self.build = test.build
        self.images = [[None] * self.build.tree_count for _ in range(2)]
        self.active_image = 0
        self.silent = 0
        self.gains = None
        self.summary = {}
        self.anywhere = False
        # Time-outs redrawn at commits come from their own stream, so the other draws of a seed stay as
        # they were.
        self.commit_rng = np.random.default_rng([test.setup["seed"], 1])
        self.gain_rng = np.random.default_rng([test.setup["seed"], 2])

    # registers
    def draw_ctl(self):
        rng = self.rng
        hop = int(rng.integers(4, 33)) if rng.random() < 0.8 else int(rng.integers(0, 64))
        self.test.field("ctl", "hop", hop)
        sleep = [0, log_int(rng, 24, 400), log_int(rng, 24, 1200), log_int(rng, 0, 65535)][int(rng.integers(0, 4))]
        self.test.field("ctl", "sleep_samples", sleep)

    def mic_gains(self, rng):
        # Most front gains lie above a third of unity so the path hears the stimulus. After the first
        # draw one in five takes the whole Q2.14 range.
        if self.gains is not None and rng.random() < 0.2:
            front = int(rng.integers(-(1 << 15), 1 << 15))
        else:
            magnitude = rng.uniform(0.35, 2.0)
            front = min(int(magnitude * 16384), 32767) * (1 if rng.random() < 0.8 else -1)
        return signed_word(front, 16), int(rng.integers(0, 1 << 16))

    def draw_pdm(self, rng=None):
        # Only the first microphone gains of a run come from the main stream. Later ones, and every
        # field drawn at a commit, come from a stream of their own, so the other draws of a seed stay
        # as they were.
        self.gains = self.mic_gains(self.rng if self.gains is None else self.gain_rng)
        rng = self.rng if rng is None else rng
        self.test.field("pdm", "mic0_gain", self.gains[0])
        self.test.field("pdm", "mic1_gain", self.gains[1])
        self.test.field("pdm", "accessory_gain", int(rng.integers(0, 1 << 16)))
        self.test.field("pdm", "accessory_enable", int(rng.random() < 0.5))
        self.test.field("pdm", "tdm_slot", int(rng.integers(0, 2)))

    def draw_fe(self):
        rng = self.rng
        f = self.test.field
        f("fe", "wake_threshold", log_int(rng, 1, 30000))
        f("fe", "beam_mode", int(rng.integers(0, 1 << 16)))
        f("fe", "nlms_shift", int(rng.integers(0, 16)))
        f("fe", "beam_delay", int(rng.integers(0, 256)))
        f("fe", "agc_enable", int(rng.random() < 0.6))
        f("fe", "preemph_enable", int(rng.random() < 0.6))
        f("fe", "agc_attack_shift", int(rng.integers(0, 16)))
        f("fe", "agc_release_shift", int(rng.integers(0, 16)))
        f("fe", "agc_slow_shift", int(rng.integers(0, 16)))
        f("fe", "agc_target", int(rng.integers(0, 4096)))

    def draw_fft(self):
        rng = self.rng
        scale = 0x7F if rng.random() < 0.4 else int(rng.integers(0, 128))
        self.test.field("fft", "scale", scale)

    def draw_env(self):
        rng = self.rng
        f = self.test.field
        f("env", "broadband_low", int(rng.integers(0, 128)) if rng.random() < 0.3 else int(rng.integers(0, 8)))
        f("env", "broadband_high", int(rng.integers(0, 128)) if rng.random() < 0.3 else int(rng.integers(40, 65)))
        f("env", "floor_rise_shift", int(rng.integers(0, 16)))
        f("env", "floor_fall_shift", int(rng.integers(0, 16)))
        f("env", "nr_depth", int(rng.integers(0, 1 << (2 * self.build.strategy_count))))

    def draw_feat(self):
        rng = self.rng
        for name in ("smooth_shift", "modulation_shift", "percentile_shift"):
            self.test.field("feat", name, int(rng.integers(0, 16)))

    def draw_tree(self):
        rng = self.rng
        enable = 0xFF if rng.random() < 0.4 else int(rng.integers(0, 256))
        self.test.field("tree", "tree_enable", enable)

    def draw_arb(self):
        rng = self.rng
        f = self.test.field
        # Most draws keep the arbiter lively within the few hundred frames of a run, the rest take
        # the whole range of each field.
        full = rng.random() < 0.25
        f("arb", "margin", log_int(rng, 0, 63) if full else int(rng.integers(0, 6)))
        f("arb", "confirm_frames", int(rng.integers(0, 16)) if full else int(rng.integers(0, 4)))
        f("arb", "crossfade_frames", log_int(rng, 0, 255) if full else int(rng.integers(0, 12)))
        f("arb", "dwell_frames", log_int(rng, 0, 65535) if full else int(rng.integers(0, 24)))
        f("arb", "refill_frames", log_int(rng, 0, 65535) if full else int(rng.integers(0, 40)))
        f("arb", "bucket_depth", int(rng.integers(0, 16)) if full else int(rng.integers(1, 4)))
        f("arb", "override_enable", int(rng.random() < 0.2))
        f("arb", "override_strategy", int(rng.integers(0, 8)))
        f("arb", "fallback", int(rng.integers(0, 8)))

    def draw_sel(self):
        rng = self.rng
        counts = [int(x) for x in rng.integers(0, 16, 8)]
        self.test.field("sel", "select_count", sum(c << (4 * s) for s, c in enumerate(counts)))
        self.test.field("sel", "all_channel", int(rng.random() < 0.3))
        self.test.field("sel", "zc_enable", int(rng.integers(0, 16)) if rng.random() < 0.5 else 0)

    def draw_map(self):
        rng = self.rng
        f = self.test.field
        sensitivity = int(rng.integers(-2048, 2048))
        # the busier channels lie near levels of 2,000 to 2,800, so the base level follows the offset
        base = min(max(int(rng.integers(700, 2100)) + sensitivity, 0), 4095)
        f("map", "sensitivity", signed_word(sensitivity, 12))
        f("map", "base_level", base)
        f("map", "volume", int(rng.integers(0, 256)))
        mask = 0
        for e in range(self.build.electrode_count):
            if rng.random() < 0.1:
                mask |= 1 << e
        f("map", "electrode_mask", mask)

    def draw_stim(self):
        rng = self.rng
        f = self.test.field
        f("stim", "width", log_int(rng, 2, 255))
        f("stim", "gap", log_int(rng, 1, 63))
        f("stim", "min_gap", log_int(rng, 0, 255))
        f("stim", "spacing", int(rng.integers(0, 256)))
        f("stim", "ramp_frames", log_int(rng, 0, 255))
        f("stim", "enable", 1)
        period = sum(log_int(rng, 0, 65535) << (16 * s) for s in range(8))
        f("stim", "period", period)

    def draw_link(self):
        rng = self.rng
        f = self.test.field
        interval = [0, int(rng.integers(1, 6)), int(rng.integers(0, 256))][int(rng.integers(0, 3))]
        f("link", "keepalive_interval", interval)
        f("link", "retry_limit", int(rng.integers(0, 8)))
        f("link", "telemetry_enable", int(rng.random() < 0.75))
        f("link", "short_threshold", log_int(rng, 0, 3000))
        f("link", "open_threshold", log_int(rng, 8000, 65535))

    def draw_timeout(self, rng=None):
        rng = self.rng if rng is None else rng
        while True:
            if self.anywhere:
                # often next to the answer, where the answer lands a few cycles before or after the time-out
                choice = rng.random()
                if choice < 0.4:
                    ticks = int(rng.integers(196, 236))
                else:
                    ticks = log_int(rng, 0, 65535) if choice < 0.7 else int(rng.integers(0, 1500))
            else:
                ticks = log_int(rng, 0, 65535) if rng.random() < 0.6 else int(rng.integers(236, 1500))
                if ANSWER_TICKS[0] <= ticks <= ANSWER_TICKS[1]:
                    continue
            self.test.field("link", "timeout_ticks", ticks)
            return

    def draw_all(self):
        for name in ("ctl", "pdm", "fe", "fft", "env", "feat", "tree", "arb", "sel", "map", "stim", "link", "timeout"):
            getattr(self, "draw_" + name)()

    # tables
    def band_table(self):
        rng = self.rng
        channels = self.build.channel_count
        kind = int(rng.integers(0, 3))
        if kind == 0:
            edges = np.unique(np.round(np.geomspace(2, 65, channels + 1)).astype(int))
            while len(edges) < channels + 1:
                edges = np.unique(np.concatenate([edges, [edges[-1] + 1]]))
            channel_of = [int(np.searchsorted(edges, i, side="right") - 1) for i in range(65)]
        else:
            # non-decreasing channels with random bin counts, sometimes past the channel count
            top = channels + (3 if kind == 2 else 0)
            cuts = sorted(int(x) for x in rng.integers(1, 65, top - 1))
            channel_of = [int(np.searchsorted(cuts, i, side="right")) for i in range(65)]
        words = []
        for index in range(65):
            channel = channel_of[index]
            if rng.random() < 0.03:
                channel = int(rng.integers(0, 32))
            weight = 256 if rng.random() < 0.6 else int(rng.integers(0, 512))
            enable = int(rng.random() < 0.92 and 0 <= channel < 32)
            words.append(enable << 31 | (channel & 0x1F) << 16 | weight)
        self.band = words
        self.summary["band"] = ["log", "random", "random past the channels"][kind]

    def curves(self):
        rng = self.rng
        self.curve = []
        for _ in range(self.build.strategy_count):
            points = [int(x) for x in rng.integers(0, 65536, 17)]
            if rng.random() < 0.75:
                points.sort()
            self.curve.append(points)

    def levels(self):
        rng = self.rng
        self.t_code = []
        self.c_code = []
        for _ in range(self.build.electrode_count):
            t = int(rng.integers(0, 121))
            c = int(rng.integers(t, 256))
            if rng.random() < 0.15:
                t, c = c, t
            self.t_code.append(t)
            self.c_code.append(c)

    def electrode_map(self):
        rng = self.rng
        channels = self.build.channel_count
        electrodes = self.build.electrode_count
        kind = int(rng.integers(0, 3))
        if kind == 0:
            mapping = list(range(channels))
        elif kind == 1:
            mapping = [channels - 1 - c for c in range(channels)]
        else:
            mapping = [int(x) for x in rng.permutation(electrodes)[:channels]]
        for c in range(channels):
            if rng.random() < 0.08:
                # a duplicate electrode, or one that does not exist
                mapping[c] = int(rng.integers(0, 32))
        self.mapping = mapping

    def charge_limits(self):
        rng = self.rng
        width = self.test.blocks["stim"].get(self.test.shadow["stim"], "width")
        limits = []
        for _ in range(self.build.electrode_count):
            if rng.random() < 0.7:
                limits.append(min(width * int(rng.integers(0, 300)), 65535))
            else:
                limits.append(int(rng.integers(0, 65536)))
        self.limit = limits

    def zc_table(self):
        rng = self.rng
        words = [0] * 32
        for k in range(4):
            if rng.random() < 0.75:
                center = rng.uniform(120.0, 1500.0)
                width = rng.uniform(0.2, 0.8)
                b, a = signal.butter(1, [center * (1 - width / 2) / (RATE / 2), center * (1 + width / 2) / (RATE / 2)],
                                     "bandpass")
                values = [b[0], b[1], b[2], a[1], a[2]]
                coefficients = [int(round(v * 65536)) for v in values]
            else:
                coefficients = [int(x) for x in rng.integers(-(1 << 17), 1 << 17, 5)]
            for i, value in enumerate(coefficients):
                words[8 * k + i] = signed_word(value, 18)
        self.zc = words

    def draw_tables(self):
        self.band_table()
        self.curves()
        self.levels()
        self.electrode_map()
        self.charge_limits()
        self.zc_table()

    # trees
    def node_address(self, tree, image, node):
        return 0x8000 + 0x800 * tree + 0x400 * image + 4 * node

    def leaf(self):
        rng = self.rng
        scores = [int(x) for x in rng.integers(0, 8, self.build.strategy_count)]
        return model.make_leaf(int(rng.integers(0, 16)), scores)

    def threshold(self):
        rng = self.rng
        if rng.random() < 0.5:
            return int(rng.integers(-2048, 2048))
        return int(rng.integers(-700, 900))

    def spine_tree(self, depth):
        """One branch per level down to depth, the other child of every branch a leaf."""
        nodes = {}
        node = 0
        for level in range(depth):
            left = 2 * level + 1
            nodes[node] = model.make_internal(int(self.rng.integers(0, 32)), self.threshold(), left)
            if self.rng.random() < 0.5:
                node, leaf = left, left + 1
            else:
                node, leaf = left + 1, left
            nodes[leaf] = self.leaf()
        nodes[node] = self.leaf()
        return nodes

    def loop_tree(self):
        """Every path runs between nodes 0 and 1 until the depth limit."""
        return {0: model.make_internal(int(self.rng.integers(0, 32)), self.threshold(), 0),
                1: model.make_internal(int(self.rng.integers(0, 32)), self.threshold(), 0)}

    def draw_image(self, allow_error):
        rng = self.rng
        trees = []
        kinds = []
        error_tree = int(rng.integers(0, self.build.tree_count)) if allow_error and rng.random() < 0.4 else None
        for tree in range(self.build.tree_count):
            choice = rng.random()
            if tree == error_tree:
                nodes = self.loop_tree()
                kinds.append("loop")
            elif choice < 0.5:
                depth = int(rng.integers(1, 8 if self.build.tree_nodes == 256 else 6))
                words = model.random_tree(rng, self.build.tree_nodes, depth, 32, self.build.strategy_count)
                reached = 2 ** (depth + 1) - 1
                nodes = {n: words[n] for n in range(min(reached, self.build.tree_nodes))}
                kinds.append("random %d" % depth)
            elif choice < 0.9:
                depth = int(rng.integers(1, 16))
                nodes = self.spine_tree(depth)
                kinds.append("spine %d" % depth)
            else:
                nodes = {0: self.leaf()}
                kinds.append("leaf")
            trees.append(nodes)
        return trees, kinds

    def write_image(self, image, trees):
        for tree, nodes in enumerate(trees):
            for node in sorted(nodes):
                self.test.write(self.node_address(tree, image, node), nodes[node])
        self.images[image] = trees

    # host writes
    def write_tables(self, names=("band", "map", "limits", "zc")):
        test = self.test
        if "band" in names:
            for index, word in enumerate(self.band):
                test.write(0x1000 + 4 * index, word)
        if "map" in names:
            for strategy, points in enumerate(self.curve):
                for i, point in enumerate(points):
                    test.write(0x3000 + 4 * (32 * strategy + i), point)
            for e in range(self.build.electrode_count):
                test.write(0x3000 + 4 * (0x100 + e), self.c_code[e] << 8 | self.t_code[e])
            for c in range(self.build.channel_count):
                test.write(0x3000 + 4 * (0x140 + c), self.mapping[c])
        if "limits" in names:
            for e, limit in enumerate(self.limit):
                test.write(0x4000 + 4 * e, limit)
        if "zc" in names:
            for index, word in enumerate(self.zc):
                if index % 8 < 5:
                    test.write(0x2000 + 4 * index, word)

    def flush_all(self):
        for block in regs.BLOCKS:
            self.test.flush(block)

    # implant rules
    def stim_field(self, name):
        return self.test.blocks["stim"].get(self.test.shadow["stim"], name)

    def rule_values(self):
        return (self.stim_field("min_gap"), self.stim_field("spacing"), self.stim_field("width"), list(self.limit))

    def implant_rules(self, values):
        min_gap, spacing, width, limits = values
        self.test.cmd("rules %d %d" % (min_gap, spacing))
        self.test.cmd("widths %d" % width)
        for e, limit in enumerate(limits):
            self.test.cmd("limit %d %d" % (e, limit))

    def relaxed_rules(self, old, new):
        """Rules that both the old and the new configuration meet, for the frames around a commit."""
        min_gap = min(old[0], new[0])
        spacing = min(old[1], new[1])
        limits = [max(a, b) for a, b in zip(old[3], new[3])]
        self.test.cmd("rules %d %d" % (min_gap, spacing))
        # the testbench reads a width list only when it has one or three entries
        self.test.cmd("widths %d %d %d" % (old[2], new[2], new[2]))
        for e, limit in enumerate(limits):
            self.test.cmd("limit %d %d" % (e, limit))

    # implant answers
    def draw_implant(self):
        rng = self.rng
        link = self.test.blocks["link"]
        shadow = self.test.shadow["link"]
        short = link.get(shadow, "short_threshold")
        high = link.get(shadow, "open_threshold")
        faulted = []
        for e in range(32):
            if rng.random() < 0.12:
                open_side = rng.random() < 0.5 or short == 0
                if open_side and high < 65535:
                    value = int(rng.integers(high + 1, 65536))
                elif short > 0:
                    value = int(rng.integers(0, short))
                else:
                    value = 65535
                faulted.append(e)
            else:
                value = int(rng.integers(short, high + 1))
            self.test.cmd("impedance %d %d" % (e, value))
        self.silent = 0
        for e in range(32):
            if rng.random() < 0.06:
                self.silent |= 1 << e
        self.test.cmd("silent %x" % self.silent)
        self.test.cmd("answer_errors %d" % int(rng.integers(0, 4)))
        self.summary["impedance faults"] = faulted
        self.summary["silent"] = "%x" % self.silent


def audio_segment(test, seconds):
    rng = test.rng
    level = 10 ** (rng.uniform(-32, -6) / 20)
    kind = int(rng.integers(0, 5))
    if kind == 0:
        return gen_top.speech_mix(test, seconds, level)
    if kind == 1:
        return gen_top.babble(seconds, level, rng)
    if kind == 2:
        return gen_top.tone(seconds, rng.uniform(100, 6000), level, rng.uniform(0, 6.28))
    if kind == 3:
        return gen_top.harmonic(seconds, rng.uniform(90, 400), level, rng=rng)
    return gen_top.clipped(seconds, rng.uniform(200, 2000), rng.uniform(0.5, 2.0), rng.uniform(0.2, 0.75))


def random_audio(test, seconds):
    """Sound and silence in turn, with the accessory slots quiet in the silent parts."""
    rng = test.rng
    parts = [gen_top.silence(0.002)]
    loud = [np.zeros(len(parts[0]))]
    total = 0.002
    while total < seconds:
        quiet = rng.random() < 0.3
        length = min(rng.uniform(0.004, 0.025 if quiet else 0.02), seconds - total)
        if length * RATE < 1:
            break
        parts.append(gen_top.silence(length) if quiet else audio_segment(test, length))
        loud.append(np.full(len(parts[-1]), 0.0 if quiet else 1.0))
        total += length
    front = np.concatenate(parts)
    gate = np.concatenate(loud)
    delay = int(rng.integers(0, 3))
    rear = np.concatenate([np.zeros(delay), front[:len(front) - delay]]) * rng.uniform(0.3, 1.2)
    rear += rng.standard_normal(len(front)) * 1e-3 * gate
    accessory = None
    if test.build.has_accessory:
        n = len(front)
        t = np.arange(n) / RATE
        slots = []
        for _ in range(2):
            amplitude = int(rng.integers(0, 32768))
            if rng.random() < 0.5:
                wave = amplitude * np.sin(2 * np.pi * rng.uniform(50, 7000) * t)
            else:
                wave = amplitude * np.clip(rng.standard_normal(n) / 3, -1, 1)
            slots.append(np.round(wave * gate).astype(int))
        accessory = np.stack(slots, axis=1)
    return front, np.clip(rear, -1.0, 1.0), accessory


class Timeline:
    """Program time in milliseconds, as far as the generator can tell."""

    def __init__(self, test):
        self.test = test
        self.now = 0.0

    def wait_ms(self, ms):
        if ms > 0:
            self.test.wait_ms(ms)
            self.now += ms

    def hop_ms(self):
        ctl = self.test.blocks["ctl"]
        hop = min(max(ctl.get(self.test.shadow["ctl"], "hop"), 4), 32)
        return hop / 16.0

    def to_slot(self, extra_cycles):
        self.test.cmd("wait_tick slot 1")
        self.test.cmd("wait %d" % extra_cycles)
        self.now += self.hop_ms() / 2 + extra_cycles / 64000.0

    def to_boundary(self, count, extra_cycles=0):
        self.test.cmd("wait_tick boundary %d" % count)
        if extra_cycles:
            self.test.cmd("wait %d" % extra_cycles)
        self.now += self.hop_ms() * (count - 0.5) + extra_cycles / 64000.0


def setup(config, timeline, redraw):
    test = config.test
    test.mark("setup")
    test.read(regs.ADDR["ID"], 0x57430100)
    if redraw:
        config.draw_all()
        config.draw_tables()
    config.write_tables()
    trees, kinds = config.draw_image(allow_error=False)
    config.write_image(1, trees)
    config.summary["image 1"] = kinds
    config.flush_all()
    irq_enable = int(config.rng.integers(0, 128))
    test.write(regs.ADDR["IRQ_ENABLE"], irq_enable)
    test.commit()
    test.swap()
    config.active_image = 1
    config.implant_rules(config.rule_values())
    # a commit of the next event must not merge with this one
    timeline.to_boundary(1)


def commit_changes(config, timeline):
    """Redraws a few register blocks and tables and commits them together."""
    test = config.test
    rng = config.rng
    test.mark("commit")
    old = config.rule_values()
    names = list(rng.choice(["ctl", "fe", "fft", "env", "feat", "tree", "arb", "sel", "map", "stim", "link"],
                            size=int(rng.integers(1, 5)), replace=False))
    for name in names:
        getattr(config, "draw_" + name)()
    if "link" in names:
        config.draw_timeout(config.commit_rng)
    config.draw_pdm(config.gain_rng)
    test.flush("pdm")
    tables = list(rng.choice(["band", "map", "limits", "zc"], size=int(rng.integers(0, 3)), replace=False))
    if "limits" in tables or "stim" in names:
        config.charge_limits()
        if "limits" not in tables:
            tables.append("limits")
    for name in tables:
        if name == "band":
            config.band_table()
        elif name == "map":
            config.curves()
            config.levels()
            config.electrode_map()
        elif name == "zc":
            config.zc_table()
    config.write_tables(tables)
    for name in names:
        test.flush(name)
    new = config.rule_values()
    config.relaxed_rules(old, new)
    test.commit()
    timeline.to_boundary(2, SLOT_DELAY + 100)
    config.implant_rules(new)
    config.summary.setdefault("commits", []).append(sorted(names) + sorted(tables))


def checker_violation(config, timeline):
    """A phase width or gap the checker refuses, then the fix and the clear."""
    test = config.test
    rng = config.rng
    test.mark("violation")
    # records flow only while the path is awake
    test.cmd("wait_asleep 0 %d" % (40 * 64000))
    good_width = config.stim_field("width")
    good_gap = config.stim_field("gap")
    if rng.random() < 0.6:
        test.field("stim", "width", int(rng.integers(0, 2)))
    else:
        test.field("stim", "gap", 0)
    test.field("stim", "ramp_frames", log_int(rng, 0, 12))
    test.write_word("stim", 0)
    test.write_word("stim", 1)
    test.commit()
    timeline.wait_ms(rng.uniform(6, 12))
    test.field("stim", "width", good_width)
    test.field("stim", "gap", good_gap)
    test.write_word("stim", 0)
    test.commit()
    timeline.to_boundary(2, SLOT_DELAY + 100)
    timeline.to_slot(STATUS_WINDOW)
    test.write(regs.ADDR["CLEAR"], regs.CLEAR_LOCKOUT)
    config.summary.setdefault("done", []).append("violation")


def image_swap(config, timeline):
    test = config.test
    test.mark("swap")
    image = 1 - config.active_image
    trees, kinds = config.draw_image(allow_error=True)
    config.write_image(image, trees)
    test.swap()
    config.active_image = image
    timeline.to_boundary(2)
    config.summary.setdefault("swaps", []).append(kinds)


def telemetry_traffic(config, timeline):
    """Host requests, answer errors, compliance flags and new impedances."""
    test = config.test
    rng = config.rng
    test.mark("telemetry")
    for _ in range(int(rng.integers(1, 3))):
        # now and then an electrode the build does not have
        high = 32 if rng.random() < 0.2 else config.build.electrode_count
        electrode = int(rng.integers(0, high))
        timeline.to_slot(500)
        test.write(regs.ADDR["CTRL"], regs.CTRL_TELEMETRY | electrode << 8)
    if rng.random() < 0.5:
        test.cmd("answer_errors %d" % int(rng.integers(1, 4)))
    if rng.random() < 0.5:
        flags = int(rng.integers(0, 1 << 32)) & int(rng.integers(0, 1 << 32))
        test.cmd("compliance %x" % flags)
        timeline.wait_ms(rng.uniform(0.5, 2.0))
        test.cmd("compliance 0")
    if rng.random() < 0.4:
        electrode = int(rng.integers(0, 32))
        test.cmd("impedance %d %d" % (electrode, int(rng.integers(0, 65536))))
    config.summary.setdefault("done", []).append("telemetry")


def status_access(config, timeline):
    """Reads of the link status, then clears and new interrupt enables, all between status changes."""
    test = config.test
    rng = config.rng
    test.mark("status")
    timeline.to_slot(STATUS_WINDOW)
    for name in ("FAULT", "COMPLIANCE", "STATUS", "TELEMETRY", "IRQ_STATUS"):
        test.cmd("readlog %04x" % regs.ADDR[name])
    timeline.to_slot(STATUS_WINDOW)
    for e in rng.choice(config.build.electrode_count, size=3, replace=False):
        test.cmd("readlog %04x" % (0x5000 + 4 * int(e)))
    timeline.to_slot(STATUS_WINDOW)
    clear = int(rng.integers(0, 64))
    test.write(regs.ADDR["CLEAR"], clear)
    test.write(regs.ADDR["IRQ_STATUS"], int(rng.integers(0, 128)))
    test.write(regs.ADDR["IRQ_ENABLE"], int(rng.integers(0, 128)))
    config.summary.setdefault("done", []).append("status clear %02x" % clear)


def readback(config, timeline):
    """Shadow words and table entries read back as written."""
    test = config.test
    rng = config.rng
    test.mark("readback")
    for name in rng.choice(regs.BLOCKS, size=3, replace=False):
        block = test.blocks[name]
        k = int(rng.integers(0, block.words))
        test.read(block.address(k), block.word(test.shadow[name], k))
    index = int(rng.integers(0, 65))
    word = config.band[index]
    test.read(0x1000 + 4 * index, word & (1 << 31 | 0x1F << 16 | 0x1FF))
    e = int(rng.integers(0, config.build.electrode_count))
    test.read(0x3000 + 4 * (0x100 + e), config.c_code[e] << 8 | config.t_code[e])
    test.read(0x4000 + 4 * e, config.limit[e])
    k = int(rng.integers(0, 4))
    value = config.zc[8 * k] & 0x3FFFF
    test.read(0x2000 + 32 * k, value | (0xFFFC0000 if value >> 17 else 0))
    trees = config.images[config.active_image]
    tree = int(rng.integers(0, len(trees)))
    node = int(rng.choice(sorted(trees[tree])))
    # a read returns the stored fields in place and the parity in bit 31
    test.read(config.node_address(tree, config.active_image, node), gen_top.store_node(trees[tree][node], test.build))


def telemetry_meeting(config, timeline):
    """Time-outs that end in slot cycles, a host request waiting for one, and a commit that lowers the
    time-out below the running count."""
    test = config.test
    rng = config.rng
    test.mark("meet")
    kept = {name: test.shadow[name] for name in ("link", "stim")}
    retries = int(rng.integers(1, 4))

    # an attempt that waits for an answer that never comes
    test.cmd("silent ffffffff")
    test.field("link", "telemetry_enable", 1)
    test.field("link", "keepalive_interval", 1)
    test.field("link", "retry_limit", retries)
    test.field("link", "timeout_ticks", int(rng.integers(20000, 65536)))
    test.flush("link")
    test.commit()
    timeline.to_boundary(1)
    timeline.wait_ms(rng.uniform(4.5, 6.0))

    # Every frame is 48 bits long while stimulation is off, so a time-out of one slot period less 48
    # ticks ends every attempt in the next slot cycle. The count has passed it at the commit.
    hop = min(max(test.blocks["ctl"].get(test.shadow["ctl"], "hop"), 4), 32)
    test.field("link", "timeout_ticks", 125 * hop - 48)
    test.field("stim", "enable", 0)
    test.flush("link")
    test.flush("stim")
    test.commit()
    timeline.to_boundary(1)
    timeline.to_slot(500)
    high = 32 if rng.random() < 0.2 else config.build.electrode_count
    test.write(regs.ADDR["CTRL"], regs.CTRL_TELEMETRY | int(rng.integers(0, high)) << 8)
    timeline.wait_ms(timeline.hop_ms() * (4 * retries + 8))

    test.shadow.update(kept)
    test.cmd("silent %x" % config.silent)
    test.flush("link")
    test.flush("stim")
    test.commit()
    timeline.to_boundary(2, SLOT_DELAY + 100)
    config.summary.setdefault("done", []).append("meet with %d retries at hop %d" % (retries, hop))


def reset_under_traffic(config, timeline):
    test = config.test
    rng = config.rng
    test.mark("reset")
    if not config.anywhere:
        # no answer may be in flight when the reset cuts the receiver
        test.cmd("silent ffffffff")
        timeline.wait_ms(0.15)
        timeline.to_boundary(1, RESET_AFTER_BOUNDARY)
    else:
        # Inside a forward frame, every frame being at least 48 ticks long, or up to 250 ticks after the
        # start of one, where its request is answered, or at any cycle of a frame period.
        place = int(rng.integers(0, 3))
        if place < 2:
            test.cmd("wait_link 1")
            after = int(rng.integers(0, 48 * 32 - 2)) if place == 0 else int(rng.integers(48 * 32, 8000))
            test.cmd("wait %d" % after)
            timeline.now += timeline.hop_ms() / 2
        else:
            timeline.to_boundary(1, int(rng.integers(0, 64000 * timeline.hop_ms())))
        if place == 0:
            config.summary["resets in a frame"] = config.summary.get("resets in a frame", 0) + 1
    mode = int(rng.integers(0, 3))
    low = int(rng.integers(1, 12))
    ctl = test.blocks["ctl"]
    data = ctl.set(ctl.reset, "hop", int(rng.integers(0, 64)))
    test.cmd("reset %d %d %04x %08x" % (low, mode, ctl.address(0), data))
    if mode:
        test.read(ctl.address(0), data)
    kept = dict(test.shadow)
    test.shadow = {name: block.reset for name, block in test.blocks.items()}
    config.active_image = 0
    redraw = rng.random() < 0.5
    if not redraw:
        test.shadow = kept
    setup(config, timeline, redraw=redraw)
    test.cmd("silent %x" % config.silent)
    config.summary.setdefault("done", []).append("reset mode %d%s" % (mode, ", new configuration" if redraw else ""))


EVENTS = {
    "commit": commit_changes,
    "swap": image_swap,
    "telemetry": telemetry_traffic,
    "status": status_access,
    "readback": readback,
    "violation": checker_violation,
    "reset": reset_under_traffic,
    "meet": telemetry_meeting,
}


def random_run(test, seconds=0.08, resets=1, violations=1, anywhere=False, answers_cut=0, meet=False):
    """With anywhere, resets fall at any cycle and the time-out takes every value the model can order.
    The run fails when fewer than answers_cut answers of the implant are cut by a reset. With meet, one
    telemetry meeting event is added, and the run fails unless it reaches each of its three cases."""
    rng = test.rng
    config = RandomConfig(test)
    config.anywhere = anywhere
    timeline = Timeline(test)
    config.draw_all()
    config.draw_tables()
    config.draw_implant()
    setup(config, timeline, redraw=False)
    front, rear, accessory = random_audio(test, seconds)
    test.audio(front, accessory, rear)

    events = ["commit", "commit", "swap", "telemetry", "status", "readback"]
    events += ["reset"] * resets + ["violation"] * violations + ["meet"] * meet
    events += [str(name) for name in rng.choice(["commit", "swap", "telemetry", "status", "readback"], size=3)]
    events = [events[i] for i in rng.permutation(len(events))]
    times = sorted(rng.uniform(2.0, seconds * 1000 - 10, len(events)))
    for name, at in zip(events, times):
        # the decimator check needs 220 samples before the first reset
        if name == "reset":
            at = max(at, 16.0)
        timeline.wait_ms(at - timeline.now)
        EVENTS[name](config, timeline)
    # Every event has taken effect by the time its step returns, so the run ends 3 ms after the last one
    # instead of at the end of the audio.
    timeline.wait_ms(3)
    test.cmd("readlog %04x" % regs.ADDR["DROP_COUNT"])
    test.cmd("readlog %04x" % regs.ADDR["FRAME_COUNT"])
    test.setup["random"] = dict(config.summary, events=events, program_ms=round(timeline.now, 1),
                                answers_cut=answers_cut, slot_retries=int(meet), slot_failures=int(meet),
                                commit_timeouts=int(meet),
                                registers={name: "%x" % value for name, value in test.shadow.items()})
    test.setup["checks"] += ["chain", "no_drop", "records", "telemetry_model", "random_events"]


TESTS = {
    "rand-large-1": (lambda t: random_run(t), 101),
    "rand-large-2": (lambda t: random_run(t, resets=0), 102),
    "rand-large-3": (lambda t: random_run(t, resets=2), 103),
    "rand-large-4": (lambda t: random_run(t, violations=0), 104),
    "rand-small-1": (lambda t: random_run(t), 111),
    "rand-small-2": (lambda t: random_run(t, resets=0), 112),
    "rand-large-5": (lambda t: random_run(t, resets=2, anywhere=True), 124),
    "rand-small-3": (lambda t: random_run(t, resets=2, anywhere=True), 136),
    "rand-small-4": (lambda t: random_run(t, resets=2, anywhere=True, answers_cut=1), 130),
    "rand-large-6": (lambda t: random_run(t, resets=1, meet=True), 146),
    "rand-small-5": (lambda t: random_run(t, resets=2, anywhere=True, meet=True), 150),
}
