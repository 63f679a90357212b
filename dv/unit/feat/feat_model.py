#!/usr/bin/env python3
"""Reference model and stimulus for the wci_feat unit test."""

import sys

import numpy as np

SEED = 1220
TRACK_MAX = (1 << 20) - 1
PLANE_WEIGHTS = np.int64(1) << np.arange(32, dtype=np.int64)


def clamp(value, low, high):
    return min(max(value, low), high)


class FeatModel:
    def __init__(self, channels):
        self.channels = channels
        self.level = [0] * channels
        self.snr = [0] * channels
        self.broadband = 0
        self.cfg = 0x4504
        self.reached = {}
        self.reset()

    def reset(self):
        self.peak = [0] * 4
        self.valley = [0] * 4
        self.smooth = 0
        self.low = 0
        self.high = 0

    def record(self, channel, broadband, level, snr):
        if broadband:
            self.broadband = level
        elif channel < self.channels:
            self.level[channel] = level
            self.snr[channel] = snr

    def reach(self, name, condition=True):
        self.reached[name] = self.reached.get(name, 0) + int(bool(condition))

    def close(self):
        n = self.channels
        smooth_shift = self.cfg & 0xF
        modulation_shift = (self.cfg >> 8) & 0xF
        percentile_shift = (self.cfg >> 12) & 0xF
        level_b = self.broadband

        for band in range(4):
            members = [self.level[c] for c in range(n) if (4 * c) // n == band]
            target = 256 * max(members)
            if target >= self.peak[band]:
                self.peak[band] = target
            else:
                self.peak[band] -= (self.peak[band] - target) >> modulation_shift
            if target <= self.valley[band]:
                self.valley[band] = target
            else:
                self.valley[band] += (target - self.valley[band]) >> modulation_shift

        onset = level_b - (self.smooth >> 8)
        self.reach("onset_above", onset > 2047)
        self.reach("onset_below", onset < 0)
        onset = clamp(onset, 0, 2047)
        self.smooth += (256 * level_b - self.smooth) >> smooth_shift

        step = 256 >> percentile_shift
        x = 256 * level_b
        if x > self.low:
            self.low = clamp(self.low + step, 0, TRACK_MAX)
        elif x < self.low:
            self.reach("low_floor", self.low - 9 * step < 0)
            self.low = clamp(self.low - 9 * step, 0, TRACK_MAX)
        if x > self.high:
            self.reach("high_ceiling", self.high + 9 * step > TRACK_MAX)
            self.high = clamp(self.high + 9 * step, 0, TRACK_MAX)
        elif x < self.high:
            self.reach("high_floor", self.high - step < 0)
            self.high = clamp(self.high - step, 0, TRACK_MAX)

        self.reach("low_top", self.low >> 8 == 4095)
        self.reach("high_top", self.high == TRACK_MAX)

        upper = sum(self.level[c] for c in range(n) if c >= n // 2)
        lower = sum(self.level[c] for c in range(n) if c < n // 2)
        features = [0] * 32
        for c in range(n):
            features[c] = self.level[c] - 2048
        features[22] = level_b - 2048
        tilt = (upper - lower) >> 3
        self.reach("tilt_above", tilt > 2047)
        self.reach("tilt_below", tilt < -2048)
        features[23] = clamp(tilt, -2048, 2047)
        for band in range(4):
            depth = (self.peak[band] >> 8) - (self.valley[band] >> 8)
            self.reach("depth_above", depth > 2047)
            self.reach("depth_full", depth == 4095)
            features[24 + band] = min(depth, 2047)
        mean_snr = sum(self.snr) >> 4
        self.reach("snr_above", mean_snr > 2047)
        self.reach("snr_below", mean_snr < -2048)
        features[28] = clamp(mean_snr, -2048, 2047)
        features[29] = onset
        features[30] = (self.low >> 8) - 2048
        features[31] = (self.high >> 8) - 2048
        codes = np.array(features, dtype=np.int64) & 0xFFF
        planes = []
        for plane in range(11, -1, -1):
            bits = int(((codes >> plane) & 1) @ PLANE_WEIGHTS)
            planes.append(f"P {plane} {int(plane == 0)} {bits:08x}")
        return planes


def generate(directory, build):
    channels = 22 if build == "large" else 16
    rng = np.random.default_rng(SEED)
    model = FeatModel(channels)
    stim = []
    expected = []
    walk = rng.integers(600, 3500, channels + 1).astype(float)

    def frame(levels, snrs, extra=(), order=None):
        stim.append("F")
        order = list(range(channels)) if order is None else order
        records = [(c, 0, int(levels[c]), int(snrs[c])) for c in order]
        for channel in extra:
            records.insert(int(rng.integers(0, len(records))),
                           (channel, 0, int(rng.integers(0, 4096)), int(rng.integers(-2048, 2048))))
        records.append((channels, 1, int(levels[channels]), int(snrs[channels])))
        for number, (channel, broadband, level, snr) in enumerate(records):
            last = int(number == len(records) - 1)
            stim.append(f"R {channel} {broadband} {last} {level} {snr & 0xFFF:03x}")
            model.record(channel, broadband, level, snr)
        stim.append("D")
        return model.close()

    for number in range(400):
        if number % 40 == 0:
            stim.append("Y")
            cfg = (int(rng.integers(0, 16)) | (int(rng.integers(0, 16)) << 8)
                   | (int(rng.integers(0, 16)) << 12) | (int(rng.integers(0, 16)) << 4)
                   | (int(rng.integers(0, 1 << 16)) << 16))
            if number == 0:
                cfg = 0x4504
            stim.append(f"C {cfg:08x}")
            model.cfg = cfg
        if number % 25 == 0:
            stim.append(f"P {int(rng.integers(20, 101))} {int(rng.integers(20, 101))} "
                        f"{int(rng.integers(0, 50))}")
        # level random walks with bursts, SNR uniform, occasional extremes
        walk += rng.normal(0, 120, channels + 1)
        if rng.random() < 0.1:
            walk += rng.normal(0, 800)
        walk = np.clip(walk, 0, 4095)
        levels = walk.copy()
        if number % 50 == 7:
            levels[:] = 4095
        if number % 50 == 9:
            levels[:] = 0
        snrs = rng.integers(-2048, 2048, channels + 1)
        if number % 50 == 11:
            snrs[:] = 2047
        if number % 50 == 13:
            snrs[:] = -2048
        extra = [int(rng.integers(channels, 32))] if number % 17 == 5 else []
        planes = frame(levels, snrs, extra)
        if number in (100, 180, 250, 330):
            # reset while the planes stream, the frame may be cut at any plane
            stim.append(f"Z {int(rng.integers(5, 25))}")
            expected.append("CUT")
            expected.extend(planes)
            expected.append("END")
            model.reset()
        else:
            expected.extend(planes)

    def configure(smooth_shift, modulation_shift, percentile_shift):
        stim.append("Y")
        model.cfg = smooth_shift | (modulation_shift << 8) | (percentile_shift << 12)
        stim.append(f"C {model.cfg:08x}")

    def split(upper, lower):
        return [upper if c >= channels // 2 else lower for c in range(channels)]

    # feature clamps
    configure(4, 5, 4)
    stim.append("P 100 100 0")
    top = [4095] * (channels + 1)
    bottom = [0] * (channels + 1)
    for upper, lower, broadband, snr in ((4095, 0, 4095, 2047), (0, 4095, 0, -2048),
                                         (4095, 0, 0, -2048), (0, 4095, 4095, 2047)):
        levels = split(upper, lower) + [broadband]
        expected.extend(frame(levels, [snr] * (channels + 1)))
    # ignored channel numbers carry the opposite extreme
    extra = list(range(channels, 32))
    for snr in (2047, -2048):
        stim.append("F")
        for channel in extra:
            stim.append(f"R {channel} 0 0 {4095 if snr < 0 else 0} {-snr & 0xFFF:03x}")
        for channel in range(channels):
            stim.append(f"R {channel} 0 0 {4095 if snr > 0 else 0} {snr & 0xFFF:03x}")
            model.record(channel, 0, 4095 if snr > 0 else 0, snr)
        stim.append(f"R {channels} 1 1 2048 {-snr & 0xFFF:03x}")
        model.record(channels, 1, 2048, -snr)
        stim.append("D")
        expected.extend(model.close())

    # modulation depth and onset at their limits, slow and immediate trackers
    for smooth_shift, modulation_shift in ((15, 15), (0, 0), (15, 0), (0, 15), (8, 12)):
        configure(smooth_shift, modulation_shift, 4)
        for number in range(12):
            expected.extend(frame(top if number % 2 == 0 else bottom, [0] * (channels + 1)))
        for number in range(6):
            levels = [4095 * int(rng.random() < 0.5) for _ in range(channels + 1)]
            expected.extend(frame(levels, rng.integers(-2048, 2048, channels + 1)))

    # channels left out of a frame keep their values
    for number in range(20):
        order = sorted(rng.choice(channels, int(rng.integers(0, channels)), replace=False).tolist())
        levels = rng.integers(0, 4096, channels + 1)
        expected.extend(frame(levels, rng.integers(-2048, 2048, channels + 1), order=order))

    # percentile trackers over 2 s at hop 4, on the broadband record alone
    def broadband_frame(level):
        stim.append("F")
        stim.append(f"R {channels} 1 1 {level} 000")
        stim.append("D")
        model.record(channels, 1, level, 0)
        return model.close()

    configure(4, 5, 0)
    frames_2s = 2 * 16000 // 4
    spread = np.clip(np.round(rng.normal(2600, 250, frames_2s)), 0, 4095).astype(int)
    for level in spread:
        expected.extend(broadband_frame(int(level)))
    settled = spread[frames_2s // 2:]
    for name, tracker, quantile in (("low", model.low, 10), ("high", model.high, 90)):
        target = np.percentile(settled, quantile)
        if abs(tracker / 256 - target) > 40:
            raise SystemExit(f"model {name} tracker at {tracker / 256:.1f}, the {quantile}th percentile "
                             f"of the levels is {target:.1f}")
    for number in range(frames_2s):
        expected.extend(broadband_frame(4095))
    # one step down at the finest step, so the next coarse step of high passes 2^20 - 1
    configure(4, 5, 8)
    expected.extend(broadband_frame(4094))
    configure(4, 5, 0)
    for number in range(4):
        expected.extend(broadband_frame(4095))
    for number in range(frames_2s):
        expected.extend(broadband_frame(0))
    configure(4, 5, 8)
    for level in (4095, 3000, 0):
        for number in range(40):
            expected.extend(broadband_frame(level))
    configure(4, 5, 0)
    for number in range(4):
        expected.extend(broadband_frame(0))

    # long plane stalls, with the next frame offered during the stall
    configure(4, 5, 4)
    for plane, cycles in ((11, 50000), (6, 50000), (0, 50000), (3, 1)):
        stim.append(f"S {plane} {cycles}")
        for number in range(2):
            expected.extend(frame(rng.integers(0, 4096, channels + 1),
                                  rng.integers(-2048, 2048, channels + 1)))
    stim.append("P 60 100 20")
    stim.append("S 9 20000")
    expected.extend(frame(rng.integers(0, 4096, channels + 1), rng.integers(-2048, 2048, channels + 1)))
    stim.append("P 100 100 0")
    # a reset during a stall cuts the frame
    stim.append("S 5 50000")
    planes = frame(rng.integers(0, 4096, channels + 1), rng.integers(-2048, 2048, channels + 1))
    stim.append("Z 20000")
    expected.extend(["CUT"] + planes + ["END"])
    model.reset()
    expected.extend(frame(rng.integers(0, 4096, channels + 1), rng.integers(-2048, 2048, channels + 1)))

    # unit clock running in every cycle
    stim.append("Y")
    stim.append("G 1")
    for number in range(60):
        if number % 10 == 0:
            stim.append(f"P {int(rng.integers(20, 101))} {int(rng.integers(10, 101))} "
                        f"{int(rng.integers(0, 50))}")
        if number % 20 == 5:
            stim.append(f"S {int(rng.integers(0, 12))} {int(rng.integers(50, 500))}")
        expected.extend(frame(rng.integers(0, 4096, channels + 1), rng.integers(-2048, 2048, channels + 1)))
    stim.append("Y")
    stim.append("G 0")

    wanted = ["onset_above", "onset_below", "tilt_above", "tilt_below", "depth_above", "depth_full",
              "low_floor", "low_top", "high_ceiling", "high_floor", "high_top"]
    if channels * 2047 >> 4 > 2047:
        wanted += ["snr_above", "snr_below"]
    missed = [name for name in wanted if not model.reached.get(name)]
    print("limits reached: " + " ".join(f"{name} {model.reached.get(name, 0)}" for name in wanted))
    if missed:
        raise SystemExit("stimulus misses " + " ".join(missed))

    stim.append("E")
    with open(f"{directory}/stimulus.txt", "w") as handle:
        handle.write("\n".join(stim) + "\n")
    with open(f"{directory}/expected.txt", "w") as handle:
        handle.write("\n".join(expected) + "\n")


def check(directory):
    with open(f"{directory}/expected.txt") as handle:
        expected = [line.strip() for line in handle if line.strip()]
    with open(f"{directory}/output.txt") as handle:
        output = [line.strip() for line in handle if line.strip()]
    produced = len(output)
    output += ["missing"] * (len(expected) + 1)
    errors = 0
    planes = 0
    partial = 0
    i = 0
    j = 0

    def compare(want, got):
        nonlocal errors, planes
        planes += 1
        if want != got:
            errors += 1
            if errors < 20:
                print(f"FAIL output line {j}: expected {want}, got {got}")

    while i < len(expected):
        if expected[i] == "CUT":
            # a reset cuts the frame after any number of its planes
            i += 1
            sent = 0
            while expected[i] != "END" and output[j] != "ZCUT":
                compare(expected[i], output[j])
                i += 1
                j += 1
                sent += 1
            partial += 0 < sent < 12
            while expected[i] != "END":
                i += 1
            i += 1
            if output[j] == "ZCUT":
                j += 1
            else:
                print(f"FAIL output line {j}: reset marker missing")
                errors += 1
            continue
        compare(expected[i], output[j])
        i += 1
        j += 1
    if j != produced:
        print(f"FAIL: {produced - j} unexpected output lines")
        errors += 1
    print(f"compared {planes} planes, {errors} mismatches, {partial} frames cut by reset mid-stream")
    if partial == 0:
        print("FAIL: no reset met a frame in mid-stream")
        errors += 1
    return errors


def main():
    mode, directory, build = sys.argv[1:4]
    if mode == "gen":
        generate(directory, build)
        return 0
    return 1 if check(directory) else 0


if __name__ == "__main__":
    sys.exit(main())
