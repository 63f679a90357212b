#!/usr/bin/env python3
"""Check the wci_pdm output of tb_pdm against a model of the interface specification and scipy."""

import argparse
import os
import sys

import numpy as np
from scipy import signal

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gen_pdm  # noqa: E402

TICKS = 80
OUT_RATE = 16000.0
CIC_W = 23
RESET_WORD1 = 0x4000  # accessory gain 1.0, disabled, slot 0
FIRST_EXACT = 13
ANALYSIS = (20, 320)
GAIN_TOLERANCE_DB = 0.02
FLAT_LIMITS_DB = (-0.6, 0.1)
ALIAS_LIMIT_DB = -68.4
ALIAS_MARGIN_DB = 3.0
DELAY_TOLERANCE = 0.01

# half-band length L, shift F and coefficients C_0 .. C_(P-1), centre C_P, as the interface
# specification states them, so that a wrong table in the RTL cannot agree with its own generator
HALFBANDS = {
    "hb1": dict(taps=11, shift=18, coef=[51481, -10323, 1848, 85899]),
    "hb2": dict(taps=23, shift=19, coef=[40990, -11837, 5274, -2335, 886, -243, 65536]),
}

# chain response stated in the interface specification: frequency, gain in dB, tolerance in dB
STATED_RESPONSE = [(0.0, 0.001, 0.001), (1000.0, -0.010, 0.001), (3000.0, -0.162, 0.001),
                   (5000.0, -0.433, 0.001), (5500.0, -0.528, 0.001), (8000.0, -7.2, 0.05)]
STATED_ALIAS_DB = -68.4

# stopband bounds stated in the interface specification: lowest and highest input frequency, gain in dB
STATED_STOPBAND = [(10500.0, 21500.0, -68.4), (21500.0, 26500.0, -58.5), (26500.0, 640000.0, -78.8)]


def wrap(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def sat(value, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


def cic_model(bits):
    integ = [0] * 5
    delay = [0] * 5
    out = []
    for n, bit in enumerate(bits):
        x = 1 if bit else -1
        integ = [wrap(integ[0] + x, CIC_W)] + [wrap(integ[k] + integ[k - 1], CIC_W) for k in range(1, 5)]
        if n % 20 == 19:
            v = integ[4]
            for k in range(5):
                v, delay[k] = wrap(v - delay[k], CIC_W), v
            out.append(v)
    return out


def halfband_model(inputs, name, evaluate, out_width):
    stage = HALFBANDS[name]
    coef, taps, shift = stage["coef"], stage["taps"], stage["shift"]
    centre = taps // 2
    line = [None] * taps
    out = []
    for index, value in enumerate(inputs):
        line = [value] + line[:-1]
        if not evaluate(index):
            continue
        if any(v is None for v in line):
            out.append(None)
            continue
        total = coef[-1] * line[centre]
        for j, c in enumerate(coef[:-1]):
            total += c * (line[centre - (2 * j + 1)] + line[centre + (2 * j + 1)])
        out.append(sat((total + (1 << (shift - 1))) >> shift, out_width))
    return out


def chain_model(bits):
    cic = cic_model(bits)
    hb1 = halfband_model(cic, "hb1", lambda j: j % 2 == 1, CIC_W)
    return halfband_model(hb1, "hb2", lambda i: i % 2 == 1, 20)


def mix(sample, gain):
    gain = wrap(gain, 16)
    return sat((sample * gain + (1 << 13)) >> 14, 20)


def chain_response(freq):
    """Designed magnitude of CIC, HB1 and HB2, from the specified coefficients."""
    x = np.pi * freq / (OUT_RATE * TICKS)
    cic = np.sinc(20 * x / np.pi) / np.sinc(x / np.pi)
    gain = abs(cic) ** 5
    for name, scale, rate in (("hb1", 20**5, 64000.0), ("hb2", 1.0, 32000.0)):
        stage = HALFBANDS[name]
        coef = stage["coef"]
        w = 2 * np.pi * freq / rate
        resp = coef[-1] + sum(2 * c * np.cos(w * (2 * j + 1)) for j, c in enumerate(coef[:-1]))
        gain *= abs(resp) / 2.0 ** stage["shift"] * scale
    return gain / 2.0**19


def fit(samples, freqs):
    """Least-squares amplitudes and phases of known frequencies plus DC."""
    t = np.arange(len(samples)) / OUT_RATE
    cols = [np.ones_like(t)]
    for f in freqs:
        cols += [np.cos(2 * np.pi * f * t), np.sin(2 * np.pi * f * t)]
    coef, *_ = np.linalg.lstsq(np.array(cols).T, samples, rcond=None)
    return [(np.hypot(coef[1 + 2 * i], coef[2 + 2 * i]), np.arctan2(-coef[2 + 2 * i], coef[1 + 2 * i]))
            for i in range(len(freqs))]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--result", required=True)
    parser.add_argument("--mics", type=int, default=2)
    parser.add_argument("--accessory", type=int, default=1)
    args = parser.parse_args()

    bits = np.load(os.path.join(args.dir, "pdm_bits.npy"))
    tdm = np.load(os.path.join(args.dir, "tdm.npy"))
    cfg = [int(line, 16) for line in open(os.path.join(args.dir, "cfg.hex"), encoding="ascii")]
    rows = np.loadtxt(args.result, dtype=np.int64, ndmin=2)
    periods = len(cfg)
    failures = []

    # the coefficients above must give the specified response
    for freq, stated, allowed in STATED_RESPONSE:
        gain = 20 * np.log10(chain_response(freq))
        if abs(gain - stated) > allowed:
            failures.append(f"coefficients give {gain:.4f} dB at {freq:.0f} Hz, the specification states {stated} dB")
    band = np.linspace(0.0, 5500.0, 1101)
    images = np.concatenate([k * OUT_RATE + sign * band for k in range(1, TICKS // 2 + 1) for sign in (-1, 1)])
    alias = 20 * np.log10(np.max(chain_response(images[images <= OUT_RATE * TICKS / 2])))
    print(f"largest gain of an input aliasing to 0 to 5.5 kHz {alias:.2f} dB, stated {STATED_ALIAS_DB} dB")
    if alias > STATED_ALIAS_DB + 0.05:
        failures.append(f"coefficients pass {alias:.2f} dB of an input aliasing into the passband")
    for low, high, stated in STATED_STOPBAND:
        worst = 20 * np.log10(np.max(chain_response(np.arange(low, high + 1.0, 5.0))))
        print(f"largest gain from {low:.0f} to {high:.0f} Hz {worst:.2f} dB, stated {stated} dB or less")
        if worst > stated:
            failures.append(f"coefficients pass {worst:.2f} dB between {low:.0f} and {high:.0f} Hz")

    # bit-exact model, restarted by the reset in mid-traffic
    reset_period = gen_pdm.RESET_AT[0]
    restart = (reset_period + 1) * TICKS
    chains = []
    for m in range(args.mics):
        before = chain_model(bits[m][:reset_period * TICKS])
        after = chain_model(bits[m][restart:])
        chains.append(before + [None] + after)
    compared = 0
    for period, *got in rows:
        source = period - 1
        if source == reset_period:
            failures.append(f"period {period}: set emitted after the reset too early")
            continue
        if source < FIRST_EXACT or reset_period < source < reset_period + 1 + FIRST_EXACT:
            continue
        word0, word1 = cfg[source] & 0xFFFFFFFF, cfg[source] >> 32
        fresh = source == 0 or source == reset_period + 1
        slot_word1 = RESET_WORD1 if fresh else cfg[source - 1] >> 32
        expect = []
        for m in range(2):
            lane = min(m, args.mics - 1)
            expect.append(mix(chains[lane][source], word0 >> (16 * lane) & 0xFFFF))
        accessory = 0
        if args.accessory and word1 >> 16 & 1:
            slot = slot_word1 >> 17 & 1
            tdm_word = wrap(int(tdm[source]) >> (0 if slot else 16) & 0xFFFF, 16)
            accessory = mix(tdm_word * 16, word1 & 0xFFFF)
        expect.append(accessory)
        compared += 1
        if list(got) != expect:
            failures.append(f"period {period}: got {list(got)}, model {expect}")
    if compared < periods - 2 * FIRST_EXACT - 4:
        failures.append(f"only {compared} sets compared")
    print(f"bit-exact: {compared} sets compared, {len(failures)} mismatches")

    # independent decimation of the same bitstream
    ref_taps = signal.firwin(4001, 7000.0, window=("kaiser", 10.0), fs=OUT_RATE * TICKS)
    by_period = {int(r[0]) - 1: r[1:] for r in rows}
    first, last = ANALYSIS
    for m in range(args.mics):
        reference = signal.resample_poly(2.0 * bits[m] - 1.0, 1, TICKS, window=ref_taps) * 2.0**19
        reference = reference[first:last]
        column = 0 if m == 0 else 1
        rtl = np.array([by_period[p][column] for p in range(first, last)], dtype=float)
        inband = [f for f, _ in gen_pdm.MIC_TONES[m] if f < 8000.0]
        aliases = [OUT_RATE - f for f, _ in gen_pdm.MIC_TONES[m] if f >= 8000.0]
        got = fit(rtl, inband + aliases)
        ref = fit(reference, inband + aliases)
        for i, f in enumerate(inband):
            ref_flat = abs(np.sum(ref_taps * np.exp(-2j * np.pi * f * np.arange(len(ref_taps)) / (OUT_RATE * TICKS))))
            measured = 20 * np.log10(got[i][0] / ref[i][0] * ref_flat)
            designed = 20 * np.log10(chain_response(f))
            print(f"mic {m} {f:7.0f} Hz: gain {measured:+.4f} dB, designed {designed:+.4f} dB")
            if abs(measured - designed) > GAIN_TOLERANCE_DB:
                failures.append(f"mic {m} {f} Hz gain {measured:.4f} dB, designed {designed:.4f} dB")
            if not FLAT_LIMITS_DB[0] <= measured <= FLAT_LIMITS_DB[1]:
                failures.append(f"mic {m} {f} Hz outside passband limits: {measured:.4f} dB")
            if abs(ref_flat - 1.0) > 1e-4:
                failures.append(f"reference filter not flat at {f} Hz")
        for i, f in enumerate(aliases):
            source_amp = [a for g, a in gen_pdm.MIC_TONES[m] if abs(OUT_RATE - g - f) < 1e-6][0]
            level = 20 * np.log10(got[len(inband) + i][0] / (source_amp * 2.0**19))
            ref_level = 20 * np.log10(ref[len(inband) + i][0] / (source_amp * 2.0**19))
            designed = 20 * np.log10(chain_response(OUT_RATE - f))
            print(f"mic {m} alias at {f:7.0f} Hz: {level:.1f} dB, reference {ref_level:.1f} dB, designed {designed:.1f} dB")
            if level > ALIAS_LIMIT_DB or level > designed + ALIAS_MARGIN_DB:
                failures.append(f"mic {m} alias at {f} Hz only {level:.1f} dB down")
        # fixed latency: output period p follows the reference by a constant group delay
        delay_ticks = (5 * 19) / 2 + 4 + 5 * 20 + 11 * 40 - (TICKS - 1)
        f = inband[0]
        phase = (ref[0][1] - got[0][1]) % (2 * np.pi)
        measured_delay = phase / (2 * np.pi * f) * OUT_RATE
        print(f"mic {m} delay {measured_delay:.4f} samples, expected {delay_ticks / TICKS:.4f}")
        if abs(measured_delay - delay_ticks / TICKS) > DELAY_TOLERANCE:
            failures.append(f"mic {m} delay {measured_delay:.4f} samples")

    for line in failures[:20]:
        print("FAIL", line)
    if failures:
        print(f"test-pdm: {len(failures)} failures")
        return 1
    print("test-pdm: pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
