#!/usr/bin/env python3
import importlib
import json
import os
import sys

import numpy as np
from scipy import signal

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
import wci_model as model  # noqa: E402
import wci_regs as regs  # noqa: E402

RATE = 16000
CYCLES_PER_MS = 64000


# audio

def tone(seconds, frequency, amplitude, phase=0.0):
    t = np.arange(int(seconds * RATE)) / RATE
    return amplitude * np.sin(2 * np.pi * frequency * t + phase)


def harmonic(seconds, f0, amplitude, count=8, rng=None):
    t = np.arange(int(seconds * RATE)) / RATE
    out = np.zeros_like(t)
    for k in range(1, count + 1):
        if k * f0 >= RATE / 2:
            break
        phase = 0.0 if rng is None else rng.uniform(0, 2 * np.pi)
        out += np.sin(2 * np.pi * k * f0 * t + phase) / k
    return amplitude * out / np.max(np.abs(out))


def speech_noise(seconds, amplitude, rng, modulation_hz=4.0):
    n = int(seconds * RATE)
    white = rng.standard_normal(n)
    # speech-shaped: low-pass tilt above 500 Hz plus a high-pass at 100 Hz
    b, a = signal.butter(1, 500 / (RATE / 2), "low")
    shaped = signal.lfilter(b, a, white) + 0.15 * white
    b, a = signal.butter(2, 100 / (RATE / 2), "high")
    shaped = signal.lfilter(b, a, shaped)
    envelope = 0.55 + 0.45 * np.sin(2 * np.pi * modulation_hz * np.arange(n) / RATE + rng.uniform(0, 6.28))
    out = shaped * envelope
    return amplitude * out / np.max(np.abs(out))


def babble(seconds, amplitude, rng, talkers=4):
    out = sum(speech_noise(seconds, 1.0, rng, rng.uniform(2.5, 6.0)) for _ in range(talkers))
    return amplitude * out / np.max(np.abs(out))


def silence(seconds):
    return np.zeros(int(seconds * RATE))


def clipped(seconds, frequency, drive, limit):
    return np.clip(tone(seconds, frequency, drive), -limit, limit)


def concat(*parts):
    return np.concatenate(parts)


class Test:
    """One test: build, register program, audio and the facts the checker needs."""

    def __init__(self, name, build, out_dir, seed):
        self.name = name
        self.build = model.Build(build)
        self.build_name = build
        self.out_dir = out_dir
        self.rng = np.random.default_rng(seed)
        self.lines = []
        self.blocks = regs.blocks(build)
        self.shadow = {name: block.reset for name, block in self.blocks.items()}
        self.setup = {"test": name, "build": build, "seed": seed, "checks": [], "trees": None,
                      "phases": {}}
        self.mic = None
        self.accessory = None

    # program commands
    def cmd(self, text):
        self.lines.append(text)

    def write(self, addr, data, strobe=0xF, error=0):
        self.cmd("write %04x %08x %x %d" % (addr, data & 0xFFFFFFFF, strobe, error))

    def read(self, addr, expect, mask=0xFFFFFFFF, error=0):
        self.cmd("read %04x %08x %08x %d" % (addr, expect & 0xFFFFFFFF, mask, error))

    def wait_ms(self, ms):
        self.cmd("wait %d" % int(ms * CYCLES_PER_MS))

    def mark(self, name):
        self.cmd("mark %s" % name)

    # register blocks
    def field(self, block, field, value):
        self.shadow[block] = self.blocks[block].set(self.shadow[block], field, value)

    def write_word(self, block, k):
        reg = self.blocks[block]
        self.write(reg.address(k), reg.word(self.shadow[block], k))

    def flush(self, block):
        for k in range(self.blocks[block].words):
            self.write_word(block, k)

    def commit(self):
        self.write(regs.ADDR["CTRL"], regs.CTRL_COMMIT)

    # tables
    def band_table(self, channels):
        edges = np.unique(np.round(np.geomspace(2, 65, channels + 1)).astype(int))
        while len(edges) < channels + 1:
            edges = np.unique(np.concatenate([edges, [edges[-1] + 1]]))
        table = []
        for index in range(model.BIN_COUNT):
            if index < edges[0] or index >= edges[-1]:
                table.append(None)
                continue
            channel = int(np.searchsorted(edges, index, side="right") - 1)
            last = index == edges[channel + 1] - 1 and channel + 1 < channels
            weight = 192 if last else 256
            table.append((channel, weight))
        for index, entry in enumerate(table):
            word = 0 if entry is None else (1 << 31) | (entry[0] << 16) | entry[1]
            self.write(0x1000 + 4 * index, word)
        self.setup["band_table"] = table
        return table

    def map_tables(self, electrode_of_channel=None, t_code=None, c_code=None, exponent=None):
        channels = self.build.channel_count
        strategies = self.build.strategy_count
        electrode_of_channel = electrode_of_channel or list(range(channels))
        t_code = t_code or [20 + e for e in range(self.build.electrode_count)]
        c_code = c_code or [180 + (e % 5) * 10 for e in range(self.build.electrode_count)]
        curves = []
        for strategy in range(strategies):
            power = exponent[strategy] if exponent else 0.4 + 0.1 * strategy
            points = [int(round(65535 * (i / 16.0) ** power)) for i in range(17)]
            curves.append(points)
            for i, point in enumerate(points):
                self.write(0x3000 + 4 * (32 * strategy + i), point)
        for e in range(self.build.electrode_count):
            self.write(0x3000 + 4 * (0x100 + e), (c_code[e] << 8) | t_code[e])
        for c in range(channels):
            self.write(0x3000 + 4 * (0x140 + c), electrode_of_channel[c])
        self.setup["map"] = {"curves": curves, "t": t_code, "c": c_code, "electrode": electrode_of_channel}

    def charge_limits(self, limits):
        for e, limit in enumerate(limits):
            self.write(0x4000 + 4 * e, limit)
            self.cmd("limit %d %d" % (e, limit))
        self.setup["limits"] = limits

    def tree_images(self, depth=6, image=1, thresholds=None):
        images = []
        for tree in range(self.build.tree_count):
            words = model.random_tree(self.rng, self.build.tree_nodes, depth, 32, self.build.strategy_count,
                                      thresholds)
            stored = [store_node(word, self.build) for word in words]
            images.append(stored)
            for node, word in enumerate(words):
                self.write(0x8000 + 0x800 * tree + 0x400 * image + 4 * node, word)
        self.setup["trees"] = images
        return images

    def swap(self):
        self.write(regs.ADDR["CTRL"], regs.CTRL_SWAP)

    # audio
    def audio(self, mic, accessory=None, second_mic=None):
        mic = np.asarray(mic, dtype=float)
        second = mic if second_mic is None else np.asarray(second_mic, dtype=float)
        accessory = np.zeros((len(mic), 2)) if accessory is None else accessory
        path = os.path.join(self.out_dir, "stimulus.txt")
        with open(path, "w") as handle:
            for index in range(len(mic)):
                handle.write("%.7f %.7f %d %d\n" % (mic[index], second[index], accessory[index][0],
                                                    accessory[index][1]))
        self.cmd("audio %s" % path)
        self.setup["audio_samples"] = len(mic)

    def save(self):
        self.cmd("finish")
        with open(os.path.join(self.out_dir, "program.txt"), "w") as handle:
            handle.write("\n".join(self.lines) + "\n")
        with open(os.path.join(self.out_dir, "setup.json"), "w") as handle:
            json.dump(self.setup, handle)


def store_node(word, build):
    """Stored fields of a host node word, with the parity bit the hardware adds."""
    if (word >> 30) & 1:
        stored = (1 << 30) | (word & (0xF << 24)) | (word & ((1 << (3 * build.strategy_count)) - 1))
    else:
        left_mask = 0xFF if build.tree_nodes == 256 else 0x3F
        stored = word & ((0x1F << 24) | (0xFFF << 12) | left_mask)
    return model.with_parity(stored)


# common setup

def standard_setup(test, hop=16, all_channel=False, select=8, width=24, gap=4, min_gap=4, spacing=None,
                   enable=True, electrode_map=None, limits=None, arb_fast=True, agc=True, trees=True):
    build = test.build
    spacing = spacing or build.spacing_min
    test.mark("setup")
    test.read(regs.ADDR["ID"], 0x57430100)
    test.band_table(build.channel_count)
    test.map_tables(electrode_of_channel=electrode_map)
    if limits is None:
        limits = [200 * width] * build.electrode_count
        limits[3] = 100 * width
        limits[build.electrode_count - 2] = 60 * width + width // 2
    test.charge_limits(limits)
    if trees:
        test.tree_images()
    test.field("ctl", "hop", hop)
    test.field("sel", "all_channel", int(all_channel))
    test.setup["select"] = select
    test.field("sel", "select_count", sum(select << (4 * s) for s in range(8)))
    test.field("stim", "width", width)
    test.field("stim", "gap", gap)
    test.field("stim", "min_gap", min_gap)
    test.field("stim", "spacing", spacing)
    test.field("stim", "enable", int(enable))
    test.field("env", "nr_depth", sum(((s % 4) << (2 * s)) for s in range(build.strategy_count)))
    test.field("fe", "agc_enable", int(agc))
    if arb_fast:
        test.field("arb", "dwell_frames", 6)
        test.field("arb", "confirm_frames", 2)
        test.field("arb", "crossfade_frames", 4)
        test.field("arb", "refill_frames", 10)
        test.field("arb", "margin", 1)
    for block in ("ctl", "sel", "stim", "env", "fe", "arb", "map"):
        test.flush(block)
    test.commit()
    if trees:
        test.swap()
    test.cmd("rules %d %d" % (min_gap, spacing))
    test.cmd("widths %d" % width)


def speech_mix(test, seconds, level=0.3):
    rng = test.rng
    return speech_noise(seconds, level, rng) + harmonic(seconds, 180.0, level * 0.5, rng=rng)


# tests

def t_e2e(test, hop, all_channel=False, seconds=0.07):
    standard_setup(test, hop=hop, all_channel=all_channel)
    audio = concat(silence(0.004), speech_mix(test, seconds - 0.004))
    if hop == 32:
        # end on a tone clipped at the largest input the modulator takes
        audio[-240:] = clipped(0.015, 700.0, 2.0, 0.75)
    accessory = None
    if hop == 16 and not all_channel:
        host_responses(test)
    if test.build.has_accessory and hop == 16:
        slot0 = (3000 * np.sin(2 * np.pi * 1000 * np.arange(len(audio)) / RATE)).astype(int)
        slot1 = (-9000 * np.ones(len(audio))).astype(int)
        accessory = np.stack([slot0, slot1], axis=1)
        test.field("pdm", "accessory_enable", 1)
        test.field("pdm", "tdm_slot", 0)
        test.flush("pdm")
        test.commit()
    test.audio(audio, accessory)
    test.wait_ms(seconds * 1000 + 4)
    test.cmd("readlog %04x" % regs.ADDR["DROP_COUNT"])
    test.cmd("readlog %04x" % regs.ADDR["FRAME_COUNT"])
    test.setup["checks"] += ["chain", "no_drop", "records"]


def host_responses(test):
    test.mark("host_responses")
    test.read(0x0048, 0, error=1)
    test.read(regs.ADDR["ACO_STATUS"], 0)
    test.read(0x0104, 0, error=1)
    test.write(0x0600, 1, error=1)
    test.write(regs.ADDR["ID"], 0x12345678, error=1)
    test.read(regs.ADDR["ID"], 0x57430100)
    test.write(0x4000, 0x1234, strobe=0x3, error=1)
    test.read(0x4000, test.setup["limits"][0])
    test.write(regs.ADDR["IRQ_ENABLE"], 0x0000FF41, strobe=0x1)
    test.read(regs.ADDR["IRQ_ENABLE"], 0x41)
    test.read(0x8000 + 0x400, test.setup["trees"][0][0])
    test.read(0x8000 + 0x800 * test.build.tree_count, 0, error=1)


def periodic_setup(test, seconds):
    # exact 16-sample period through the accessory slot, so the levels and features repeat in every frame
    standard_setup(test, hop=16, agc=False, arb_fast=False, select=12)
    test.field("fe", "preemph_enable", 0)
    test.field("pdm", "accessory_enable", 1)
    test.field("pdm", "mic0_gain", 0)
    test.field("pdm", "mic1_gain", 0)
    for block in ("fe", "pdm"):
        test.flush(block)
    test.commit()
    n = int(seconds * RATE)
    phase = np.arange(n) % 16
    wave = np.zeros(n)
    for k, amplitude in ((1, 9000), (2, 5000), (3, 2500), (5, 1200), (7, 600)):
        wave += amplitude * np.sin(2 * np.pi * k * phase / 16 + k)
    accessory = np.stack([wave.astype(int), np.zeros(n, dtype=int)], axis=1)
    test.audio(np.zeros(n), accessory)


def t_latency(test):
    periodic_setup(test, 0.075)
    test.wait_ms(30)
    test.mark("trees")
    features = list(range(0, 2 * test.build.channel_count // 2, 2))[:10]
    test.cmd("trees_from_features 10 %d 0 %s" % (test.build.tree_count, " ".join(str(f) for f in features)))
    test.setup["chain_features"] = features
    test.swap()
    test.wait_ms(6)
    test.mark("measure")
    test.wait_ms(36)
    test.setup["checks"] += ["chain", "no_drop", "latency"]


def t_latency_all_channel(test):
    periodic_setup(test, 0.075)
    # Every channel pulses once per frame under every strategy. The noise reduction is the same for every
    # strategy, so a switch leaves the features and the tree paths as they are.
    test.field("sel", "all_channel", 1)
    test.field("env", "nr_depth", 0)
    test.field("map", "base_level", 0)
    test.field("stim", "period", period_words(16 * 125 * 16))
    test.field("arb", "dwell_frames", 8)
    test.field("arb", "crossfade_frames", 8)
    for block in ("sel", "env", "map", "stim", "arb"):
        test.flush(block)
    test.commit()
    test.wait_ms(30)
    test.mark("trees")
    features = list(range(0, test.build.channel_count, 2))[:10]
    test.cmd("trees_from_features 10 %d 0 %s" % (test.build.tree_count, " ".join(str(f) for f in features)))
    test.setup["chain_features"] = features
    test.swap()
    test.wait_ms(6)
    test.mark("measure")

    # host override switches, each followed by a crossfade of 8 frames and a few frames without
    test.field("arb", "override_enable", 1)
    for strategy in (5, 2, 7):
        test.field("arb", "override_strategy", strategy)
        test.flush("arb")
        test.commit()
        test.wait_ms(12)
    test.setup["checks"] += ["chain", "no_drop", "latency", "crossfade_latency"]


def t_accuracy(test):
    standard_setup(test, hop=32, agc=False, arb_fast=False)
    test.field("fe", "preemph_enable", 0)
    test.flush("fe")
    test.commit()
    parts = [silence(0.002)]
    for step, db in enumerate(range(0, -66, -6)):
        frequency = 250.0 * (1 + step % 7) + 37.0 * step
        parts.append(tone(0.006, frequency, 0.7 * 10 ** (db / 20.0), phase=step))
    test.audio(concat(*parts))
    test.wait_ms(len(np.concatenate(parts)) / 16.0 + 4)
    test.setup["checks"] += ["accuracy", "chain"]


def t_reset(test):
    standard_setup(test, hop=16)
    test.audio(speech_mix(test, 0.085))
    test.wait_ms(20.3)
    test.mark("reset_mid_traffic")
    test.cmd("reset 7 1 %04x %08x" % (regs.ADDR["IRQ_ENABLE"], 0x7F))
    test.read(regs.ADDR["IRQ_ENABLE"], 0x7F)
    test.shadow = {name: block.reset for name, block in test.blocks.items()}
    standard_setup(test, hop=16)
    test.wait_ms(22.7)
    test.mark("reset_during_stimulation")
    test.cmd("reset 3 2 %04x %08x" % (regs.ADDR["IRQ_ENABLE"], 0x21))
    test.read(regs.ADDR["IRQ_ENABLE"], 0x21)
    test.read(regs.ADDR["SEQUENCE"], 0, 0xFFFFFF00)
    test.shadow = {name: block.reset for name, block in test.blocks.items()}
    standard_setup(test, hop=16)
    test.wait_ms(26)
    test.setup["checks"] += ["chain", "resets"]


def single_channel_setup(test, period, ramp_frames=None, **setup):
    # channel 0 alone on electrode 0
    standard_setup(test, **setup)
    electrodes = (1 << test.build.electrode_count) - 1
    test.field("map", "base_level", 0)
    test.field("map", "electrode_mask", electrodes & ~1)
    test.field("stim", "period", period_words(period))
    if ramp_frames is not None:
        test.field("stim", "ramp_frames", ramp_frames)
    for block in ("map", "stim"):
        test.flush(block)
    test.commit()


def t_reset_holdoff(test):
    # a period of 3,999.5 ticks gives the frame before the reset one pulse at offset 3,999. hop 31 after
    # it puts an epoch at 8,716 ticks, the first that the hold-off lets through.
    ctl = test.blocks["ctl"]
    single_channel_setup(test, 63992, hop=32, width=255, gap=63)
    test.audio(speech_mix(test, 0.011, 0.4))
    test.cmd("wait_tick boundary 3")
    test.cmd("wait_link 1")
    test.cmd("wait %d" % (32 * 88))
    test.mark("reset_after_frame")
    test.cmd("reset 1 2 %04x %08x" % (ctl.address(0), ctl.word(ctl.set(ctl.reset, "hop", 31), 0)))
    test.shadow = {name: block.reset for name, block in test.blocks.items()}
    single_channel_setup(test, 63992, hop=31, width=255, gap=63)
    test.cmd("wait_tick slot 3")
    test.cmd("wait 3000")
    test.setup["checks"] += ["records", "no_violation", "resets", "reset_holdoff"]


def t_small_hop32(test):
    standard_setup(test, hop=32, all_channel=True, width=120, gap=20, min_gap=8)
    test.audio(concat(silence(0.002), speech_mix(test, 0.063, 0.4)))
    test.wait_ms(68)
    test.setup["checks"] += ["chain", "no_drop", "records"]


def zc_coefficients(test, centers, bandwidth=0.5):
    for k, center in enumerate(centers):
        low, high = center * (1 - bandwidth / 2), center * (1 + bandwidth / 2)
        b, a = signal.butter(1, [low / (RATE / 2), high / (RATE / 2)], "bandpass")
        words = [int(round(v * 65536)) for v in (b[0], b[1], b[2], a[1], a[2])]
        for i, word in enumerate(words):
            test.write(0x2000 + 4 * (8 * k + i), word & 0x3FFFF)
    test.setup["zc_centers"] = list(centers)


def t_zc(test):
    standard_setup(test, hop=16, all_channel=True)
    # filter 2 is loaded but left disabled
    zc_coefficients(test, (250.0, 375.0, 500.0))
    test.field("sel", "zc_enable", 0x3)
    test.flush("sel")
    test.commit()
    seconds = 0.07
    audio = concat(silence(0.002), tone(seconds - 0.002, 240.0, 0.3) + tone(seconds - 0.002, 390.0, 0.25, 1.0))
    test.audio(audio)
    test.wait_ms(36)
    test.mark("zc_commit")
    test.field("sel", "zc_enable", 0x5)
    test.flush("sel")
    test.commit()
    test.wait_ms(seconds * 1000 - 34)
    test.setup["checks"] += ["chain", "no_drop", "records", "zc"]


def t_stim_backlog(test):
    # widest pulses and gaps at the smallest spacing, so every channel lags far behind its due time
    standard_setup(test, hop=32, all_channel=True, width=255, gap=63, min_gap=255, spacing=63)
    zc_coefficients(test, (540.0, 520.0))
    test.field("sel", "zc_enable", 0x3)
    test.field("map", "base_level", 0)
    test.field("stim", "period", 0)
    for block in ("sel", "map", "stim"):
        test.flush(block)
    test.commit()
    # every frame is backlogged from the first one on, so a dozen frames cover the case
    seconds = 0.03
    voiced = speech_mix(test, seconds - 0.002, 0.15)
    voiced += tone(seconds - 0.002, 540.0, 0.3) + tone(seconds - 0.002, 520.0, 0.25, 1.0)
    test.audio(concat(silence(0.002), voiced))
    test.wait_ms(seconds * 1000 + 2)
    test.setup["checks"] += ["chain", "no_drop", "records", "no_violation", "backlog"]


def pulse_shape(test, width, gap, min_gap):
    test.field("stim", "width", width)
    test.field("stim", "gap", gap)
    test.field("stim", "min_gap", min_gap)


def backlog_setup(test, width, gap, min_gap, period, wait_ms=10):
    # the charge limits are set for these pulses, which the later ones meet too
    standard_setup(test, hop=4, all_channel=True, width=width, gap=gap, min_gap=min_gap, spacing=63)
    test.field("map", "base_level", 0)
    test.field("stim", "period", period_words(period))
    for block in ("map", "stim"):
        test.flush(block)
    test.commit()
    test.audio(concat(silence(0.002), speech_mix(test, wait_ms / 1000 + 0.003, 0.3)))
    test.wait_ms(wait_ms)


def commit_hop32(test):
    test.mark("hop32")
    test.field("ctl", "hop", 32)
    test.flush("stim")
    test.flush("ctl")
    test.commit()
    test.cmd("wait_tick boundary 1")
    test.cmd("wait_tick slot 1")
    test.wait_ms(3)


def t_stim_worst_frame(test):
    # Every channel is due once per 4,096 ticks and one wide pulse takes about 1.7 windows at hop 4, so
    # the windows end with most channels carried up to a period behind. How far the furthest one lags
    # repeats every 8 windows, and 11 ms puts the change near the top of that cycle.
    backlog_setup(test, 255, 63, 255, 0xFFFF, wait_ms=11)
    test.mark("violation")
    test.field("stim", "gap", 0)
    test.field("stim", "ramp_frames", 12)
    test.flush("stim")
    test.commit()
    test.cmd("wait_tick boundary 1")
    test.wait_ms(0.75)

    # hop 32 at the budget spacing with every pulse refused, so wci_link takes each record on offer
    pulse_shape(test, 1, 1, 0)
    test.field("stim", "period", 0)
    commit_hop32(test)
    test.setup["checks"] += ["chain", "no_drop", "records", "record_timing", "worst_frame"]


def period_words(period):
    return sum(period << (16 * s) for s in range(8))


def t_stim_kept_interval(test, width=24, min_gap=13, period=0, wait_ms=8, change=None, tail_ms=5.5):
    # Every channel drives electrode 0 and is due about once per budget spacing. A pulse with its minimum
    # gap takes a little longer (65 ticks at the defaults), so every step at hop 32 catches the channels
    # up by one or two periods.
    electrode = 0
    standard_setup(test, hop=32, all_channel=True, width=width, gap=4, min_gap=min_gap,
                   electrode_map=[electrode] * test.build.channel_count)
    test.field("map", "base_level", 0)
    test.field("stim", "period", period_words(period))
    test.field("link", "timeout_ticks", 6000)
    for block in ("map", "stim", "link"):
        test.flush(block)
    test.commit()
    test.audio(concat(silence(0.002), speech_mix(test, (wait_ms + 4.5) / 1000, 0.3)))
    test.wait_ms(wait_ms)

    # The open answer completes about 13 ticks into the frame after the request, while wci_link holds
    # that frame's first record, so every later record is skipped.
    test.mark("fault")
    test.cmd("impedance %d 30000" % electrode)
    test.cmd("answer_into_frame 16")
    test.write(regs.ADDR["CTRL"], regs.CTRL_TELEMETRY | (electrode << 8))

    if change is not None:
        gap, final_period, delay_ms = change
        test.wait_ms(delay_ms)
        test.mark("change")
        test.field("stim", "gap", gap)
        test.field("stim", "period", period_words(final_period))
        test.flush("stim")
        test.commit()

    test.wait_ms(tail_ms)
    test.setup["checks"] += ["chain", "no_drop", "records", "record_timing", "kept_interval"]


def t_stim_kept_interval_small(test):
    # At a period of 240 ticks a pulse is placed every 125 ticks, and the channels keep their staggers
    # modulo that period. An interphase gap of 29 and period 0 committed next make a pulse and its gap
    # 142 ticks against a period of 125, so the first frame under them holds 29 pulses and nearly every
    # step catches up two periods, however many frames at 240 ticks came before. Later frames hold 28
    # and stay below three quarters of the bound.
    # The request is written halfway between two slots and the commit halfway between the next two
    # boundaries, so the answer lands in the first frame after the change. The run must still last 200
    # PDM periods for the decimator check.
    t_stim_kept_interval(test, width=50, min_gap=13, period=3840, wait_ms=7.45, change=(29, 0, 1.96),
                         tail_ms=3.6)


def t_stim_hop_change(test):
    # Every channel is due once per budget spacing and the pulses are placed every 100 ticks from the
    # window start, so each window at hop 4 ends at exactly 500 ticks with all 22 channels carried.
    backlog_setup(test, 24, 4, 48, 0)
    commit_hop32(test)
    test.setup["checks"] += ["chain", "no_drop", "records", "no_violation", "record_timing", "hop_backlog"]


def ramp_from_violation(test, repair_mark=None):
    # a phase width of 1 trips the checker in the next frame and is repaired at the boundary after
    test.field("stim", "width", 1)
    test.flush("stim")
    test.commit()
    test.cmd("wait_tick boundary 1")
    test.cmd("wait_tick slot 1")
    test.cmd("wait 1000")
    if repair_mark:
        test.mark(repair_mark)
    test.field("stim", "width", 24)
    test.flush("stim")
    test.commit()


def ramp_setup(test, ramp_frames, speech_seconds):
    # every channel due once per budget spacing fills the window, so records reach the link all frame long
    standard_setup(test, hop=8, select=8)
    test.field("stim", "period", 0)
    test.field("stim", "ramp_frames", ramp_frames)
    test.flush("stim")
    test.commit()
    test.audio(concat(silence(0.002), speech_mix(test, speech_seconds, 0.4)))
    test.wait_ms(12)


def t_stim_clear_ramp(test):
    ramp_setup(test, 8, 0.022)
    test.mark("violation")
    ramp_from_violation(test, repair_mark="repair")
    # the fourth slot after the repair carries the frame under a ceiling of 127
    test.cmd("wait_tick slot 4")
    test.cmd("wait 8000")
    test.mark("clear")
    test.write(regs.ADDR["CLEAR"], regs.CLEAR_LOCKOUT)
    test.wait_ms(3)
    test.setup["checks"] += ["chain", "no_drop", "records", "clear_ramp"]


def t_stim_clear_take(test):
    ramp_setup(test, 4, 0.026)

    # The third slot after the repair steps the ramp to a ceiling of 63, which is sampled 17 cycles after
    # the take. The wait_tick returns in the slot cycle or the one after, so the clear lands 8 or 9 cycles
    # after the take.
    test.mark("violation")
    ramp_from_violation(test)
    test.cmd("wait_tick slot 3")
    test.cmd("wait 7")
    test.mark("clear")
    test.write(regs.ADDR["CLEAR"], regs.CLEAR_LOCKOUT)

    # The second ramp is cleared in the sample cycle of its step to 63, 17 cycles after the take. The write
    # is timed from the rise of link_active in the take cycle, because wait_tick can return a cycle late,
    # and it is logged one cycle after the last wait.
    test.mark("violation_late")
    ramp_from_violation(test)
    test.cmd("wait_tick slot 2")
    test.cmd("wait 2")
    test.cmd("wait_link 1")
    test.cmd("wait 16")
    test.mark("clear_late")
    test.write(regs.ADDR["CLEAR"], regs.CLEAR_LOCKOUT)
    test.wait_ms(1)
    test.setup["checks"] += ["chain", "no_drop", "records", "record_timing", "clear_take"]


SAMPLE_CYCLES = 4000


def t_stim_clear_order(test):
    # one record per frame
    window_ticks = 125 * 8
    single_channel_setup(test, 16 * window_ticks, ramp_frames=2, hop=8, all_channel=True)
    test.audio(concat(silence(0.002), speech_mix(test, 0.03, 0.4)))
    test.wait_ms(8)

    slot_interval = 8 * SAMPLE_CYCLES
    # Each placement commits a width of 1 for one frame, whose record trips the checker, and repairs
    # it at the boundary after. The clear is written after the rise of link_active at the slot of that
    # frame and lands wait + 2 cycles after the slot.
    for name, wait in (("clear_violation", 7), ("clear_step", slot_interval - 2),
                       ("clear_lock", 2 * slot_interval - 2)):
        test.cmd("wait_tick boundary 1")
        test.mark(name)
        test.field("stim", "width", 1)
        test.write_word("stim", 0)
        test.commit()
        test.cmd("wait_tick boundary 1")
        test.cmd("wait 100")
        test.field("stim", "width", 24)
        test.write_word("stim", 0)
        test.commit()
        test.cmd("wait_link 1")
        test.cmd("wait %d" % wait)
        test.write(regs.ADDR["CLEAR"], regs.CLEAR_LOCKOUT)
    test.wait_ms(3)
    test.setup["checks"] += ["chain", "no_drop", "records", "record_timing", "clear_order"]


def t_stim_drop_late(test, frames_after=4):
    # A fixed strategy keeps every frame under the same strategy and loudness curve, also one whose
    # records are mapped after the next frame has started.
    test.field("arb", "override_enable", 1)
    test.field("arb", "override_strategy", 0)
    standard_setup(test, hop=4)
    frame_ms = 4 * SAMPLE_CYCLES / CYCLES_PER_MS
    tail_ms = (frames_after + 2) * frame_ms
    # the decimator check needs more than 200 sample periods, which a short run reaches before its drop
    lead_ms = max(4.0, 12.5 - tail_ms)
    test.audio(concat(silence(0.002), speech_mix(test, (lead_ms + tail_ms) / 1000)))
    test.wait_ms(lead_ms)

    # the last channel record comes 1,185 cycles after a frame start and the first map record 1,200, so a
    # hold of 1,192 cycles less than a frame puts the next boundary between them
    test.mark("force_drop")
    test.cmd("freeze_fft 200 %d" % (4 * SAMPLE_CYCLES - 1192))
    test.wait_ms(tail_ms)
    test.setup["checks"] += ["chain", "drops", "records", "ready", "late_begin"]
    test.setup["frames_after"] = frames_after


def telemetry_reads(test):
    for name in ("FAULT", "COMPLIANCE", "STATUS", "TELEMETRY", "IRQ_STATUS"):
        test.cmd("readlog %04x" % regs.ADDR[name])
    for e in range(test.build.electrode_count):
        test.cmd("readlog %04x" % (0x5000 + 4 * e))


def t_telemetry(test):
    open_electrode, short_electrode, silent_electrode = 5, 9, 14
    test.cmd("impedance %d 30000" % open_electrode)
    test.cmd("impedance %d 100" % short_electrode)
    test.cmd("silent %x" % (1 << silent_electrode))
    test.cmd("answer_errors 1")
    standard_setup(test, hop=8, all_channel=True)
    test.write(regs.ADDR["IRQ_ENABLE"], 0x1C)
    test.field("link", "telemetry_enable", 1)
    test.flush("link")
    test.commit()
    test.audio(concat(silence(0.002), speech_mix(test, 0.05)))
    test.wait_ms(6)
    test.mark("compliance")
    test.cmd("compliance %x" % ((1 << 3) | (1 << 17)))
    test.wait_ms(1.5)
    test.cmd("compliance 0")
    test.wait_ms(16)
    test.mark("first_round")
    telemetry_reads(test)
    test.cmd("impedance %d 5000" % open_electrode)
    test.cmd("impedance %d 5000" % short_electrode)
    test.cmd("silent 0")
    test.wait_ms(1)
    test.mark("clear")
    test.write(regs.ADDR["IRQ_STATUS"], 0x7F)
    test.write(regs.ADDR["CLEAR"], regs.CLEAR_FAULTS | regs.CLEAR_COMPLIANCE | regs.CLEAR_TELEMETRY)
    for name in ("FAULT", "COMPLIANCE", "STATUS", "TELEMETRY", "IRQ_STATUS"):
        test.cmd("readlog %04x" % regs.ADDR[name])
    test.wait_ms(20)
    test.mark("second_round")
    telemetry_reads(test)
    test.setup["open_electrode"] = open_electrode
    test.setup["short_electrode"] = short_electrode
    test.setup["silent_electrode"] = silent_electrode
    test.setup["checks"] += ["chain", "no_drop", "records", "telemetry"]


def t_dr1_in_phase(test):
    standard_setup(test, hop=4, select=12)
    # every channel due at the window start in every frame
    test.field("stim", "period", 0)
    test.flush("stim")
    test.commit()
    test.audio(concat(silence(0.002), babble(0.06, 0.35, test.rng)))
    test.wait_ms(64)
    test.setup["checks"] += ["chain", "no_drop", "records", "full_windows"]


def t_dr1_long(test):
    standard_setup(test, hop=32, all_channel=True, width=120, gap=20, min_gap=8)
    test.audio(concat(silence(0.002), speech_mix(test, 0.065, 0.4)))
    test.wait_ms(70)
    test.setup["checks"] += ["chain", "no_drop", "records"]


def t_dr2_drop(test):
    standard_setup(test, hop=16)
    test.audio(concat(silence(0.002), speech_mix(test, 0.07)))
    test.wait_ms(30)
    test.mark("force_drop")
    test.cmd("freeze_fft 100 2500")
    test.wait_ms(30)
    test.setup["checks"] += ["chain", "drops", "records", "discard", "ready"]


def t_dr3(test):
    standard_setup(test, hop=8)
    test.audio(concat(silence(0.002), speech_mix(test, 0.08)))
    test.wait_ms(18)
    test.mark("disable")
    test.field("stim", "enable", 0)
    test.flush("stim")
    test.commit()
    test.wait_ms(12)
    test.mark("enable")
    test.field("stim", "enable", 1)
    test.flush("stim")
    test.commit()
    test.wait_ms(12)
    test.mark("violation")
    # a phase width of one tick is below the checker minimum, so the first record trips the lockout
    test.field("stim", "width", 1)
    test.field("stim", "ramp_frames", 3)
    test.flush("stim")
    test.commit()
    test.wait_ms(16)
    test.mark("clear")
    test.field("stim", "width", 24)
    test.flush("stim")
    test.commit()
    test.wait_ms(2)
    test.write(regs.ADDR["CLEAR"], regs.CLEAR_LOCKOUT)
    test.wait_ms(18)
    test.setup["checks"] += ["chain", "no_drop", "lockout"]


def t_dr4(test):
    standard_setup(test, hop=4)
    test.field("ctl", "sleep_samples", 160)
    test.flush("ctl")
    test.commit()
    test.audio(concat(silence(0.002), speech_mix(test, 0.04), silence(0.025), speech_mix(test, 0.03)))
    test.wait_ms(12)
    test.mark("hop32")
    test.field("ctl", "hop", 32)
    test.flush("ctl")
    test.commit()
    test.wait_ms(10)
    test.mark("hop4")
    test.field("ctl", "hop", 4)
    test.flush("ctl")
    test.commit()
    test.wait_ms(58)
    test.setup["checks"] += ["chain", "no_drop", "refire"]


def t_dr5(test):
    standard_setup(test, hop=32, width=60)
    test.audio(speech_mix(test, 0.08, 0.4))
    test.wait_ms(36)
    test.mark("reset")
    ctl = test.blocks["ctl"]
    test.cmd("reset 2 2 %04x %08x" % (ctl.address(0), ctl.set(ctl.reset, "hop", 4)))
    test.write_word("stim", 0)
    test.commit()
    test.shadow = {name: block.reset for name, block in test.blocks.items()}
    standard_setup(test, hop=4, width=60)
    test.wait_ms(36)
    test.setup["checks"] += ["chain", "resets"]


def t_dr6(test):
    channels = test.build.channel_count
    reverse = [channels - 1 - c for c in range(channels)]
    standard_setup(test, hop=8, electrode_map=reverse, all_channel=True)
    # the answer to the open electrode arrives inside the next frame, well after the default time-out
    test.field("link", "timeout_ticks", 2000)
    test.flush("link")
    test.commit()
    test.audio(concat(silence(0.002), speech_mix(test, 0.075, 0.4)))
    test.wait_ms(22)
    test.mark("open")
    electrode = 9
    test.cmd("impedance %d 60000" % electrode)
    test.cmd("answer_into_frame 120")
    test.write(regs.ADDR["CTRL"], regs.CTRL_TELEMETRY | (electrode << 8))
    test.wait_ms(20)
    test.read(regs.ADDR["FAULT"], 1 << electrode)
    test.mark("retry")
    test.cmd("answer_into_frame 0")
    test.cmd("answer_errors 1")
    test.write(regs.ADDR["CTRL"], regs.CTRL_TELEMETRY | (4 << 8))
    test.wait_ms(14)
    test.read(regs.ADDR["FAULT"], 1 << electrode)
    test.setup["checks"] += ["chain", "no_drop", "fault_skip"]
    test.setup["open_electrode"] = electrode


def t_dr7(test):
    standard_setup(test, hop=8, width=24)
    test.field("ctl", "sleep_samples", 160)
    test.flush("ctl")
    test.commit()
    test.audio(concat(silence(0.002), speech_mix(test, 0.035), silence(0.025), speech_mix(test, 0.03)))
    test.wait_ms(18)
    test.mark("width_speech")
    test.cmd("widths 24 40 32")
    test.field("stim", "width", 40)
    test.flush("stim")
    test.commit()
    test.wait_ms(28)
    test.mark("width_sleep")
    test.field("stim", "width", 32)
    test.flush("stim")
    test.commit()
    test.wait_ms(44)
    test.setup["checks"] += ["chain", "no_drop", "no_violation"]


def t_dr8(test):
    standard_setup(test, hop=8)
    test.audio(concat(silence(0.002), speech_mix(test, 0.015), silence(0.113)))
    test.wait_ms(130)
    test.setup["checks"] += ["chain", "sleep"]


def t_activity(test, window_ms=80):
    standard_setup(test, hop=16, select=8)
    # 900 pulses per second under every strategy, in sixteenths of a 0.5 us tick
    period = round(16 * 2_000_000 / 900)
    test.field("stim", "period", period_words(period))
    test.flush("stim")
    test.commit()
    test.audio(concat(silence(0.002), speech_mix(test, (window_ms + 15) / 1000, 0.3)))
    test.wait_ms(10)
    test.mark("activity_start")
    test.wait_ms(window_ms)
    test.mark("activity_end")
    test.setup["checks"] += ["chain", "activity"]



def t_activity_row_write(test, channel=5, writes=2):
    standard_setup(test, hop=16, select=8)
    test.audio(concat(silence(0.002), speech_mix(test, 0.012, 0.3)))
    test.wait_ms(6)
    test.mark("gates_start")
    # the channel keeps its electrode, and no commit follows, so the stimulation is unchanged
    for _ in range(writes):
        test.wait_ms(0.5)
        test.write(0x3000 + 4 * (0x140 + channel), test.setup["map"]["electrode"][channel])
    test.wait_ms(1)
    test.mark("gates_end")
    test.setup["checks"] += ["gate_writes"]


def chain_tree(depth, strategy_count):
    """Branches on every level down to depth, both children of a branch on the next level."""
    nodes = {}
    for level in range(depth):
        for node in ((0,) if level == 0 else (2 * level - 1, 2 * level)):
            nodes[node] = model.make_internal(level, 0, 2 * level + 1)
    leaf = model.make_leaf(1, [7] + [0] * (strategy_count - 1))
    nodes[2 * depth - 1] = leaf
    nodes[2 * depth] = leaf
    return nodes


def write_trees(test, image, trees):
    for tree, nodes in enumerate(trees):
        for node, word in sorted(nodes.items()):
            test.write(0x8000 + 0x800 * tree + 0x400 * image + 4 * node, word)


def irq_reads(test):
    for name in ("STATUS", "IRQ_STATUS"):
        test.cmd("readlog %04x" % regs.ADDR[name])


def irq_steps(test, bit, clear, raise_source, repair_source):
    """The source raised while masked, enabled, cleared in IRQ_STATUS and then in its unit."""
    irq_reads(test)
    raise_source()
    test.mark("raised")
    irq_reads(test)
    test.mark("enabled")
    test.write(regs.ADDR["IRQ_ENABLE"], 1 << bit)
    test.write(regs.ADDR["IRQ_STATUS"], 1 << bit)
    irq_reads(test)
    test.wait_ms(0.6)
    irq_reads(test)
    repair_source()
    test.mark("repaired")
    test.write(regs.ADDR["IRQ_STATUS"], 1 << bit)
    irq_reads(test)
    test.mark("unit_clear")
    test.write(regs.ADDR["CLEAR"], clear)
    irq_reads(test)
    test.wait_ms(1)
    irq_reads(test)


def t_irq_image_error(test):
    build = test.build
    standard_setup(test, hop=4)
    test.write(regs.ADDR["IRQ_ENABLE"], 0x7F & ~1)
    test.audio(concat(silence(0.001), speech_mix(test, 0.011)))
    # image 1 becomes active at the first boundary
    test.wait_ms(1)
    leaf = {0: model.make_leaf(2, [1] * build.strategy_count)}
    others = [leaf] * (build.tree_count - 2)
    # tree 0 ends on a leaf as its 16th node, tree 1 reads a branch as its 16th node
    write_trees(test, 0, [chain_tree(15, build.strategy_count), chain_tree(16, build.strategy_count)] + others)

    def raise_source():
        test.swap()
        test.wait_ms(2.5)

    def repair_source():
        write_trees(test, 1, [chain_tree(15, build.strategy_count), leaf] + others)
        test.swap()
        test.wait_ms(1)

    irq_steps(test, 0, regs.CLEAR_IMAGE_ERROR, raise_source, repair_source)
    test.setup["irq_source"] = "image_error"
    test.setup["checks"] += ["no_drop", "telemetry_model", "irq"]


def t_irq_overflow(test):
    standard_setup(test, hop=4, agc=False)
    test.write(regs.ADDR["IRQ_ENABLE"], 0x7F & ~(1 << 6))
    # with only stage 0 unscaled a real frame cannot saturate
    test.field("fft", "scale", 0x7E)
    test.flush("fft")
    test.commit()
    test.audio(concat(silence(0.001), tone(0.011, 1000.0, 0.5)))
    test.wait_ms(2.5)

    def raise_source():
        test.field("fft", "scale", 0)
        test.flush("fft")
        test.commit()
        test.wait_ms(2)

    def repair_source():
        test.field("fft", "scale", 0x7F)
        test.flush("fft")
        test.commit()
        test.wait_ms(1)

    irq_steps(test, 6, regs.CLEAR_OVERFLOW, raise_source, repair_source)
    test.setup["irq_source"] = "overflow"
    test.setup["checks"] += ["no_drop", "telemetry_model", "irq"]


# acoustic output

ACO_WORD_SCALE = 16
ACO_CIC_GAIN = 6400 / 8192
ACO_STABLE = 24576
ACO_UNITY = 4096


def aco_crossover(frequency):
    """Linkwitz-Riley low-pass as two equal Butterworth sections, each scaled to unit gain at DC, in Q2.16."""
    b, a = signal.butter(2, frequency / (RATE / 2), "low")
    b = b * a.sum() / b.sum()
    words = [int(round(v * 65536)) for v in (b[0], b[1], b[2], a[1], a[2])]
    return [words, list(words)]


ACO_THROUGH = [[65536, 0, 0, 0, 0], [65536, 0, 0, 0, 0]]


def aco_response(sections, frequency):
    total = 1.0
    for b0, b1, b2, a1, a2 in sections:
        _, h = signal.freqz([b0 / 65536, b1 / 65536, b2 / 65536], [1.0, a1 / 65536, a2 / 65536],
                            worN=[frequency], fs=RATE)
        total *= abs(h[0])
    return total


def aco_table(shape):
    """Gain table by entry index i. Entry i sits at a delayed sample of about 2^(i/2), 3 dB per entry."""
    def level(i):
        return 3.0103 * i - 90.3
    gains = []
    for i in range(32):
        if shape == "linear":
            db = 0.0
        elif shape == "compressive":
            # 2:1 above -45 dB with 12 dB of make-up gain
            db = 12.0 - max(level(i) + 45.0, 0.0) / 2
        elif shape == "limiting":
            # flat up to -15 dB, then the output held at -15 dB
            db = -max(level(i) + 15.0, 0.0)
        elif shape == "expansion":
            # 1:3 below -60 dB
            db = -2 * max(-60.0 - level(i), 0.0)
        else:
            raise ValueError(shape)
        gains.append(min(int(round(ACO_UNITY * 10 ** (db / 20))), 0xFFFF))
    return gains


def aco_block(test):
    if "aco" not in test.blocks:
        test.blocks["aco"] = regs.RegBlock("aco", test.build_name)
        test.shadow["aco"] = test.blocks["aco"].reset
    return test.blocks["aco"]


def aco_fields(test, **fields):
    aco_block(test)
    for name, value in fields.items():
        test.field("aco", name, value)


def aco_sections(test, sections):
    for index, section in enumerate(sections):
        base = regs.REG_BLOCK_BASE + regs.REG_BLOCK_STRIDE * regs.LATER_BLOCKS["aco_section%d" % (index + 1)]
        for k, value in enumerate(section):
            test.write(base + 4 * k, value & 0x3FFFF)
    test.setup.setdefault("aco_sections", []).append(sections)


def aco_gains(test, gains):
    for k, gain in enumerate(gains):
        test.write(regs.ACO_TABLE + 4 * k, gain)


def aco_setup(test, sections=None, table="linear", **fields):
    """Sections, table and ACO block written and committed."""
    if sections is not None:
        aco_sections(test, sections)
    if table is not None:
        aco_gains(test, aco_table(table) if isinstance(table, str) else table)
    aco_fields(test, **fields)
    test.flush("aco")
    test.commit()


def aco_tdm_input(test):
    """Both microphones trimmed to zero and the accessory slot 0 mixed at unity, so x = 16 w exactly."""
    test.field("pdm", "mic0_gain", 0)
    test.field("pdm", "mic1_gain", 0)
    test.field("pdm", "accessory_enable", 1)
    test.field("pdm", "accessory_gain", 0x4000)
    test.field("pdm", "tdm_slot", 0)
    test.flush("pdm")
    test.commit()


def aco_tdm_audio(test, words):
    words = np.clip(np.round(words), -32768, 32767).astype(int)
    test.audio(np.zeros(len(words)), np.stack([words, np.zeros(len(words), dtype=int)], axis=1))


def aco_read_status(test):
    """ACO_STATUS and IRQ_STATUS in the middle of a sample period, clear of every event of the schedule."""
    test.cmd("wait_tick sample 1")
    test.cmd("wait 2000")
    test.cmd("readlog %04x" % regs.ADDR["ACO_STATUS"])
    test.cmd("readlog %04x" % regs.ADDR["IRQ_STATUS"])


def aco_checks(test, *names, **facts):
    aco = test.setup.setdefault("aco", {"checks": []})
    aco["checks"] += list(names)
    aco.update(facts)
    if "aco" not in test.setup["checks"]:
        test.setup["checks"].append("aco")


def beam_adaptive(test):
    test.field("fe", "beam_mode", sum(2 << (2 * s) for s in range(8)))
    test.flush("fe")
    test.commit()


def t_aco_response(test):
    standard_setup(test, hop=16)
    beam_adaptive(test)
    sections = aco_crossover(1000.0)
    aco_setup(test, sections, "linear", enable=1, fade_shift=4)

    # tone segments in PDM full scale, the second microphone three samples late so the beamformer adapts
    segments = []
    levels = {"high": 0.7, "middle": 0.7 * 10 ** (-27 / 20), "low": 0.7 * 10 ** (-48 / 20)}
    plan = [("high", f) for f in (125.0, 250.0, 500.0, 800.0, 1000.0, 1250.0, 2000.0)]
    plan += [("middle", 250.0), ("middle", 1000.0), ("low", 125.0), ("low", 1000.0)]
    parts = [silence(0.001)]
    start = 0.001
    for name, frequency in plan:
        seconds = max(0.003, 1.0 / frequency + 0.001)
        parts.append(tone(seconds, frequency, levels[name], phase=len(segments)))
        segments.append({"start_ms": 1000 * start, "ms": 1000 * seconds, "frequency": frequency, "level": name,
                         "amplitude": levels[name]})
        start += seconds
    parts.append(silence(0.001))
    mic = concat(*parts)
    test.audio(mic, second_mic=np.roll(mic, 3))
    test.wait_ms(len(mic) / 16.0 + 1)
    aco_checks(test, "exact", "input", "response", segments=segments, crossover_hz=1000.0, settle_ms=1.0)
    test.setup["checks"] += ["chain"]


def aco_tone_word(sections, frequency, x_m, gain=ACO_UNITY):
    return x_m / ACO_CIC_GAIN / aco_response(sections, frequency) / (gain / ACO_UNITY)


def t_aco_tone(test):
    standard_setup(test, hop=16)
    aco_tdm_input(test)
    sections = aco_crossover(1000.0)
    aco_setup(test, sections, "linear", enable=1, fade_shift=4)
    seconds = 0.041
    word = aco_tone_word(sections, 500.0, ACO_STABLE / 2)
    aco_tdm_audio(test, tone(seconds, 500.0, word))
    test.wait_ms(30)

    # a table of half gain, then new coefficients, each faded out and in under the tone
    test.mark("aco_swap")
    aco_setup(test, None, [ACO_UNITY // 2] * 32)
    test.wait_ms(5)
    test.mark("aco_coefficients")
    aco_setup(test, aco_crossover(800.0), None)
    test.wait_ms(seconds * 1000 - 35 + 1)
    aco_checks(test, "exact", "input", "sinad", "fades", sinad_ms=(6.0, 30.0), sinad_hz=500.0, tone_x_m=ACO_STABLE / 2)
    test.setup["checks"] += ["chain"]


def t_aco_tables(test):
    standard_setup(test, hop=16)
    sections = aco_crossover(1000.0)
    aco_setup(test, sections, "linear", enable=1, fade_shift=3, attack_shift=2, release_shift=6)
    rng = test.rng
    linear = speech_noise(0.009, 0.5, rng)
    compressive = babble(0.009, 0.5, rng)
    limited = speech_noise(0.004, 0.6, rng)
    clipped_tone = clipped(0.008, 300.0, 2.0, 0.75)
    mic = concat(silence(0.001), linear, compressive, limited, clipped_tone, silence(0.001))
    accessory = np.zeros((len(mic), 2), dtype=int)
    start = 16 * 23
    accessory[start:start + 16 * 8, 0] = np.round(16000 * np.sign(np.sin(2 * np.pi * 300.0 * np.arange(16 * 8) / RATE)))
    test.field("pdm", "accessory_enable", 1)
    test.flush("pdm")
    test.commit()
    test.audio(mic, accessory)
    test.wait_ms(7)
    aco_read_status(test)

    test.wait_ms(1.5)
    test.mark("aco_compressive")
    aco_setup(test, None, "compressive")
    test.wait_ms(7)
    aco_read_status(test)

    # the first section doubles the clipped input, so it saturates, and the ceiling clips the limited output
    test.wait_ms(1.5)
    test.mark("aco_limiting")
    aco_setup(test, [[130000, 0, 0, 0, 0], sections[1]], "limiting", ceiling=4000)
    test.wait_ms(11)
    aco_read_status(test)
    test.mark("aco_clear")
    test.write(regs.ADDR["CLEAR"], regs.CLEAR_ACOUSTIC)
    aco_read_status(test)
    test.wait_ms(1)
    aco_checks(test, "exact", "input", "fades", "status", "overflow", "clips")
    test.setup["checks"] += ["chain"]


def t_aco_delay(test):
    standard_setup(test, hop=16)
    aco_tdm_input(test)
    aco_setup(test, ACO_THROUGH, "linear", enable=1, fade_shift=2, delay=0)

    # Each onset is a burst after silence, whose first word is large enough to move x_m at the fourth
    # tick of its take. The delays change during tone bursts.
    n = int(0.029 * RATE)
    words = np.zeros(n)
    burst = np.array([-20000, 12000, 9000, -15000, 6000, 3000, -2000, 1000])
    for at in (32, 104, 176):
        words[at:at + len(burst)] = burst
    for first, last in ((44, 84), (116, 156)):
        words[first:last] = tone((last - first) / RATE, 700.0, 9000)
    aco_tdm_audio(test, words)
    test.wait_ms(4)
    test.mark("aco_delay_1")
    aco_setup(test, None, None, delay=1)
    test.wait_ms(4)
    test.mark("aco_delay_255")
    aco_setup(test, None, None, delay=255)
    test.wait_ms(n / 16.0 - 8 + 1)
    aco_checks(test, "exact", "input", "delay", "fades", delays=[0, 1, 255])
    test.setup["checks"] += ["chain"]


def t_aco_enable(test):
    standard_setup(test, hop=16)
    aco_setup(test, aco_crossover(1000.0), "compressive", enable=1, fade_shift=3, delay=255)
    test.audio(concat(silence(0.001), speech_mix(test, 0.042, 0.4)))
    test.wait_ms(20)
    test.mark("aco_disable")
    aco_setup(test, None, None, enable=0)
    test.wait_ms(3)
    test.mark("aco_enable")
    aco_setup(test, None, None, enable=1, delay=200)
    test.wait_ms(17)
    aco_checks(test, "exact", "input", "fades", "fill_silent", delays=[255, 200])
    test.setup["checks"] += ["chain"]


def t_aco_reset(test):
    standard_setup(test, hop=16)
    aco_setup(test, aco_crossover(1000.0), [3277] * 32, enable=1, fade_shift=3, delay=200)
    test.audio(concat(silence(0.001), speech_mix(test, 0.043, 0.4)))
    test.wait_ms(16)

    # the block word is written in the first cycle after the release, and the unit stays off until enabled
    test.mark("aco_reset")
    block = aco_block(test)
    word = block.word(block.set(block.set(block.reset, "delay", 255), "fade_shift", 3), 0)
    test.cmd("reset 3 2 %04x %08x" % (block.address(0), word))
    test.read(block.address(0), word)
    test.read(regs.ACO_TABLE, ACO_UNITY)
    test.read(regs.ADDR["ACO_STATUS"], 0)
    test.shadow = {name: block.reset for name, block in test.blocks.items()}
    standard_setup(test, hop=16)
    aco_fields(test, delay=255, fade_shift=3)
    test.flush("aco")
    test.commit()
    test.wait_ms(3)
    test.mark("aco_enable")
    aco_setup(test, aco_crossover(1000.0), None, enable=1)
    test.wait_ms(22)
    aco_checks(test, "exact", "input", "fades", "fill_silent", "reset", delays=[200, 255])
    test.setup["checks"] += ["chain"]


def t_aco_sleep(test):
    standard_setup(test, hop=8, agc=False)
    aco_setup(test, aco_crossover(1000.0), "expansion", enable=1, release_shift=6)
    # quiet noise keeps the detector below the expansion knee without reaching the wake threshold
    quiet = 5e-5 * test.rng.standard_normal(int(0.108 * RATE))
    test.audio(concat(silence(0.002), speech_mix(test, 0.015), quiet, speech_mix(test, 0.004)))
    test.wait_ms(131)
    aco_checks(test, "exact", "input", "sleep_wake", "expansion", quiet_ms=(50.0, 123.0))
    test.setup["checks"] += ["chain"]


def t_aco_activity(test, window_ms=40):
    standard_setup(test, hop=16, select=8)
    period = round(16 * 2_000_000 / 900)
    test.field("stim", "period", period_words(period))
    test.flush("stim")
    test.commit()
    aco_setup(test, aco_crossover(1000.0), "compressive", enable=1)
    test.audio(concat(silence(0.002), speech_mix(test, (window_ms + 15) / 1000, 0.3)))
    test.wait_ms(10)
    test.mark("activity_start")
    test.wait_ms(window_ms)
    test.mark("activity_end")
    aco_checks(test, "exact", "input", "running")
    test.setup["checks"] += ["chain", "activity"]


def t_aco_small(test):
    standard_setup(test, hop=8)
    block = aco_block(test)
    aco_fields(test, enable=1, delay=17, ceiling=1234)
    test.flush("aco")
    sections = aco_crossover(1000.0)
    aco_sections(test, sections)
    test.commit()
    for k in range(block.words):
        test.read(block.address(k), block.word(test.shadow["aco"], k))
    for index, section in enumerate(sections):
        base = regs.REG_BLOCK_BASE + regs.REG_BLOCK_STRIDE * regs.LATER_BLOCKS["aco_section%d" % (index + 1)]
        for k, value in enumerate(section):
            test.read(base + 4 * k, value & 0x3FFFF)
    test.mark("aco_table")
    for k in (0, 1, 31, 32):
        test.write(regs.ACO_TABLE + 4 * k, 0x800, error=1)
        test.read(regs.ACO_TABLE + 4 * k, 0, error=1)
    test.read(regs.ADDR["ACO_STATUS"], 0)
    test.audio(concat(silence(0.002), speech_mix(test, 0.014, 0.4)))
    test.wait_ms(15)
    test.read(regs.ADDR["ACO_STATUS"], 0)
    aco_checks(test, "pins_low")
    test.setup["checks"] += ["chain", "aco_region"]


TESTS = {
    "e2e-hop4": (lambda t: t_e2e(t, 4, seconds=0.05), 11),
    "e2e-hop16": (lambda t: t_e2e(t, 16), 12),
    "e2e-hop32": (lambda t: t_e2e(t, 32, seconds=0.065), 13),
    "e2e-all-channel": (lambda t: t_e2e(t, 16, all_channel=True), 14),
    "e2e-small": (lambda t: t_e2e(t, 8), 15),
    "latency": (t_latency, 16),
    "latency-all-channel": (t_latency_all_channel, 37),
    "accuracy": (t_accuracy, 17),
    "reset": (t_reset, 18),
    "reset-small": (t_reset, 19),
    "reset-holdoff": (t_reset_holdoff, 60),
    "dr1-in-phase-hop4": (t_dr1_in_phase, 21),
    "dr1-long-phase-hop32": (t_dr1_long, 22),
    "dr2-drop": (t_dr2_drop, 23),
    "dr3-stim-disable": (t_dr3, 24),
    "dr4-hop-change": (t_dr4, 25),
    "dr5-reset-hop4": (t_dr5, 26),
    "dr6-reversed-map": (t_dr6, 27),
    "dr7-width-commit": (t_dr7, 28),
    "dr8-sleep": (t_dr8, 29),
    "activity": (t_activity, 30),
    "activity-full": (lambda t: t_activity(t, window_ms=500), 34),
    "activity-row-write": (t_activity_row_write, 49),
    "small-hop32": (t_small_hop32, 31),
    "zc": (t_zc, 32),
    "stim-backlog": (t_stim_backlog, 38),
    "stim-worst-frame": (t_stim_worst_frame, 39),
    "stim-worst-frame-small": (t_stim_worst_frame, 45),
    "stim-kept-interval": (t_stim_kept_interval, 46),
    "stim-kept-interval-small": (t_stim_kept_interval_small, 47),
    "stim-hop-change": (t_stim_hop_change, 40),
    "stim-clear-ramp": (t_stim_clear_ramp, 44),
    "stim-clear-take": (t_stim_clear_take, 48),
    "stim-clear-order": (t_stim_clear_order, 60),
    "stim-drop-late": (t_stim_drop_late, 61),
    "stim-drop-reuse": (lambda t: t_stim_drop_late(t, frames_after=257), 61),
    "telemetry": (t_telemetry, 33),
    "irq-image-error": (t_irq_image_error, 35),
    "irq-fft-overflow": (t_irq_overflow, 36),
    "aco-response": (t_aco_response, 50),
    "aco-tone": (t_aco_tone, 51),
    "aco-tables": (t_aco_tables, 52),
    "aco-delay": (t_aco_delay, 53),
    "aco-enable": (t_aco_enable, 54),
    "aco-reset": (t_aco_reset, 55),
    "aco-sleep": (t_aco_sleep, 56),
    "aco-activity": (t_aco_activity, 57),
    "activity-full-aco": (lambda t: t_aco_activity(t, window_ms=500), 59),
    "aco-small": (t_aco_small, 58),
}


def find_test(name):
    if name in TESTS:
        return TESTS[name]
    # corner-case and random-configuration tests live in their own files
    for module_name in ("gen_corner", "gen_random"):
        module = importlib.import_module(module_name)
        if name in module.TESTS:
            return module.TESTS[name]
    raise KeyError(f"unknown test {name}")


def main():
    name, build, out_dir = sys.argv[1:4]
    body, seed = find_test(name)
    os.makedirs(out_dir, exist_ok=True)
    test = Test(name, build, out_dir, seed)
    body(test)
    test.save()


if __name__ == "__main__":
    main()
