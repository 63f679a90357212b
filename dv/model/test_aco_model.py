#!/usr/bin/env python3
import argparse
import json
import os
import re
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import aco_analysis as analysis  # noqa: E402
import wci_aco_model as model  # noqa: E402

RATE = analysis.SAMPLE_RATE
TICK_RATE = analysis.TICK_RATE
CROSSOVER = 500.0
LEVEL_CASES = (
    ("linkwitz-riley", 1000.0, 4096, (-9.0, -20.0, -40.0, -60.0)),
    ("butterworth", 1000.0, 4096, (-9.0, -30.0, -60.0)),
    ("linkwitz-riley", 500.0, 4096, (-9.0, -20.0, -40.0, -60.0)),
    ("butterworth", 500.0, 4096, (-9.0, -60.0)),
    ("linkwitz-riley", 250.0, 4096, (-9.0, -40.0, -60.0)),
    ("linkwitz-riley", 500.0, 8192, (-3.0, -30.0)),
)
LEVEL_TOLERANCE_DB = 0.1
PATH_TOLERANCE = 2.0
SINAD_TARGET_DB = 80.0
SINAD_AMPLITUDE = 12288.0
SETTLE_SAMPLES = 400
MEASURE_SAMPLES = 1600


class Outcome:
    def __init__(self):
        self.failures = []
        self.figures = []
        self.passed = 0

    def check(self, condition, text, group="model"):
        print("%s [%s] %s" % ("PASS" if condition else "FAIL", group, text))
        if condition:
            self.passed += 1
        else:
            self.failures.append((group, text))

    def figure(self, text):
        self.figures.append(text)
        print("FIGURE %s" % text)


def settings(**changes):
    cfg = dict(model.RESET_CFG)
    cfg.update(enable=1, fade_shift=0)
    cfg.update(changes)
    return cfg


def crossover(kind="linkwitz-riley", corner=CROSSOVER):
    sos = analysis.design_crossover(kind, corner)
    return sos, analysis.quantize(sos)


def tone(amplitude, frequency, count, phase=0.0):
    values = np.round(amplitude * np.sin(2 * np.pi * frequency * np.arange(count) / RATE + phase))
    return np.clip(values, -(1 << 19), (1 << 19) - 1).astype(np.int64).tolist()


def flat_table(unit, gain):
    for k in range(model.GAIN_ENTRIES):
        unit.table_write(k, gain)


def outputs(samples):
    return np.array([item.s for item in samples], dtype=np.int64)


def phis(samples):
    return np.array([item.phi for item in samples], dtype=np.int64)


# reset values as the package gives them

def package_reset():
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "rtl", "pkg", "wci_aco_types.svh")
    with open(path) as handle:
        text = handle.read()

    def fields(name):
        body = re.search(name + r"\s*=\s*'\{(.*?)\};", text, re.S).group(1)
        values = {}
        for field, literal in re.findall(r"(\w+)\s*:\s*([^,\s]+)", body):
            if field.startswith("reserved"):
                continue
            if literal.strip() == "'0":
                values[field] = 0
                continue
            number = re.fullmatch(r"(\d+)?'s?([dhb])([0-9a-fA-F_]+)|(\d+)", literal.strip())
            if number is None:
                raise ValueError("cannot read the reset value %s of %s" % (literal, field))
            if number.group(4):
                values[field] = int(number.group(4))
            else:
                values[field] = int(number.group(3).replace("_", ""), {"d": 10, "h": 16, "b": 2}[number.group(2)])
        return values

    gain = re.search(r"ACO_GAIN_RESET\s*=\s*16'h([0-9a-fA-F]+)", text).group(1)
    return fields("ACO_CFG_RESET"), fields("ACO_SECTION_CFG_RESET"), int(gain, 16)


def registers(outcome):
    cfg_reset, section_reset, gain_reset = package_reset()
    outcome.check(cfg_reset == model.RESET_CFG, "register reset values agree with the package: %s" % cfg_reset)
    outcome.check([section_reset[name] for name in model.SECTION_FIELDS] == model.RESET_SECTION,
                  "section reset values agree with the package")
    unit = model.AcoModel()
    outcome.check(gain_reset == model.UNITY and unit.pending_gains == [gain_reset] * 32
                  and unit.active_gains == [gain_reset] * 32, "both gain copies reset to %d" % gain_reset)

    generator = np.random.default_rng(3)
    agree = True
    for _ in range(500):
        cfg = {"enable": int(generator.integers(2)), "fade_shift": int(generator.integers(16)),
               "attack_shift": int(generator.integers(16)), "release_shift": int(generator.integers(16)),
               "delay": int(generator.integers(256)), "ceiling": int(generator.integers(32768))}
        sections = [[int(value) for value in generator.integers(-(1 << 17), 1 << 17, 5)] for _ in range(2)]
        cfg_words, section_words = model.encode(cfg, sections)
        noise = [int(value) << 18 for value in generator.integers(0, 1 << 14, 10)]
        decoded = model.decode(cfg_words, [word | extra for word, extra in zip(section_words, noise)])
        agree &= decoded == (cfg, sections)
    outcome.check(agree, "register words decode to the fields they were built from, upper bits ignored")
    unit = model.AcoModel()
    errors = [unit.table_write(32, 100), unit.table_write(63, 100), unit.table_read(40)[1]]
    outcome.check(errors == [True, True, True] and not unit.written and unit.table_read(40)[0] == 0
                  and unit.table_write(31, 0x12345) is False and unit.table_read(31) == (0x2345, False),
                  "table entries 32 and above answer with an error and no effect, upper bits are dropped")

    # the log table and the delay example as the specification prints them
    printed = (0, 3, 6, 8, 11, 13, 16, 18, 21, 23, 25, 27, 29, 31, 34, 35, 37, 39, 41, 43, 45, 47, 48, 50, 52, 53,
               55, 56, 58, 60, 61, 63)
    outcome.check(model.LOG_TABLE == printed, "log table T[k] as printed")
    outcome.check(model.fixed_delay(80) == 245 and model.fixed_delay(80, 3) == 245 + 12000
                  and max(model.fixed_delay(phase) for phase in range(4000)) == 275,
                  "fixed delay of 245 cycles for a handover at c = 80, at most 275")

    cfg, sections = model.decode([0x05A4_0601 | 0x0000_F0FE, 0xFFFF_8123], [0x0001_0000, 0x3FFFF, 0x20000, 0x1FFFF,
                                                                            0, 0, 0, 0, 0, 1])
    outcome.check(cfg == {"enable": 1, "fade_shift": 6, "attack_shift": 4, "release_shift": 10, "delay": 5,
                          "ceiling": 0x0123} and sections == [[65536, -1, -131072, 131071, 0], [0, 0, 0, 0, 1]],
                  "field positions of the register words")


# analysis self-checks, so that each measurement is shown to be able to fail

def analysis_checks(outcome):
    for kind, corner in (("linkwitz-riley", -6.02), ("butterworth", -3.01)):
        sos, sections = crossover(kind)
        deviation = analysis.crossover_deviation(sections, sos, 20.0, 4000.0)
        at_corner = analysis.response_db(sections, CROSSOVER)
        outcome.figure("%s: quantized sections %s, largest deviation %.4f dB from 20 Hz to 4 kHz, %.3f dB at %g Hz"
                       % (kind, sections, deviation, at_corner, CROSSOVER))
        outcome.check(deviation < 0.05, "%s quantized to Q2.16 stays within 0.05 dB of the design" % kind, "analysis")
        outcome.check(abs(at_corner - corner) < 0.05, "%s is %.2f dB at the crossover" % (kind, corner), "analysis")
    sos, sections = crossover()
    coarse = [[value >> 6 << 6 for value in section] for section in sections]
    outcome.check(analysis.crossover_deviation(coarse, sos, 20.0, 4000.0) > 0.05,
                  "coefficients cut to Q2.10 fail the response check", "analysis")

    stopband = analysis.receiver_stopband()
    outcome.figure("receiver: stop band at most %.1f dB, delay %.1f samples" % (stopband, analysis.receiver_delay()))
    outcome.check(stopband < -110.0, "receiver stop bands are below -110 dB", "analysis")

    count = 4096
    index = np.arange(count)
    generator = np.random.default_rng(2)
    for frequency in (500.0, 513.7):
        clean = 20000 * np.sin(2 * np.pi * frequency * index / RATE)
        noisy = clean + generator.normal(0, 0.5, count)
        band = 1900.0 - 29 * RATE / count
        expected = 10 * np.log10(20000.0 ** 2 / 2 / 0.25 * (RATE / 2) / band)
        measured = analysis.sinad(noisy, frequency)
        outcome.figure("SINAD of a %g Hz tone in white noise: %.2f dB, %.2f dB expected" % (frequency, measured,
                                                                                              expected))
        outcome.check(abs(measured - expected) < 1.0, "SINAD of a %g Hz tone in known noise" % frequency, "analysis")
    clean = 20000 * np.sin(2 * np.pi * 500 * index / RATE)
    spurious = clean + 20000 * 10 ** (-70 / 20.0) * np.sin(2 * np.pi * 1300 * index / RATE)
    outcome.check(analysis.sinad(spurious, 500.0) < SINAD_TARGET_DB, "a spur at -70 dB fails the SINAD target",
                  "analysis")
    outcome.check(abs(analysis.tone_level(clean[:1000] + 300, 500.0, RATE) - 20000) < 1e-6,
                  "tone level of a known tone", "analysis")

    ramp = np.concatenate([np.zeros(10), np.full(10, 1000.0)])
    largest, allowance = analysis.fade_check(ramp, np.full(20, 1000.0), 6)
    outcome.check(largest > allowance, "a jump to full level fails the fade check", "analysis")


# steady-state tone levels against the double-precision path, in dB of the feedback level F at x_m

def level_error(kind, corner, gain, level, frequency):
    _, sections = crossover(kind, corner)
    target = model.FULL_SCALE * 10 ** (level / 20.0)
    scale = abs(analysis.response(sections, np.array([frequency]))[0]) / 16 * gain / 4096 * model.CIC_GAIN
    x = tone(target / scale, frequency, SETTLE_SAMPLES + MEASURE_SAMPLES, 0.3)
    unit = model.AcoModel()
    flat_table(unit, gain)
    samples = unit.run(x, settings(delay=3), sections)
    _, _, xm = model.stream(samples)
    reference = analysis.float_interpolate(analysis.float_path(x, sections, 3, gain))
    window = slice(SETTLE_SAMPLES * 80, None)
    measured = analysis.level_db(xm[window], frequency, TICK_RATE, model.FULL_SCALE)
    expected = analysis.level_db(reference[window], frequency, TICK_RATE, model.FULL_SCALE)
    events = any(item.clip or item.overflow or item.overload for item in samples[SETTLE_SAMPLES:])
    return measured, expected, float(np.max(np.abs(xm[window] - reference[window]))), events


def levels(outcome):
    worst = 0.0
    worst_path = 0.0
    count = 0
    for kind, corner, gain, steps in LEVEL_CASES:
        for frequency in np.round(np.geomspace(125.0, corner, 5)):
            for level in steps:
                measured, expected, path_error, events = level_error(kind, corner, gain, level, frequency)
                error = measured - expected
                worst = max(worst, abs(error))
                worst_path = max(worst_path, path_error)
                count += 1
                if abs(error) > LEVEL_TOLERANCE_DB or abs(expected - level) > 0.5 or events:
                    outcome.check(False, "%s %g Hz gain %d, %g Hz at %g dB: model %.3f dB, double precision %.3f dB%s"
                                  % (kind, corner, gain, frequency, level, measured, expected,
                                     ", with an event" if events else ""), "target")
    outcome.figure("tone levels: %d tones, largest difference %.4f dB, largest x_m difference %.2f LSB"
                   % (count, worst, worst_path))
    outcome.check(worst <= LEVEL_TOLERANCE_DB, "x_m tone levels from 125 Hz to the crossover, down to -60 dB, within "
                  "%.1f dB of the double-precision path" % LEVEL_TOLERANCE_DB, "target")
    outcome.check(worst_path <= PATH_TOLERANCE, "x_m within %g LSB of the double-precision path sample by sample"
                  % PATH_TOLERANCE)

    # the level check must see a gain table that is off by 0.2 dB
    _, sections = crossover()
    x = tone(100000, 250.0, SETTLE_SAMPLES + MEASURE_SAMPLES)
    unit = model.AcoModel()
    flat_table(unit, round(4096 * 10 ** (0.2 / 20)))
    _, _, xm = model.stream(unit.run(x, settings(), sections))
    reference = analysis.float_interpolate(analysis.float_path(x, sections, 0, 4096))
    window = slice(SETTLE_SAMPLES * 80, None)
    error = analysis.level_db(xm[window], 250.0, TICK_RATE, 1.0) - analysis.level_db(reference[window], 250.0,
                                                                                      TICK_RATE, 1.0)
    outcome.check(abs(error) > LEVEL_TOLERANCE_DB, "a 0.2 dB gain error fails the level check (%.3f dB)" % error,
                  "analysis")


# random input through the whole path, sample by sample

def random_path(outcome):
    _, sections = crossover()
    generator = np.random.default_rng(11)
    noise = generator.normal(0, 60000, 3000)
    x = np.clip(np.round(np.convolve(noise, np.ones(4) / 2, "same")), -(1 << 19), (1 << 19) - 1).astype(np.int64)
    for delay in (0, 37):
        unit = model.AcoModel()
        samples = unit.run(x.tolist(), settings(delay=delay), sections)
        reference = analysis.float_path(x, sections, delay, 4096)
        start = delay + 1
        error = float(np.max(np.abs(outputs(samples)[start:] - reference[start:])))
        outcome.figure("random input, delay %d: largest output difference %.2f LSB" % (delay, error))
        outcome.check(error <= PATH_TOLERANCE, "output follows the double-precision path delayed by %d samples" % delay)
        late = analysis.float_path(x, sections, delay + 1, 4096)
        outcome.check(float(np.max(np.abs(outputs(samples)[start:] - late[start:]))) > 10 * PATH_TOLERANCE,
                      "a path one sample later does not match (delay %d)" % delay, "analysis")


# modulator quality

def output_quality(outcome):
    _, sections = crossover()
    count = 600 + 4096 + 200
    reference_scale = analysis.tone_level(
        analysis.float_interpolate(analysis.float_path(tone(100000, 500.0, 800), sections))[400 * 80:],
        500.0, TICK_RATE) / 100000
    x = tone(SINAD_AMPLITUDE / reference_scale, 500.0, count)
    unit = model.AcoModel()
    started = time.time()
    samples = unit.run(x, settings(), sections)
    elapsed = time.time() - started
    bits, en, xm = model.stream(samples)
    outcome.check(bool(np.all(bits <= en)) and bool(np.all(en == 1)), "rcv_en_o is high from the first take")
    mismatches, peak1, peak2 = analysis.modulator_mismatches(xm, bits)
    outcome.check(mismatches == 0, "every bit follows from x_m by the integrator sums (%d mismatches, |M1| %d, "
                  "|M2| %d)" % (mismatches, peak1, peak2))
    flipped = bits.copy()
    flipped[len(flipped) // 2] ^= 1
    outcome.check(analysis.modulator_mismatches(xm, flipped)[0] > 0, "one flipped bit breaks the integrator sums",
                  "analysis")
    decimated = analysis.receiver(bits)
    start = 600
    segment = decimated[start:start + 4096]
    result = analysis.sinad(segment, 500.0)
    amplitude = analysis.tone_level(xm[start * 80:], 500.0, TICK_RATE)
    received = analysis.tone_level(segment, 500.0, RATE)
    outcome.figure("500 Hz at x_m amplitude %.0f: SINAD %.1f dB in 100 Hz to 2 kHz, received amplitude %.0f, "
                   "%.2f s for %d samples" % (amplitude, result, received, elapsed, count))
    outcome.check(abs(amplitude - SINAD_AMPLITUDE) < 12.0, "x_m amplitude is 12288 for the SINAD tone")
    outcome.check(abs(20 * np.log10(received / amplitude)) < 0.1, "the received tone has the level of x_m")
    outcome.check(result >= SINAD_TARGET_DB, "SINAD of the bit stream is at least %g dB" % SINAD_TARGET_DB, "target")

    # a first-order stand-in for the modulator must fall short of the target
    accumulator = 0
    crude = np.empty(len(xm), dtype=np.int8)
    for index, value in enumerate(xm.tolist()):
        bit = 1 if accumulator >= 0 else 0
        accumulator += value - (model.FULL_SCALE if bit else -model.FULL_SCALE)
        crude[index] = bit
    crude_result = analysis.sinad(analysis.receiver(crude)[start:start + 4096], 500.0)
    outcome.check(crude_result < SINAD_TARGET_DB, "a first-order modulator fails the SINAD check (%.1f dB)"
                  % crude_result, "analysis")


# enable and fill

def enable_fill(outcome):
    _, sections = crossover()
    x = tone(200000, 300.0, 600)
    for delay in (0, 1, 2, 17, 255):
        for fade_shift in (0, 3):
            unit = model.AcoModel()
            count = delay + 2 + (1 << fade_shift) + 20
            samples = unit.run(x[:count], settings(delay=delay, fade_shift=fade_shift), sections)
            phi = phis(samples)
            first_phi = int(np.argmax(phi > 0)) + 1
            en = np.array([item.en[0] for item in samples])
            first_en = int(np.argmax(en > 0)) + 1
            expected = analysis.fade_steps(delay, fade_shift, count)
            silent = all(item.s == 0 for item in samples[:delay + 1]) and not any(
                item.bits.any() or item.en.any() for item in samples[:delay])
            outcome.check(first_phi == delay + 2 and first_en == delay + 1 and np.array_equal(phi, expected)
                          and silent and all(item.en.all() == item.en.any() for item in samples),
                          "delay %d fade %d: first phi > 0 at new sample %d, rcv_en_o from sample %d, silent fill"
                          % (delay, fade_shift, first_phi, first_en))
            states = [item.state for item in samples]
            outcome.check(states[:delay + 1] == [model.FILL] * (delay + 1)
                          and set(states[delay + 1:delay + 1 + (1 << fade_shift)]) == {model.FADE_IN}
                          and set(states[delay + 1 + (1 << fade_shift):]) == {model.ON},
                          "delay %d fade %d: states FILL, FADE_IN, ON" % (delay, fade_shift))

    # off until the first sample with enable, nothing clocked
    unit = model.AcoModel()
    idle = unit.run(x[:5], settings(enable=0), sections)
    outcome.check(all(not item.take and item.state == model.OFF and item.s == 0 for item in idle),
                  "no take while ENABLE is 0 from reset")
    outcome.check(unit.state == model.OFF and unit.ram == [None] * model.DELAY_DEPTH,
                  "nothing is processed while off")

    # a short enable leaves the pins low and returns to off at once
    unit = model.AcoModel()
    samples = unit.run(x[:3], settings(delay=10), sections) + unit.run(x[3:6], settings(delay=10, enable=0), sections)
    outcome.check([item.take for item in samples] == [True] * 3 + [False] * 3
                  and not any(item.en.any() for item in samples), "ENABLE cleared during the fill with the pins low "
                  "goes straight to OFF")


# fades and setting changes

def fade_case(outcome, fade_shift, amplitude):
    _, sections = crossover()
    count_in = 1 << min(fade_shift, 12)
    delay = 5
    x = tone(amplitude, 200.0, 2 * count_in + delay + 60)
    unit = model.AcoModel()
    on_length = delay + 1 + count_in + 40
    samples = unit.run(x[:on_length], settings(delay=delay, fade_shift=fade_shift), sections)
    off = unit.run(x[on_length:on_length + count_in + 6], settings(delay=delay, fade_shift=fade_shift, enable=0),
                   sections)
    reference = analysis.float_path(x, sections, delay)
    rise = phis(samples)
    fall = phis(off)
    outcome.check(np.array_equal(rise, analysis.fade_steps(delay, fade_shift, on_length)),
                  "fade %d: fade-in steps of %d" % (fade_shift, 1 << (12 - min(fade_shift, 12))))
    outcome.check(np.array_equal(fall[:count_in], analysis.fade_out_steps(4096, fade_shift, count_in))
                  and fall[count_in - 1] == 0, "fade %d: fade-out to zero in %d samples" % (fade_shift, count_in))
    states = [item.state for item in off]
    flush = states[count_in:count_in + 3]
    en = [int(item.en[0]) for item in off]
    outcome.check(set(states[:count_in]) == {model.FADE_OUT} and flush == [model.FLUSH] * 3
                  and states[count_in + 3:] == [model.OFF] * 3 and en == [1] * (count_in + 2) + [0] * 4
                  and [item.s for item in off[count_in - 1:count_in + 3]] == [0] * 4
                  and [item.take for item in off] == [True] * (count_in + 3) + [False] * 3,
                  "fade %d: bottom, three flush samples, rcv_en_o falls at the third, then OFF" % fade_shift)
    settled_bits = off[count_in + 1].bits
    last = off[count_in + 2].xm
    outcome.check(not off[count_in + 2].bits.any() and off[count_in + 2].overload == 0 and np.all(last[1:] == last[1]),
                  "fade %d: rcv_data_o is low from the fall (flush bits %d ones)" % (fade_shift, settled_bits.sum()))

    output = np.concatenate([outputs(samples), outputs(off)])
    window = slice(delay, on_length + count_in)
    largest, allowance = analysis.fade_check(output[window], reference[window], fade_shift, PATH_TOLERANCE)
    return largest, allowance


def fades(outcome):
    for fade_shift in (0, 4, 6, 12, 15):
        largest, allowance = fade_case(outcome, fade_shift, 250000)
        outcome.figure("fade %d: largest output step %.0f, allowance %.0f" % (fade_shift, largest, allowance))
        outcome.check(largest <= allowance, "fade %d: no output step beyond the fade's own step" % fade_shift,
                      "target")

    # an instant fade checked against the allowance of a slow one must fail
    x = [300000] * 300
    unit = model.AcoModel()
    output = outputs(unit.run(x, settings(), model.reset_sections()))
    reference = analysis.float_path([300000] * 600, model.reset_sections())[300:]
    largest, allowance = analysis.fade_check(output, reference, 6, PATH_TOLERANCE)
    outcome.check(largest > allowance, "a switch-on without fade fails the check of FADE_SHIFT 6", "analysis")


def changes(outcome):
    _, sections = crossover()
    x = tone(150000, 200.0, 3000)
    fade_shift = 3
    count = 1 << fade_shift

    # a new delay fades out, loads at the bottom, refills and fades in, rcv_en_o stays high
    unit = model.AcoModel()
    first = unit.run(x[:60], settings(delay=4, fade_shift=fade_shift), sections)
    second = unit.run(x[60:140], settings(delay=9, fade_shift=fade_shift), sections)
    phi = phis(second)
    expected = np.concatenate([analysis.fade_out_steps(4096, fade_shift, count),
                               analysis.fade_steps(9, fade_shift, len(second) - count)])
    outcome.check(first[-1].state == model.ON and first[-1].settled and np.array_equal(phi, expected)
                  and all(item.en.all() for item in second) and unit.delay == 9,
                  "a committed delay change fades out, refills 10 samples and fades in with rcv_en_o high")
    reference = analysis.float_path(x, sections, 9)
    tail = outputs(second)[count + 9 + count + 1:]
    outcome.check(float(np.max(np.abs(tail - reference[60 + count + 9 + count + 1:140]))) <= PATH_TOLERANCE,
                  "after the change the output follows the path delayed by 9")

    # a table write only swaps after a commit, and only at the bottom
    unit = model.AcoModel()
    cfg = settings(fade_shift=fade_shift)
    unit.run(x[:30], cfg, sections)
    flat_table(unit, 2048)
    held = unit.run(x[30:60], cfg, sections)
    outcome.check(all(item.phi == 4096 and item.settled for item in held) and unit.active_gains[0] == 4096,
                  "a table write without a commit changes nothing")
    unit.commit()
    swapped = unit.run(x[60:120], cfg, sections)
    phi = phis(swapped)
    expected = np.concatenate([analysis.fade_out_steps(4096, fade_shift, count),
                               analysis.fade_steps(0, fade_shift, len(swapped) - count)])
    reference = analysis.float_path(x, sections, 0, 2048)
    tail = outputs(swapped)[2 * count + 1:]
    outcome.check(np.array_equal(phi, expected) and not swapped[0].settled and swapped[-1].settled
                  and float(np.max(np.abs(tail - reference[60 + 2 * count + 1:120]))) <= PATH_TOLERANCE,
                  "a committed table write fades out, swaps at the bottom and fades in at half gain")
    unit.commit()
    again = unit.run(x[120:140], cfg, sections)
    outcome.check(all(item.phi == 4096 for item in again), "a commit without a table write swaps nothing")

    # a change during the fill restarts the count
    unit = model.AcoModel()
    filling = unit.run(x[:6], settings(delay=20, fade_shift=fade_shift), sections)
    restarted = unit.run(x[6:60], settings(delay=12, fade_shift=fade_shift), sections)
    outcome.check(not phis(filling).any() and np.array_equal(phis(restarted), analysis.fade_steps(12, fade_shift, 54)),
                  "a delay change in the fill restarts the count at the next handover")

    # a fade-in interrupted by ENABLE 0 fades down from where it was
    unit = model.AcoModel()
    rising = unit.run(x[:5], settings(delay=2, fade_shift=fade_shift), sections)
    falling = unit.run(x[5:12], settings(delay=2, fade_shift=fade_shift, enable=0), sections)
    top = rising[-1].phi
    outcome.check(top == 2 * 512 and phis(falling)[:2].tolist() == [512, 0]
                  and [item.state for item in falling] == [model.FADE_OUT] * 2 + [model.FLUSH] * 3 + [model.OFF] * 2,
                  "ENABLE 0 during the fade-in fades down from phi %d" % top)

    # at the bottom with ENABLE 1 again the unit refills without a flush
    unit = model.AcoModel()
    unit.run(x[:20], settings(fade_shift=fade_shift), sections)
    dip = unit.run(x[20:21], settings(fade_shift=fade_shift, enable=0), sections)
    back = unit.run(x[21:40], settings(fade_shift=fade_shift), sections)
    outcome.check(dip[0].state == model.FADE_OUT and phis(back).tolist()[:count] == analysis.fade_out_steps(
        4096 - 512, fade_shift, count).tolist()[:count] and all(item.en.all() for item in back),
        "a fade-out already begun runs to the bottom even when ENABLE returns")

    # the load is made at the handover after the bottom, from the blocks as they are then
    unit = model.AcoModel()
    unit.run(x[:20], settings(delay=4, fade_shift=fade_shift), sections)
    down = unit.run(x[20:20 + count], settings(delay=9, fade_shift=fade_shift), sections)
    kept = unit.delay
    refill = unit.run(x[20 + count:80], settings(delay=12, fade_shift=fade_shift), sections)
    outcome.check(down[-1].phi == 0 and kept == 4 and np.array_equal(
        phis(refill), analysis.fade_steps(12, fade_shift, len(refill))) and unit.delay == 12,
        "the bottom keeps the applied delay and the next handover loads the delay committed then")

    # a load takes the whole pending table and clears the written flag
    unit = model.AcoModel()
    unit.run(x[:20], settings(fade_shift=fade_shift), sections)
    flat_table(unit, 2048)
    unit.run(x[20:40], settings(delay=2, fade_shift=fade_shift), sections)
    unit.commit()
    after = unit.run(x[40:60], settings(delay=2, fade_shift=fade_shift), sections)
    outcome.check(unit.active_gains == [2048] * 32 and all(item.phi == 4096 for item in after),
                  "an uncommitted table write goes with another change, and its later commit swaps nothing")

    # a commit while off is not seen, the enable loads the pending table anyway
    unit = model.AcoModel()
    flat_table(unit, 3000)
    unit.commit()
    outcome.check(unit.written and not unit.swap_pending, "a commit while OFF is not seen")
    unit.run(x[:10], settings(fade_shift=fade_shift), sections)
    outcome.check(unit.active_gains == [3000] * 32 and not unit.written, "the enable loads the pending table")

    # the refill reads zero, not the old words, so loud old words raise no clip event
    unit = model.AcoModel()
    loud = tone(400000, 300.0, 300)
    before = unit.run(loud, settings(ceiling=200), model.reset_sections())
    quiet = unit.run([0] * 150, settings(delay=100, ceiling=200), model.reset_sections())
    refill = [item for item in quiet if item.state == model.FILL]
    outcome.check(len(refill) == 101 and not any(item.clip for item in refill)
                  and sum(item.clip for item in before[-100:]) > 50 and unit.unknown_reads == 0,
                  "a refill reads zero for the words of the old fill (no clip in %d fill samples)" % len(refill))

    # ENABLE 0 in a refill with rcv_en_o high flushes before OFF
    unit = model.AcoModel()
    unit.run(x[:20], settings(fade_shift=fade_shift), sections)
    unit.run(x[20:20 + count], settings(delay=30, fade_shift=fade_shift), sections)
    ending = unit.run(x[20 + count:40 + count], settings(delay=30, fade_shift=fade_shift, enable=0), sections)
    outcome.check([item.state for item in ending[:5]] == [model.FLUSH] * 3 + [model.OFF] * 2
                  and [int(item.en[0]) for item in ending[:4]] == [1, 1, 0, 0],
                  "ENABLE 0 in a refill with rcv_en_o high flushes three samples, then OFF")

    # a crossover change takes the same path, events of a saturating section
    loud = [[131071, 0, 0, 0, 0], list(model.RESET_SECTION)]
    unit = model.AcoModel()
    unit.run(x[:10], settings(), sections)
    hot = unit.run([400000] * 6, settings(), loud)
    outcome.check(hot[0].state == model.FADE_OUT and not hot[0].overflow and hot[1].state == model.FILL
                  and all(item.overflow for item in hot[1:]),
                  "a new section applies at the bottom and the saturating section raises OVERFLOW")


def ceiling(outcome):
    unit = model.AcoModel()
    x = tone(300000, 200.0, 400)
    samples = unit.run(x, settings(ceiling=1000), model.reset_sections())
    values = outputs(samples)
    clipped = [item.clip for item in samples]
    reference = analysis.float_path(x, model.reset_sections())
    outcome.check(int(np.max(np.abs(values))) == 1000 and any(clipped)
                  and all(clip == (abs(expected) > 1000.5) for clip, expected in zip(clipped[2:], reference[2:])
                          if abs(abs(expected) - 1000.5) > 1),
                  "outputs clip at the ceiling, with a clip event exactly where the level passes it")


# detector and gain table against a double-precision detector, from the output of a pass-through path

def dynamics(outcome):
    table = [8192 - 200 * k for k in range(32)]
    slope = 200
    levels = (3000, 20000, 60, 800, 16000, 200)
    x = [level * 16 * sign for level in levels for sign in (1, -1) for _ in range(200)]
    worst = 0.0
    for attack_shift, release_shift in ((4, 8), (0, 10), (2, 5)):
        unit = model.AcoModel()
        for k, value in enumerate(table):
            unit.table_write(k, value)
        cfg = settings(attack_shift=attack_shift, release_shift=release_shift)
        samples = unit.run(x, cfg, model.reset_sections())
        words = np.array(x) // 16
        expected = analysis.float_gain(words, table, attack_shift, release_shift)

        # the log table truncates the mantissa to five bits, up to 3.4 steps of L below the exact log
        allowance = np.abs(words) * (slope * 3.5 / 32 + 1) / 4096 + 1
        error = np.abs(outputs(samples)[1:] - words[1:] * expected[1:] / 4096)
        worst = max(worst, float(np.max(error / allowance[1:])))
        if np.any(error > allowance[1:]):
            index = int(np.argmax(error - allowance[1:])) + 1
            outcome.check(False, "attack %d release %d: sample %d output %d, %.1f expected" % (
                attack_shift, release_shift, index, samples[index].s, words[index] * expected[index] / 4096))
    outcome.figure("gain table and detector: largest error %.2f of the allowance" % worst)
    outcome.check(worst <= 1.0, "a sloped gain table with three detector settings follows the double-precision "
                  "detector")

    # a second section that saturates raises OVERFLOW exactly where its exact output leaves the range
    for index, loud in ((0, [[120000, 0, 0, 0, 0], list(model.RESET_SECTION)]),
                        (1, [list(model.RESET_SECTION), [120000, 0, 0, 0, 0]])):
        x = tone(400000, 300.0, 300)
        unit = model.AcoModel()
        samples = unit.run(x, settings(), loud)
        exact = np.abs(np.array(x) * 120000 / 65536.0)
        decided = np.abs(exact - (1 << 19)) > 1
        flags = np.array([item.overflow for item in samples])
        outcome.check(bool(np.all(flags[decided] == (exact[decided] > (1 << 19)))) and flags.any(),
                      "section %d raises OVERFLOW exactly when it saturates" % (index + 1))


# modulator bounds

def bounds(outcome):
    peaks = []
    events = 0
    frequencies = (20.0, 100.0, 500.0, 1000.0, 2000.0, 4000.0)
    for frequency in frequencies:
        unit = model.AcoModel()
        flat_table(unit, 4096)
        x = tone(model.STABLE_RANGE / model.CIC_GAIN * 16 * 1.05, frequency, 1000)
        samples = unit.run(x, settings(), model.reset_sections())
        events += sum(item.overload for item in samples)
        peaks.append((unit.peak_m1, unit.peak_m2))
    for level in (model.STABLE_RANGE, -model.STABLE_RANGE):
        unit = model.AcoModel()
        x = [int(level / model.CIC_GAIN * 16) + (1 if level > 0 else -1) * 64] * 400 + [0] * 100 + [-int(
            level / model.CIC_GAIN * 16)] * 400
        samples = unit.run(x, settings(), model.reset_sections())
        events += sum(item.overload for item in samples)
        peaks.append((unit.peak_m1, unit.peak_m2))
    unit = model.AcoModel()
    generator = np.random.default_rng(5)
    x = generator.integers(-(1 << 19), 1 << 19, 2000).tolist()
    samples = unit.run(x, settings(), model.reset_sections())
    events += sum(item.overload for item in samples)
    peaks.append((unit.peak_m1, unit.peak_m2))
    _, _, xm = model.stream(samples)
    peak1 = max(peak[0] for peak in peaks)
    peak2 = max(peak[1] for peak in peaks)
    outcome.figure("modulator at the stable range: largest |M1| %d of %d, |M2| %d of %d, x_m reaches %d"
                   % (peak1, model.M1_BOUND, peak2, model.M2_BOUND, int(np.max(np.abs(xm)))))
    outcome.check(events == 0 and peak1 < model.M1_BOUND and peak2 < model.M2_BOUND and int(np.max(np.abs(xm)))
                  == model.STABLE_RANGE, "no overload for inputs up to and at the stable range", "target")

    # beyond the stable range the bound is reached and both integrators clear
    unit = model.AcoModel()
    bits, overload = unit.modulate([32767] * 4000)
    outcome.check(overload > 0 and abs(unit.m1) < model.M1_BOUND, "a constant input of 32767 reaches a bound "
                  "(%d overload events in 4000 ticks)" % overload, "analysis")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out")
    args = parser.parse_args()
    started = time.time()
    outcome = Outcome()
    for step in (registers, analysis_checks, levels, random_path, output_quality, enable_fill, fades, changes,
                 ceiling, dynamics, bounds):
        begun = time.time()
        step(outcome)
        print("%s: %.1f s" % (step.__name__, time.time() - begun))
    elapsed = time.time() - started
    outcome.figure("run time %.1f s" % elapsed)
    if args.out:
        os.makedirs(args.out, exist_ok=True)
        with open(os.path.join(args.out, "figures.json"), "w") as handle:
            json.dump({"figures": outcome.figures, "failures": outcome.failures}, handle, indent=1)
    for group in ("model", "target", "analysis"):
        failed = [text for kind, text in outcome.failures if kind == group]
        print("%s checks: %s" % (group, "all passed" if not failed else "%d failed" % len(failed)))
        for text in failed:
            print("  FAIL %s" % text)
    print("%d checks passed and %d failed" % (outcome.passed, len(outcome.failures)))
    print("%s test-aco-model" % ("FAIL" if outcome.failures else "PASS"))
    sys.exit(1 if outcome.failures else 0)


if __name__ == "__main__":
    main()
