#!/usr/bin/env python3
"""Check the wci_fe output of tb_fe against a floating-point model of the interface specification."""

import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gen_fe  # noqa: E402

FULL = 1 << 19

# pre-emphasis C0 to C2 of the pairs (x[2], x[4]), (x[1], x[5]), (x[0], x[6]) and C3 of x[3], as the
# interface specification states them, so that a wrong table in the RTL cannot agree with its own
# generator
PREEMPH = [-6914, -4774, -3440, 56437]

# stated gains in dB at DC, 1 kHz and 2 kHz (to 0.05 dB), and the band from 3 kHz to 8 kHz within 0.63 dB
PREEMPH_STATED = [(0.0, -8.0), (1000.0, -5.6), (2000.0, -2.1)]
PREEMPH_FLAT = (3000.0, 8000.0, 0.63)

FIRST = 8
RESET = dict(threshold=256, beam_mode=0, nlms=6, delay=64, agc=1, preemph=1,
             attack=4, release=10, slow=12, target=1152)


def preemph_gain_db(freq):
    w = 2 * np.pi * freq / 16000.0
    response = PREEMPH[3] + sum(2 * PREEMPH[j] * np.cos(w * (j + 1)) for j in range(3))
    return 20 * np.log10(np.abs(response) / 65536.0)


def clip(x):
    return min(max(x, -FULL), FULL - 1)


def settings(n, restart):
    """Registers and strategy in force for the sample of period n."""
    return (0, RESET) if n in (0, restart) else gen_fe.fields(n - 1)


def float_model(front, back, accessory, small, restart):
    """Real-valued model: the specified algorithm without its integer rounding."""
    coef = PREEMPH
    f1 = b1 = 0.0
    beta = power = fast = slow = 0.0
    line = [0.0] * 7
    out, pre, modes, side = [], [], [], []
    for n in range(len(front)):
        if n == restart:
            beta = power = fast = slow = 0.0
            f1 = b1 = 0.0
            line = [0.0] * 7
        active, f = settings(n, restart)
        mode = 0 if small else (f["beam_mode"] >> (2 * active)) & 3
        mode = 0 if mode == 3 else mode
        F, B, A = float(front[n]), float(back[n]), float(accessory[n])
        delay = f["delay"] / 256.0
        forward = F - (B + delay * (b1 - B))
        backward = B - (F + delay * (f1 - F))
        if mode == 0:
            y = F
        elif mode == 1:
            y = forward
        else:
            y = forward - beta / 65536.0 * backward
            q = backward / 8.0
            power += (backward * q - power) / 32.0
            k = math.floor(math.log2(power)) if power >= 1.0 else 0
            shift = max(k, 16) - 16 + f["nlms"]
            beta = min(max(beta + y * q / 2.0**shift, 0.0), 65536.0)
        f1, b1 = F, B
        s = clip(y + A)
        line = [s] + line[:-1]
        if f["preemph"]:
            total = coef[3] * line[3] + sum(coef[j] * (line[2 - j] + line[4 + j]) for j in range(3))
            p = clip(total / 65536.0)
        else:
            p = s
        m = abs(p)
        fast += (256.0 * m - fast) / 2.0 ** (f["attack"] if 256.0 * m > fast else f["release"])
        slow += (256.0 * m - slow) / 2.0 ** f["slow"]
        e = max(fast, slow) / 256.0
        if e < 1.0:
            level = 0.0
        else:
            k = math.floor(math.log2(e))
            level = 64.0 * (k + e / 2.0**k - 1.0)
        margin = f["target"] - level
        if margin >= 0:
            gain = 1.0
        else:
            depth = -margin
            gain = 2.0 ** -math.floor(depth / 64.0) * (1.0 - (depth % 64.0) / 128.0)
        out.append(clip(p * gain) if f["agc"] else p)
        pre.append(p)
        modes.append((mode, f["preemph"], f["agc"], f["threshold"]))
        side.append(abs(backward) if mode == 2 else 0.0)
    # the null term reaches the output through the seven-tap pre-emphasis
    reach = [max(side[max(0, n - 6):n + 1]) for n in range(len(side))]
    return np.array(out), np.array(pre), modes, np.array(reach)


def tolerance(mode, preemph, agc, model_pre, reach):
    """Allowed |RTL - float model| in LSB for one sample."""
    if mode == 0 and not preemph and not agc:
        return 0.0  # omni without filters is exact
    # the pre-emphasis output rounds once (0.5); an input error of e grows to 1.32 e through it
    tol = 0.5 if mode == 0 else 0.5 + 1.32 * 0.5  # cardioid: rounded fractional delay
    if mode == 2:
        # the floored Q1.16 beta drifts from the real-valued one by under 0.1 %, which
        # reaches the output multiplied by the backward cardioid; plus the rounded null term
        tol += 1.0 + 0.001 * reach
    if agc:
        # level step of 1/64 octave (1.1 %) plus the floored envelope, on the pre-AGC sample
        tol += 1.0 + 0.013 * abs(model_pre)
    return tol


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--result", required=True)
    parser.add_argument("--small", type=int, default=0)
    args = parser.parse_args()
    front, back, accessory = np.load(os.path.join(args.dir, "mics.npy"))
    if args.small:
        back = front
    rows = np.loadtxt(args.result, dtype=np.int64, ndmin=2)
    restart = gen_fe.RESET_AT[0] + 1
    model, model_pre, modes, reach = float_model(front, back, accessory, args.small, restart)
    exact, exact_pre, reached = integer_model(front, back, accessory, args.small, restart)
    failures = []
    for freq, stated in PREEMPH_STATED:
        gain = preemph_gain_db(freq)
        if abs(gain - stated) > 0.05:
            failures.append(f"pre-emphasis gives {gain:.3f} dB at {freq:.0f} Hz, the specification states {stated} dB")
    flat = preemph_gain_db(np.linspace(PREEMPH_FLAT[0], PREEMPH_FLAT[1], 501))
    if np.max(np.abs(flat)) > PREEMPH_FLAT[2]:
        failures.append(f"pre-emphasis deviates {np.max(np.abs(flat)):.3f} dB from 0 dB between 3 and 8 kHz")
    exact_checked = 0
    worst = {}
    wake_checked = 0
    above_seen = below_seen = 0
    for period, value, above in rows:
        if period < FIRST or restart <= period < restart + FIRST:
            continue
        mode, preemph, agc, threshold = modes[period]
        # bit-exact against the integer formulas
        exact_checked += 1
        if value != exact[period] or above != int(abs(exact_pre[period]) > threshold):
            failures.append(f"period {period}: sample {value} wake {above}, exact model "
                            f"{exact[period]} {int(abs(exact_pre[period]) > threshold)}")
        # floating-point model with tolerances
        error = abs(value - model[period])
        key = (mode, preemph, agc)
        allowed = tolerance(mode, preemph, agc, model_pre[period], reach[period])
        ratio = error / allowed if allowed > 0 else error
        worst[key] = max(worst.get(key, 0.0), ratio)
        if error > allowed:
            failures.append(f"period {period}: sample {value}, model {model[period]:.2f}, mode {key}")
        # the wake flag is exact wherever the model's pre-AGC sample is not within rounding of the threshold
        unrounded = mode == 0 and not preemph
        margin = 0.0 if unrounded else tolerance(mode, preemph, 0, model_pre[period], reach[period])
        if abs(abs(model_pre[period]) - threshold) > margin or unrounded:
            wake_checked += 1
            expect = int(abs(model_pre[period]) > threshold)
            if above != expect:
                failures.append(f"period {period}: wake {above}, model {expect}")
            above_seen += expect
            below_seen += 1 - expect
    if len(rows) != gen_fe.PERIODS:
        failures.append(f"{len(rows)} samples for {gen_fe.PERIODS} periods")
    if above_seen == 0 or below_seen == 0:
        failures.append("wake flag never toggled")
    # the stimulus must drive the null steering and the compression well away from unity
    print(f"largest beta {reached['beta'] / 65536:.3f}, smallest AGC gain {reached['gain'] / 65536:.3f}")
    if not args.small and reached["beta"] < 0.25 * 65536:
        failures.append("beta never left the region near zero")
    if reached["gain"] > 0.5 * 65536:
        failures.append("AGC never compressed by 6 dB")
    for key, value in sorted(worst.items()):
        print(f"mode {key} (mode, pre-emphasis, agc): worst error {value:.3f} of its tolerance")
    print(f"bit-exact: {exact_checked} samples compared")
    print(f"wake flags checked against the float model: {wake_checked} ({above_seen} above)")
    for line in failures[:20]:
        print("FAIL", line)
    if failures:
        print(f"test-fe: {len(failures)} failures")
        return 1
    print("test-fe: pass")
    return 0



def integer_model(front, back, accessory, small, restart):
    """Bit-exact model of the specified integer formulas."""
    coef = PREEMPH
    f1 = b1 = 0
    beta = power = fast = slow = 0
    line = [0] * 7
    out, pre = [], []
    reach = dict(beta=0, gain=65536)
    for n in range(len(front)):
        if n == restart:
            beta = power = fast = slow = 0
            f1 = b1 = 0
            line = [0] * 7
        active, f = settings(n, restart)
        mode = 0 if small else (f["beam_mode"] >> (2 * active)) & 3
        mode = 0 if mode == 3 else mode
        F, B, A = int(front[n]), int(back[n]), int(accessory[n])
        D = f["delay"]
        fd = F + ((D * (f1 - F) + 128) >> 8)
        bd = B + ((D * (b1 - B) + 128) >> 8)
        forward, backward = F - bd, B - fd
        if mode == 0:
            y = F
        elif mode == 1:
            y = forward
        else:
            y = forward - ((beta * backward + (1 << 15)) >> 16)
            q = backward >> 3
            power += (backward * q - power) >> 5
            k = power.bit_length() - 1 if power > 0 else 0
            shift = max(k, 16) - 16 + f["nlms"]
            beta = min(max(beta + ((y * q) >> shift), 0), 65536)
        f1, b1 = F, B
        s = clip(y + A)
        line = [s] + line[:-1]
        if f["preemph"]:
            total = coef[3] * line[3] + sum(coef[j] * (line[2 - j] + line[4 + j]) for j in range(3))
            p = clip((total + (1 << 15)) >> 16)
        else:
            p = s
        m = abs(p)
        d = 256 * m - fast
        fast += d >> (f["attack"] if d > 0 else f["release"])
        slow += (256 * m - slow) >> f["slow"]
        e = max(fast, slow) >> 8
        if e == 0:
            level = 0
        else:
            k = e.bit_length() - 1
            level = 64 * k + (((e - (1 << k)) * 64) >> k)
        margin = f["target"] - level
        if margin >= 0:
            gain = 65536
        else:
            depth = -margin
            gain = (65536 - 512 * (depth % 64)) >> (depth // 64)
        out.append(clip((p * gain + (1 << 15)) >> 16) if f["agc"] else p)
        pre.append(p)
        reach["beta"] = max(reach["beta"], beta)
        reach["gain"] = min(reach["gain"], gain if f["agc"] else 65536)
    return out, pre, reach


if __name__ == "__main__":
    sys.exit(main())
