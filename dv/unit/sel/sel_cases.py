#!/usr/bin/env python3

import argparse
import math

import numpy as np

ZC_CHANNELS = 4
ZC_TERMS = 5
SELECT_MIN = 4
SELECT_MAX = 12
TICKS_PER_SAMPLE = 125
HOP_MAX = 32
SAMPLE_MAX = (1 << 19) - 1
SAMPLE_MIN = -(1 << 19)
FS = 16000.0


def clamp(value, low, high):
    return max(low, min(high, value))


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class SelModel:
    def __init__(self, channels):
        self.channels = channels
        self.pending = [[0] * ZC_TERMS for _ in range(ZC_CHANNELS)]
        self.active = [[0] * ZC_TERMS for _ in range(ZC_CHANNELS)]
        self.zc_enable = 0
        self.asleep = True
        self.hop = HOP_MAX
        self.next_hop = HOP_MAX
        self.clear_state()
        self.hop_full = False
        self.index = 0
        self.found = [None] * ZC_CHANNELS
        self.snapshot = [None] * ZC_CHANNELS

    def reset(self):
        kept = self.asleep, self.zc_enable, self.hop, self.next_hop
        self.__init__(self.channels)
        self.asleep, self.zc_enable, self.hop, self.next_hop = kept

    def clear_state(self):
        self.x = [0, 0]
        self.y = [[0, 0] for _ in range(ZC_CHANNELS)]

    # table access
    def write(self, addr, data):
        channel, term = addr >> 3, addr & 7
        if addr >> 5 or term >= ZC_TERMS:
            return True
        self.pending[channel][term] = to_signed(data, 18)
        return False

    def read(self, addr):
        channel, term = addr >> 3, addr & 7
        if addr >> 5 or term >= ZC_TERMS:
            return 0, True
        return self.pending[channel][term] & 0xFFFFFFFF, False

    # timebase events
    def tick(self, boundary, commit, wake):
        if wake:
            self.asleep = False
        if boundary and not self.asleep:
            for k in range(ZC_CHANNELS):
                self.snapshot[k] = self.found[k] if self.hop_full else None
            self.found = [None] * ZC_CHANNELS
            self.index = 0
            self.hop_full = not (commit or wake)
        if commit:
            self.active = [row[:] for row in self.pending]
            self.hop = self.next_hop
        if commit or wake:
            self.clear_state()
            self.hop_full = False

    def sample(self, value):
        if self.asleep or self.zc_enable == 0:
            return
        for k in range(ZC_CHANNELS):
            if not (self.zc_enable >> k) & 1:
                continue
            b0, b1, b2, a1, a2 = self.active[k]
            y1, y2 = self.y[k]
            acc = b0 * value + b1 * self.x[0] + b2 * self.x[1] - a1 * y1 - a2 * y2
            y = clamp((acc + (1 << 15)) >> 16, SAMPLE_MIN, SAMPLE_MAX)
            # a lengthened interval keeps only the crossings inside the frame period
            stamp = TICKS_PER_SAMPLE * self.index
            if y1 < 0 <= y and self.found[k] is None and stamp < TICKS_PER_SAMPLE * self.hop:
                self.found[k] = stamp
            self.y[k] = [y, y1]
        self.x = [value, self.x[0]]
        self.index += 1

    # selection of one frame
    def frame(self, records, mask, all_channel, select_count, active):
        candidates = [(level, channel) for channel, level in records
                      if not (mask >> channel) & 1]
        if all_channel:
            chosen = candidates
        else:
            n = clamp(select_count[active], SELECT_MIN, SELECT_MAX)
            chosen = sorted(candidates, key=lambda item: (-item[0], item[1]))[:n]
        chosen = sorted(chosen, key=lambda item: item[1])
        out = []
        for position, (level, channel) in enumerate(chosen):
            zc = self.snapshot[channel] if channel < ZC_CHANNELS else None
            out.append((1, channel, level, int(zc is not None), zc or 0,
                        int(position == len(chosen) - 1)))
        if not out:
            out.append((0, 0, 0, 0, 0, 1))
        return out


def bandpass(f0, q):
    w0 = 2 * math.pi * f0 / FS
    alpha = math.sin(w0) / (2 * q)
    a0 = 1 + alpha
    coef = [alpha / a0, 0.0, -alpha / a0, -2 * math.cos(w0) / a0, (1 - alpha) / a0]
    return [clamp(int(round(c * 65536)), -(1 << 17), (1 << 17) - 1) for c in coef]


class Writer:
    def __init__(self, path):
        self.lines = []
        self.path = path
        self.frames = 0

    def add(self, *fields):
        self.lines.append(" ".join(str(f) for f in fields))

    def save(self):
        self.add("end")
        with open(self.path, "w", encoding="ascii") as handle:
            handle.write("\n".join(self.lines) + "\n")


def cfg_words(select_count, all_channel, zc_enable):
    word0 = 0
    for s, n in enumerate(select_count):
        word0 |= (n & 0xF) << (4 * s)
    word1 = (all_channel & 1) | ((zc_enable & 0xF) << 8)
    return word0, word1


def emit_frame(out, model, rng, records, mask, all_channel, select_count, active,
               shuffle=False):
    order = list(range(len(records)))
    if shuffle:
        rng.shuffle(order)
    expected = model.frame(records, mask, all_channel, select_count, active)
    gap = int(rng.choice([0, 30, 70]))
    ready = int(rng.choice([100, 60, 25]))
    out.add("mask", f"{mask:x}")
    out.add("frame", len(records) + 1, len(expected), gap, ready)
    for index in order:
        channel, level = records[index]
        out.add("in", channel, level, 0, 0, int(rng.integers(0, 4096)))
    out.add("in", 0, int(rng.integers(0, 4096)), 1, 1, 0)
    for record in expected:
        out.add("out", *record)
    out.frames += 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--channels", type=int, default=22)
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    model = SelModel(args.channels)
    out = Writer(args.out)
    channels = args.channels

    # wake up and check the reset state of the table
    out.add("asleep", 0)
    out.add("tick", 0, 0, 1)
    model.tick(False, False, True)
    for addr in [0, 4, 9, 28, 5, 7, 32, 4095]:
        data, error = model.read(addr)
        out.add("read", addr, f"{data:x}", int(error))

    # selection: random levels, ties, masks, n and modes
    select_count = [8] * 8
    all_channel = 0
    for frame in range(80):
        if frame % 5 == 0:
            select_count = [int(v) for v in rng.integers(0, 16, 8)]
            all_channel = int(rng.random() < 0.25)
            w0, w1 = cfg_words(select_count, all_channel, 0)
            out.add("cfg", f"{w0:x}", f"{w1:x}")
        active = int(rng.integers(0, 8))
        out.add("strategy", active, int(rng.integers(0, 8)), 0, 0)
        if frame % 7 == 3:
            levels = rng.integers(1500, 1504, channels)
        elif frame % 7 == 5:
            levels = np.full(channels, 2000)
        else:
            levels = rng.integers(0, 4096, channels)
        roll = rng.random()
        if roll < 0.08:
            mask = (1 << channels) - 1
        elif roll < 0.16:
            mask = 0
        else:
            mask = int(sum(1 << c for c in range(channels) if rng.random() < 0.3))
        records = [(c, int(levels[c])) for c in range(channels)]
        emit_frame(out, model, rng, records, mask, all_channel, select_count, active,
                   shuffle=frame % 4 == 1)

    # zero-crossing filters on a two-tone signal
    centres = [250.0, 400.0, 630.0, 1000.0]
    for k, centre in enumerate(centres):
        for term, value in enumerate(bandpass(centre, 1.5)):
            addr = 8 * k + term
            junk = int(rng.integers(0, 1 << 14)) << 18
            word = (value & 0x3FFFF) | junk
            model.write(addr, word)
            out.add("write", addr, f"{word:x}", 0)
    for addr in range(0, 32):
        data, error = model.read(addr)
        out.add("read", addr, f"{data:x}", int(error))
    out.add("write", 5, "1234", 1)
    out.add("write", 40, "1234", 1)
    zc_enable = 0b1011
    model.zc_enable = zc_enable
    select_count = [12] * 8
    w0, w1 = cfg_words(select_count, 1, zc_enable)
    out.add("cfg", f"{w0:x}", f"{w1:x}")
    out.add("tick", 1, 1, 0)
    model.tick(True, True, False)

    time = 0
    amplitude = [0.35, 0.3]
    tones = [260.0, 980.0]
    for hop_number in range(76):
        hop = int(rng.integers(4, 33))
        if hop_number == 25:
            out.add("asleep", 1)
            model.asleep = True
        for position in range(hop):
            t = time / FS
            value = sum(a * math.sin(2 * math.pi * f * t) for a, f in zip(amplitude, tones))
            value = int(round(value * (1 << 19) + rng.normal(0, 300)))
            value = clamp(value, SAMPLE_MIN, SAMPLE_MAX)
            # silence lets the filters settle on exact zeros before the tone returns
            if 57 <= hop_number < 66:
                value = 0
            out.add("sample", value)
            model.sample(value)
            time += 1
            if hop_number == 26 and position == 3:
                out.add("asleep", 0)
                out.add("tick", 0, 0, 1)
                model.tick(False, False, True)
        commit = hop_number in (25, 40, 55)
        if hop_number == 25:
            # written and committed while asleep, in force after the wake
            for term, value in enumerate(bandpass(300.0, 1.2)):
                model.write(term, value & 0x3FFFF)
                out.add("write", term, f"{value & 0x3FFFF:x}", 0)
        if hop_number == 40:
            for term, value in enumerate(bandpass(500.0, 2.0)):
                model.write(8 + term, value & 0x3FFFF)
                out.add("write", 8 + term, f"{value & 0x3FFFF:x}", 0)
        out.add("tick", 1, int(commit), 0)
        model.tick(True, commit, False)
        if model.asleep:
            continue
        levels = rng.integers(1000, 3000, channels)
        records = [(c, int(levels[c])) for c in range(channels)]
        emit_frame(out, model, rng, records, 0, 1, select_count, 0)

    # filter 3 as a plain copy of the input pins down the crossing rule at zero
    for term, value in enumerate([1 << 16, 0, 0, 0, 0]):
        model.write(24 + term, value)
        out.add("write", 24 + term, f"{value:x}", 0)
    out.add("tick", 1, 1, 0)
    model.tick(True, True, False)
    patterns = [[0] * 8, [0, 0, 6, 9, -3, -3, 0, 5], [-1, 2, 0, -4, 0, 1, 0, 0],
                [0, 3, -2, 0, 0, 7, 0, -1], [0, 0, 0, 0, -6, 1, 1, 1]]
    for pattern in patterns:
        for value in pattern:
            out.add("sample", value)
            model.sample(value)
        out.add("tick", 1, 0, 0)
        model.tick(True, False, False)
        levels = rng.integers(1000, 3000, channels)
        records = [(c, int(levels[c])) for c in range(channels)]
        emit_frame(out, model, rng, records, 0, 1, select_count, 0)

    # b0 of filter 0 written in the commit cycle waits for the next commit
    for term in range(ZC_TERMS):
        model.write(term, 0)
        out.add("write", term, "0", 0)
    out.add("tick", 1, 1, 0)
    model.tick(True, True, False)
    for second in (False, True):
        if second:
            out.add("tick", 1, 1, 0)
            model.tick(True, True, False)
        else:
            out.add("write_commit", 0, f"{1 << 16:x}", 0)
            model.tick(True, True, False)
            model.write(0, 1 << 16)
        for value in [0] * 4:
            out.add("sample", value)
            model.sample(value)
        out.add("tick", 1, 0, 0)
        model.tick(True, False, False)
        for value in [-3, 5, -2, 4, 0, 0]:
            out.add("sample", value)
            model.sample(value)
        out.add("tick", 1, 0, 0)
        model.tick(True, False, False)
        levels = rng.integers(1000, 3000, channels)
        records = [(c, int(levels[c])) for c in range(channels)]
        emit_frame(out, model, rng, records, 0, 1, select_count, 0)

    # reset in the middle of a frame, a table read in the first cycle after it
    levels = rng.integers(0, 4096, channels)
    out.add("reset", channels + 1, 9)
    for c in range(channels):
        out.add("in", c, int(levels[c]), 0, 0, 0)
    out.add("in", 0, 0, 1, 1, 0)
    model.reset()
    for addr in [0, 8, 28]:
        data, error = model.read(addr)
        out.add("read", addr, f"{data:x}", int(error))
    for _ in range(3):
        levels = rng.integers(1000, 3000, channels)
        records = [(c, int(levels[c])) for c in range(channels)]
        emit_frame(out, model, rng, records, 0, 1, select_count, 0)
    for _ in range(8):
        out.add("sample", int(rng.integers(-1000, 1000)))
    out.add("tick", 1, 0, 0)
    model.tick(True, False, False)
    emit_frame(out, model, rng, records, 0, 1, select_count, 0)

    # filters 0 and 1 as the input and its negation, filter 3 as the input one sample late
    copies = {0: [1 << 16, 0, 0, 0, 0], 1: [-(1 << 16), 0, 0, 0, 0], 3: [0, 1 << 16, 0, 0, 0]}
    for k, terms in copies.items():
        for term, value in enumerate(terms):
            model.write(8 * k + term, value & 0x3FFFF)
            out.add("write", 8 * k + term, f"{value & 0x3FFFF:x}", 0)

    def interval(values, commit=False, hop=None):
        if hop is not None:
            out.add("hop", hop)
            model.next_hop = hop
        for value in values:
            out.add("sample", value)
            model.sample(value)
        out.add("tick", 1, int(commit), 0)
        model.tick(True, commit, False)
        levels = rng.integers(1000, 3000, channels)
        records = [(c, int(levels[c])) for c in range(channels)]
        emit_frame(out, model, rng, records, 0, 1, select_count, 0)
        return [model.snapshot[k] for k in (0, 1, 3)]

    def expect(seen, wanted, what):
        if seen != wanted:
            raise SystemExit(f"case not reached: {what} gives crossings {seen}, not {wanted}")

    # hop 8, then coarse steps of 4 samples
    interval([], commit=True, hop=8)
    interval([-5] * 8)
    interval([-5] * 8)
    expect(interval([-5] * 9 + [6, -3, -2]), [None] * 3, "every crossing past the hop")
    expect(interval([-3] * 7 + [5] * 5), [875, None, None], "crossings at 875 and 1000 ticks")

    # hop 32, then coarse steps of 31 samples, whose stamps past 4,095 would wrap below 4,000
    interval([-3] * 8, commit=True, hop=32)
    interval([-3] * 32)
    interval([-3] * 32)
    long_step = [-3] * 40 + [6] * 2 + [-4] * 8 + [7] * 10 + [-3] * 3
    expect(interval(long_step), [None] * 3, "crossings from 5,000 ticks on")
    expect(interval([-3] * 31 + [5] * 20 + [-2] * 12), [3875, None, None],
           "crossings at 3,875, 4,000 and 6,375 ticks")
    expect(interval([-2] * 10 + [3] * 22), [1250, None, 1375], "a plain hop after the steps")

    out.save()
    print(f"wrote {out.frames} frames to {args.out}")


if __name__ == "__main__":
    main()
