#!/usr/bin/env python3

import argparse

import numpy as np

CURVE_POINTS = 17
LIMIT_BASE = 0x100
ELECTRODE_BASE = 0x140


def clamp(value, low, high):
    return max(low, min(high, value))


class MapModel:
    def __init__(self, strategies, channels, electrodes):
        self.strategies = strategies
        self.channels = channels
        self.electrodes = electrodes
        self.pending = self.empty()
        self.active = self.empty()

    def empty(self):
        return {
            "curve": [[0] * CURVE_POINTS for _ in range(self.strategies)],
            "limit": [0] * self.electrodes,
            "electrode": [0] * self.channels,
        }

    def decode(self, addr):
        if addr >> 8 == 0:
            strategy, point = (addr >> 5) & 7, addr & 31
            if strategy < self.strategies and point < CURVE_POINTS:
                return "curve", (strategy, point), 0xFFFF
        elif addr >> 6 == LIMIT_BASE >> 6 and addr & 63 < self.electrodes:
            return "limit", addr & 63, 0xFFFF
        elif addr >> 6 == ELECTRODE_BASE >> 6 and addr & 63 < self.channels:
            return "electrode", addr & 63, 0x1F
        return None, None, 0

    def write(self, addr, data):
        table, index, width = self.decode(addr)
        if table is None:
            return True
        if table == "curve":
            self.pending["curve"][index[0]][index[1]] = data & width
        else:
            self.pending[table][index] = data & width
        return False

    def read(self, addr):
        table, index, _ = self.decode(addr)
        if table is None:
            return 0, True
        if table == "curve":
            return self.pending["curve"][index[0]][index[1]], False
        return self.pending[table][index], False

    def commit(self):
        self.active = {
            "curve": [row[:] for row in self.pending["curve"]],
            "limit": self.pending["limit"][:],
            "electrode": self.pending["electrode"][:],
        }

    def channel_mask(self, fault, electrode_mask):
        mask = 0
        for channel in range(self.channels):
            electrode = self.active["electrode"][channel]
            if electrode >= self.electrodes or (fault | electrode_mask) >> electrode & 1:
                mask |= 1 << channel
        return mask

    def curve(self, strategy, segment, fraction):
        points = self.active["curve"][strategy % self.strategies]
        low = points[segment]
        high = points[min(segment + 1, CURVE_POINTS - 1)]
        return low + (((high - low) * fraction + 32) >> 6)

    def record(self, record, cfg, strategy):
        present, channel, level, zc_valid, zc_offset, last = record
        sensitivity, volume, base_level = cfg
        active, previous, fading, blend = strategy
        electrode = self.active["electrode"][channel]
        offset_level = clamp(level + sensitivity, 0, 4095)
        if not present or offset_level < base_level or electrode >= self.electrodes:
            return (0, channel, 0, 0, 0, 0, last)
        x = offset_level - base_level
        segment, fraction = x >> 6, x & 63
        if segment >= CURVE_POINTS - 1:
            segment, fraction = CURVE_POINTS - 1, 0
        magnitude = self.curve(active, segment, fraction)
        if fading:
            weight = min(blend, 256)
            old = self.curve(previous, segment, fraction)
            magnitude = old + (((magnitude - old) * weight + 128) >> 8)
        self.magnitude = magnitude
        code = self.code(magnitude, electrode, volume)
        return (1, channel, electrode, code, zc_valid, zc_offset, last)

    def code(self, magnitude, electrode, volume):
        limit = self.active["limit"][electrode]
        threshold, comfort = limit & 0xFF, limit >> 8
        factor = volume + (volume >> 7)
        span = (comfort - threshold) * factor
        code = threshold + ((magnitude * span + (1 << 23)) >> 24)
        assert min(threshold, comfort) <= code <= max(threshold, comfort)
        return code

    def sensitive(self, record, cfg, strategy):
        """True when one step of the magnitude would change the code."""
        result = self.record(record, cfg, strategy)
        if not result[0]:
            return False
        volume = cfg[1]
        return any(self.code(clamp(self.magnitude + step, 0, 65535), result[2], volume)
                   != result[3] for step in (-1, 1))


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


class Bench:
    def __init__(self, model, out, rng):
        self.model = model
        self.out = out
        self.rng = rng
        self.cfg = (0, 255, 1600)
        self.electrode_mask = 0
        self.fault = 0
        self.strategy = (0, 0, 0, 0)

    def set_cfg(self, sensitivity, volume, base_level, electrode_mask):
        self.cfg = (sensitivity, volume, base_level)
        self.electrode_mask = electrode_mask
        word0 = (sensitivity & 0xFFF) | (volume << 16)
        self.out.add("cfg", f"{word0:x}", f"{base_level:x}", f"{electrode_mask:x}")
        self.check_mask()

    def set_fault(self, fault):
        self.fault = fault
        self.out.add("fault", f"{fault:x}")
        self.check_mask()

    def check_mask(self):
        mask = self.model.channel_mask(self.fault, self.electrode_mask)
        self.out.add("cmask", f"{mask:x}")

    def set_strategy(self, active, previous, fading, blend):
        self.strategy = (active, previous, fading, blend)
        self.out.add("strategy", active, previous, fading, blend)

    def write(self, addr, data):
        error = self.model.write(addr, data)
        self.out.add("write", addr, f"{data:x}", int(error))

    def read(self, addr):
        data, error = self.model.read(addr)
        self.out.add("read", addr, f"{data:x}", int(error))

    def commit(self):
        self.model.commit()
        self.out.add("commit")
        self.check_mask()

    def write_commit(self, addr, data):
        # the commit in the ack cycle copies the table as it was before this write
        self.model.commit()
        error = self.model.write(addr, data)
        self.out.add("write_commit", addr, f"{data:x}", int(error))
        self.check_mask()

    def frame(self, records, gap=None, ready=None):
        expected = [self.model.record(r, self.cfg, self.strategy) for r in records]
        if gap is None:
            gap = int(self.rng.choice([0, 40, 80]))
            ready = int(self.rng.choice([100, 50, 15]))
        self.out.add("frame", len(records), len(expected), gap, ready)
        for record in records:
            self.out.add("in", *record)
        for record in expected:
            self.out.add("out", *record)
        self.out.frames += 1

    def mixed_frame(self, records, strategies, gap, ready):
        """Records that each carry their own strategy, with and without a crossfade."""
        expected = [self.model.record(r, self.cfg, s) for r, s in zip(records, strategies)]
        self.out.add("mixed_frame", len(records), len(expected), gap, ready)
        for record, strategy in zip(records, strategies):
            self.out.add("in", *record, *strategy)
        for record in expected:
            self.out.add("out", *record)
        self.out.frames += 1

    def timed_frame(self, records, interval, latency):
        """Records of one kind offered back to back into an idle unit, ready held high."""
        expected = [self.model.record(r, self.cfg, self.strategy) for r in records]
        assert len({result[0] for result in expected}) == 1
        self.out.add("timed_frame", len(records), interval, latency)
        for record in records:
            self.out.add("in", *record)
        for record in expected:
            self.out.add("out", *record)
        self.out.frames += 1

    def random_frame(self, low=1200, high=3400):
        channels = self.model.channels
        mask = self.model.channel_mask(self.fault, self.electrode_mask)
        chosen = [c for c in range(channels) if not mask >> c & 1 and self.rng.random() < 0.5]
        if not chosen:
            self.frame([(0, 0, 0, 0, 0, 1)])
            return
        records = []
        for position, channel in enumerate(chosen):
            zc_valid = int(channel < 4 and self.rng.random() < 0.6)
            zc_offset = int(self.rng.integers(0, 32)) * 125 if zc_valid else 0
            present = int(self.rng.random() > 0.05)
            level = int(self.rng.integers(low, high))
            records.append((present, channel, level, zc_valid, zc_offset,
                            int(position == len(chosen) - 1)))
        self.frame(records)


def random_curve(rng):
    steps = rng.integers(0, 8000, CURVE_POINTS)
    steps[0] = rng.integers(0, 3000)
    return [int(v) for v in np.minimum(np.cumsum(steps), 65535)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--strategies", type=int, default=8)
    parser.add_argument("--channels", type=int, default=22)
    parser.add_argument("--electrodes", type=int, default=22)
    parser.add_argument("--seed", type=int, default=23)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    model = MapModel(args.strategies, args.channels, args.electrodes)
    out = Writer(args.out)
    bench = Bench(model, out, rng)
    strategies, channels, electrodes = args.strategies, args.channels, args.electrodes

    # reset state and address decode
    bench.check_mask()
    for addr in [0, 16, 17, 31, 32 * (strategies - 1) + 16, 32 * strategies, LIMIT_BASE,
                 LIMIT_BASE + electrodes - 1, LIMIT_BASE + electrodes, ELECTRODE_BASE,
                 ELECTRODE_BASE + channels - 1, ELECTRODE_BASE + channels, 0x180, 0xFFF]:
        bench.read(addr)
    bench.write(LIMIT_BASE + 63, 0x1234)
    bench.write(0x200, 0x1234)

    # a frame on the reset tables: electrode 0, zero codes
    bench.set_cfg(0, 255, 1600, 0)
    bench.random_frame()

    # program curves, limits and a reversed electrode map
    for strategy in range(strategies):
        for point, value in enumerate(random_curve(rng)):
            bench.write(32 * strategy + point, value | int(rng.integers(0, 1 << 16)) << 16)
    for electrode in range(electrodes):
        threshold = int(rng.integers(5, 100))
        comfort = clamp(threshold + int(rng.integers(20, 160)), 0, 255)
        if electrode == 3:
            threshold, comfort = comfort, threshold
        bench.write(LIMIT_BASE + electrode, threshold | comfort << 8)
    for channel in range(channels):
        bench.write(ELECTRODE_BASE + channel, electrodes - 1 - channel)

    # pending is not yet in use
    bench.random_frame()
    for addr in [5, 32 + 16, LIMIT_BASE + 3, ELECTRODE_BASE + 4]:
        bench.read(addr)
    bench.commit()

    # plain frames over levels, sensitivity and volume
    for frame in range(40):
        if frame % 4 == 0:
            volume = int(rng.choice([255, 128, 127, 0, int(rng.integers(0, 256))]))
            bench.set_cfg(int(rng.integers(-300, 300)), volume, int(rng.integers(1000, 2200)), 0)
        bench.set_strategy(int(rng.integers(0, 8)), int(rng.integers(0, 8)), 0, 0)
        bench.random_frame(600, 4096)

    # fault on electrode 9 reaches channel 12 through the reversed map
    bench.set_cfg(40, 200, 1500, 0)
    bench.set_fault(1 << 9)
    for _ in range(4):
        bench.random_frame()
    bench.set_cfg(40, 200, 1500, (1 << 2) | (1 << (electrodes - 1)))
    bench.set_fault((1 << 9) | (1 << 5))
    for _ in range(4):
        bench.random_frame()

    # crossfade between two curves
    for frame in range(30):
        blend = int(rng.choice([0, 256, 300, 511, int(rng.integers(0, 257))]))
        bench.set_strategy(int(rng.integers(0, 8)), int(rng.integers(0, 8)), 1, blend)
        bench.random_frame(1000, 4096)

    # records whose code moves with one step of the magnitude
    bench.set_cfg(-50, 255, 1300, 0)
    mask = model.channel_mask(bench.fault, bench.electrode_mask)
    usable = [c for c in range(channels) if not mask >> c & 1]
    for frame in range(12):
        fading = frame % 3 != 0
        blend = int(rng.integers(1, 256))
        bench.set_strategy(int(rng.integers(0, 8)), int(rng.integers(0, 8)), int(fading), blend)
        records = []
        for channel in usable:
            for _ in range(400):
                record = (1, channel, int(rng.integers(1250, 4096)), 0, 0, 0)
                if model.sensitive(record, bench.cfg, bench.strategy):
                    records.append(record)
                    break
        records[-1] = records[-1][:5] + (1,)
        bench.frame(records)

    # back to back under random backpressure, with and without a crossfade, on a generator of
    # their own so that the cases after them stay as they were
    stream = np.random.default_rng(args.seed + 1000)
    for frame in range(8):
        bench.set_strategy(int(stream.integers(0, 8)), int(stream.integers(0, 8)), frame % 2,
                           int(stream.integers(0, 300)))
        records = [(1, c, int(stream.integers(1300, 4096)), 0, 0, 0) for c in usable]
        records[-1] = records[-1][:5] + (1,)
        bench.frame(records, 0, int(stream.choice([70, 40, 20])))

    # strategy changed from record to record, records without a pulse in between
    for frame in range(10):
        records, strategies = [], []
        for position in range(int(stream.integers(6, 30))):
            channel = int(stream.integers(0, channels))
            present = int(stream.random() > 0.1)
            level = int(stream.integers(1000, 4096))
            records.append((present, channel, level, 0, 0, 0))
            strategies.append((int(stream.integers(0, 8)), int(stream.integers(0, 8)),
                               int(stream.random() < 0.5), int(stream.integers(0, 320))))
        records[-1] = records[-1][:5] + (1,)
        bench.mixed_frame(records, strategies, int(stream.choice([0, 0, 30])),
                          int(stream.choice([100, 60, 25])))

    # rate and latency of the specification: 3 and 5 cycles a pulse, 12 through the unit, and a
    # record without a pulse every cycle, 3 through the unit
    for fading, interval in ((0, 3), (1, 5)):
        bench.set_strategy(2, 5, fading, 100)
        records = [(1, c, 2000 + 37 * c, 0, 0, 0) for c in usable]
        records[-1] = records[-1][:5] + (1,)
        bench.timed_frame(records, interval, 12)
    records = [(0, c, 2000, 0, 0, int(c == channels - 1)) for c in range(channels)]
    bench.timed_frame(records, 1, 3)

    # commit of new tables, with an electrode number outside the array
    bench.set_strategy(1, 0, 0, 0)
    bench.set_fault(0)
    bench.set_cfg(0, 255, 1400, 0)
    for point, value in enumerate(random_curve(rng)):
        bench.write(32 + point, value)
    bench.write(LIMIT_BASE + 7, 40 | 220 << 8)
    bench.write(ELECTRODE_BASE + 15, 7)
    bench.write(ELECTRODE_BASE + 14, 31)
    bench.random_frame()
    bench.read(32 + 8)
    bench.commit()
    for _ in range(6):
        bench.random_frame()
    bench.frame([(1, 14, 3000, 0, 0, 0), (1, 15, 3000, 1, 250, 1)])
    bench.write(ELECTRODE_BASE + 14, electrodes - 1 - 14)
    bench.commit()
    bench.frame([(1, 14, 3000, 0, 0, 0), (1, 15, 3000, 1, 250, 1)])

    # a write answered in the commit cycle waits for the next commit
    bench.write_commit(ELECTRODE_BASE + 3, 7)
    bench.read(ELECTRODE_BASE + 3)
    bench.frame([(1, 3, 3000, 0, 0, 1)])
    bench.commit()
    bench.frame([(1, 3, 3000, 0, 0, 1)])

    # reset in the middle of a frame, a table read in the first cycle after it
    out.add("reset", 3, 14)
    for position, channel in enumerate([2, 6, 9]):
        out.add("in", 1, channel, 3000, 0, 0, int(position == 2))
    model.pending = model.empty()
    model.active = model.empty()
    bench.read(ELECTRODE_BASE + 3)
    bench.check_mask()
    bench.random_frame()
    bench.set_fault(1)
    bench.random_frame()

    out.save()
    print(f"wrote {out.frames} frames to {args.out}")


if __name__ == "__main__":
    main()
