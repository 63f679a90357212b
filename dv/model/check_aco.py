"""Acoustic output checks of the top-level tests, called from check_top.py."""

import bisect
import copy
import os

import numpy as np
from scipy import signal

import wci_regs as regs

import aco_analysis as analysis
import wci_aco_model as aco_model

TICK_CYCLES = 50
SAMPLE_CYCLES = 4000
TICKS = aco_model.TICKS_PER_SAMPLE
# take rule and fixed delay of the interface specification (Acoustic output, section Timing)
TAKE_AFTER = 26
TAKE_LATEST = 75
FIRST_BIT_CYCLES = 200
SCHEDULE = 26
CLIP_EVENT = 24
OVERFLOW_EVENTS = (9, 14)
TABLE_REQUEST_CYCLES = 2
# the receiver output of an idle modulator moves by a few LSB from one sample to the next
RECEIVER_NOISE = 8.0
LEVEL_TOLERANCE_DB = 0.1
SINAD_TARGET_DB = 80.0
STATUS_CLIP = 0xFFFF
STATUS_OVERFLOW = 1 << 16
STATUS_OVERLOAD = 1 << 17
STATUS_OUTPUT_ON = 1 << 18
STATUS_SETTLED = 1 << 19
UNIT_ACO = 12
UNIT_NAMES = {2: "fft", 4: "feat", 5: "tree"}


class Recorder(aco_model.AcoModel):
    """The unit model, keeping the delayed sample and the gain of the last sample for the fade reference."""

    def gain(self, d, cfg):
        g = super().gain(d, cfg)
        self.trace = (d, g)
        return g


class Tick:
    __slots__ = ("cycle", "en", "data", "xm")

    def __init__(self, cycle, en, data, xm):
        self.cycle = cycle
        self.en = en
        self.data = data
        self.xm = xm


def parse_rcv(path):
    """PDM ticks of the receiver log, each with the pins half a period after it and x_m in its cycle."""
    ticks = []
    offsets = {}
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if len(parts) < 2:
                continue
            if parts[1] == "T":
                start, count = int(parts[0]), int(parts[2])
                en, data = int(parts[3], 16), int(parts[4], 16)
                # the x_m field is printed at the width of a whole group
                xm = parts[5][len(parts[5]) - 4 * count:] if len(parts) > 5 else None
                for i in range(count):
                    value = None
                    if xm is not None:
                        value = int(xm[4 * i:4 * i + 4], 16)
                        value -= (value >> 15) << 16
                    shift = count - 1 - i
                    ticks.append(Tick(start + TICK_CYCLES * i, en >> shift & 1, data >> shift & 1, value))
            elif parts[1] == "END":
                for field in parts[5:]:
                    offset, _, times = field.partition(":")
                    offsets[int(offset)] = int(times)
    return ticks, offsets


def cfg_words(value):
    return [value >> (32 * k) & 0xFFFFFFFF for k in range(2)]


def section_words(first, second):
    return [section >> (32 * k) & 0xFFFFFFFF for section in (first, second) for k in range(5)]


class Shadow:
    """ACO blocks written over APB, committed at every commit, for comparison with the nets."""

    def __init__(self, build):
        self.block = regs.RegBlock("aco", build)
        self.bases = [regs.REG_BLOCK_BASE + regs.REG_BLOCK_STRIDE * regs.LATER_BLOCKS[name]
                      for name in ("aco", "aco_section1", "aco_section2")]
        self.reset()

    def reset(self):
        self.shadow = cfg_words(self.block.reset) + [65536, 0, 0, 0, 0] * 2
        self.committed = list(self.shadow)

    def write(self, addr, data, strobe):
        for block, base in enumerate(self.bases):
            words = 2 if block == 0 else 5
            if base <= addr < base + 4 * words:
                index = (0 if block == 0 else 2 + 5 * (block - 1)) + (addr - base) // 4
                mask = sum(0xFF << (8 * byte) for byte in range(4) if strobe >> byte & 1)
                self.shadow[index] = (self.shadow[index] & ~mask) | (data & mask)

    def commit(self):
        self.committed = list(self.shadow)

    def decoded(self):
        return aco_model.decode(self.committed[:2], [word & 0x3FFFF for word in self.committed[2:]])


class AcoCheck:
    def __init__(self, checker, results):
        self.checker = checker
        self.results = results
        self.setup = checker.setup.get("aco", {"checks": []})
        self.names = set(self.setup["checks"])
        self.ticks, self.offsets = parse_rcv(os.path.join(checker.folder, "rcv.log"))
        self.tick_cycles = [tick.cycle for tick in self.ticks]
        self.marks = {fields[0]: cycle for cycle, tag, fields in checker.events if tag == "MARK"}
        self.stats = {}

    def count(self, name, amount=1):
        self.stats[name] = self.stats.get(name, 0) + amount

    def fail(self, message):
        self.results.fail("aco", message)

    def expect(self, condition, message):
        return self.results.expect("aco", condition, message)

    def tick_at_or_after(self, cycle):
        return bisect.bisect_left(self.tick_cycles, cycle)

    # replay of the handovers, commits and table writes through the unit model

    def events(self):
        merged = []
        for cycle, tag, fields in self.checker.events:
            if tag == "RST":
                merged.append((cycle, 0, "release" if fields[0] == "1" else "reset", None))
            elif tag == "ACOTAB" and fields[1] == "1" and fields[4] == "0":
                # a write reaches the pending copy at the edge that ends its ack cycle
                merged.append((cycle + 1, 1, "table", (int(fields[0]), int(fields[2], 16))))
            elif tag == "ACOTAB":
                merged.append((cycle, 1, "access", int(fields[0])))
            elif tag == "ACOCFG":
                merged.append((cycle, 3, "cfg", (int(fields[0], 16), int(fields[1], 16), int(fields[2], 16))))
            elif tag == "COMMIT":
                # the nets show the committed values from the commit cycle on
                merged.append((cycle, 2, "commit", None))
            elif tag == "ACO":
                merged.append((cycle, 4, "sample", int(fields[0])))
            elif tag == "READ" and int(fields[0], 16) in (regs.ADDR["ACO_STATUS"], regs.ADDR["IRQ_STATUS"]):
                # a register read returns the contents of its decode cycle, two cycles before the log
                merged.append((cycle - 2, 5, "read", (int(fields[0], 16), int(fields[1], 16))))
        for cycle, kind, addr, data, strobe, error, _ in self.checker.apb:
            if kind != "w" or error:
                continue
            if addr == regs.ADDR["CLEAR"] and strobe & 1 and data & regs.CLEAR_ACOUSTIC:
                merged.append((cycle - 1, 6, "clear", None))
            elif addr == regs.ADDR["IRQ_STATUS"] and strobe >> 1 & 1 and data >> regs.IRQ_ACO_OVERLOAD & 1:
                merged.append((cycle - 1, 6, "irq_clear", None))
            elif addr < 0x1000:
                merged.append((cycle, 1, "register", (addr, data, strobe)))
        merged.sort(key=lambda item: (item[0], item[1]))
        return merged

    def replay(self):
        self.samples = []
        self.models = []
        self.expect_ticks = {}
        self.onset_runs = []
        model = None
        cfg = sections = None
        release = None
        status = {"clips": 0, "overflow": False, "overload": False, "irq": False}
        pending_events = []
        self.totals = {"clips": 0, "overflow": 0, "overload": 0}
        counterfactuals = []
        onset_zeros = 0
        for cycle, _, kind, payload in self.events():
            # events of the schedule that have taken effect by this cycle
            while pending_events and pending_events[0][0] < cycle:
                _, name = pending_events.pop(0)
                if name == "clip":
                    status["clips"] = min(status["clips"] + 1, STATUS_CLIP)
                elif name == "overflow":
                    status["overflow"] = True
            if kind == "reset":
                model = None
                pending_events = []
                counterfactuals = []
            elif kind == "release":
                model = Recorder()
                self.models.append(model)
                release = cycle
                status = {"clips": 0, "overflow": False, "overload": False, "irq": False}
            elif model is None:
                continue
            elif kind == "table":
                k, value = payload
                model.table_write(k, value)
                for other in counterfactuals:
                    other["model"].table_write(k, value)
            elif kind == "cfg":
                cfg, sections = aco_model.decode(cfg_words(payload[0]), section_words(payload[1], payload[2]))
            elif kind == "commit":
                model.commit()
                for other in counterfactuals:
                    other["model"].commit()
            elif kind == "sample":
                if cfg is None:
                    self.fail("handover at %d before any committed ACO settings were logged" % cycle)
                    continue
                onset = payload != 0 and onset_zeros >= 16 and model.state != aco_model.OFF
                onset_zeros = onset_zeros + 1 if payload == 0 else 0
                if onset:
                    counterfactuals.append({"model": copy.deepcopy(model), "handover": cycle, "ticks": []})
                state_before = model.state
                phi_before = model.phi
                result = model.sample(payload, cfg, sections)
                trace = getattr(model, "trace", (0, 0))
                model.trace = (0, 0)
                fall = result.state == aco_model.FLUSH and model.state == aco_model.OFF
                record = {"cycle": cycle, "x": payload, "result": result, "cfg": cfg, "sections": sections,
                          "delay": model.delay, "state_before": state_before, "state_after": model.state,
                          "phi_before": phi_before, "fall": fall, "d": trace[0], "g": trace[1],
                          "release": release, "output_on": model.output_on}
                self.samples.append(record)
                if result.clip:
                    pending_events.append((cycle + CLIP_EVENT, "clip"))
                    self.totals["clips"] += 1
                if result.overflow:
                    pending_events.append((cycle + OVERFLOW_EVENTS[0], "overflow"))
                    self.totals["overflow"] += 1
                pending_events.sort()
                self.place_ticks(record)
                if result.overload:
                    self.totals["overload"] += result.overload
                    status["overload"] = status["irq"] = True
                    record["overload_window"] = (record.get("take"), (record.get("take") or cycle) + SAMPLE_CYCLES)
                for other in counterfactuals:
                    x = 0 if other["handover"] == cycle else payload
                    other["ticks"].append((record.get("take"), other["model"].sample(x, cfg, sections)))
                finished = [other for other in counterfactuals if len(other["ticks"]) > model.delay + 24]
                for other in finished:
                    self.onset_runs.append(other)
                    counterfactuals.remove(other)
            elif kind == "clear":
                status["clips"] = 0
                status["overflow"] = status["overload"] = False
            elif kind == "irq_clear":
                status["irq"] = False
            elif kind == "read":
                self.check_read(cycle, payload, status, model, cfg, sections)
        self.onset_runs += counterfactuals

    def place_ticks(self, record):
        """Expected pins and x_m at the 80 ticks from the take of a sample."""
        index = self.tick_at_or_after(record["cycle"] + TAKE_AFTER)
        if index >= len(self.ticks):
            return
        take = self.ticks[index].cycle
        record["take"] = take
        record["take_index"] = index
        result = record["result"]
        for i in range(TICKS):
            if index + i >= len(self.ticks) or self.ticks[index + i].cycle != take + TICK_CYCLES * i:
                break
            xm = None
            if result.take and (not record["fall"] or i == 0):
                xm = int(result.xm[i])
            self.expect_ticks[index + i] = (int(result.en[i]), int(result.bits[i]), xm, len(self.samples) - 1)

    def check_read(self, cycle, payload, status, model, cfg, sections):
        addr, data = payload
        if model is None:
            return
        last = self.samples[-1] if self.samples else None
        busy = [s for s in self.samples[-2:] if s["cycle"] <= cycle <= s["cycle"] + SCHEDULE]
        if busy:
            self.fail("read of 0x%04x at %d within the schedule of the handover at %d, undecided" % (
                addr, cycle, busy[0]["cycle"]))
            return
        overload_open = any(s.get("overload_window") and s["overload_window"][0] is not None
                            and s["overload_window"][0] <= cycle < s["overload_window"][1] for s in self.samples[-2:])
        if addr == regs.ADDR["IRQ_STATUS"]:
            if not overload_open:
                self.expect((data >> regs.IRQ_ACO_OVERLOAD & 1) == int(status["irq"]),
                            "IRQ_STATUS at %d has ACO_OVERLOAD %d, model %d" % (
                                cycle, data >> regs.IRQ_ACO_OVERLOAD & 1, status["irq"]))
            return
        settled = (model.state == aco_model.ON and cfg is not None
                   and not model.pending(cfg, sections))
        expected = status["clips"] | STATUS_OVERFLOW * status["overflow"] | STATUS_OVERLOAD * status["overload"]
        expected |= STATUS_OUTPUT_ON * int(model.output_on) | STATUS_SETTLED * int(settled)
        mask = 0xFFFFFFFF & ~(STATUS_OVERLOAD if overload_open else 0)
        self.count("status_reads")
        self.expect(data & mask == expected & mask,
                    "ACO_STATUS at %d = 0x%08x, model 0x%08x (clip count %d, last handover at %s in %s)" % (
                        cycle, data, expected, status["clips"], last and last["cycle"],
                        last and last["state_after"]))

    def check_settings(self):
        """The committed ACO blocks on the nets after every change and commit against the APB writes."""
        shadow = Shadow(self.checker.build_name)
        logged = None
        due = None
        compared = 0

        def compare(cycle):
            seen = aco_model.decode(cfg_words(logged[0]), section_words(logged[1], logged[2]))
            expected = shadow.decoded()
            self.expect(seen == expected, "committed ACO settings at %d are %s %s, the APB writes give %s %s" % (
                cycle, seen[0], seen[1], expected[0], expected[1]))
            return 1

        for cycle, _, kind, payload in self.events():
            if due is not None and cycle > due and logged is not None:
                compared += compare(due)
                due = None
            if kind == "release":
                shadow.reset()
            elif kind == "register":
                shadow.write(*payload)
            elif kind == "commit":
                shadow.commit()
                due = cycle
            elif kind == "cfg":
                logged = payload
                due = cycle
        if due is not None and logged is not None:
            compared += compare(due)
        self.results.figure("aco settings: the committed ACO blocks compared with the APB writes %d times" % compared)
        self.expect(compared > 1, "the committed ACO blocks were never compared after a commit")

    # bit-exact comparison

    def check_exact(self):
        mismatches = 0
        compared = 0
        compared_xm = 0
        delays = set()
        for index, tick in enumerate(self.ticks):
            expected = self.expect_ticks.get(index)
            if expected is None:
                # ticks after a release and before the first take of the unit show both pins low
                if (tick.en, tick.data) != (0, 0):
                    mismatches += 1
                    if mismatches <= 4:
                        self.fail("tick at %d shows en %d data %d outside every sample window, expected both low" % (
                            tick.cycle, tick.en, tick.data))
                continue
            en, bit, xm, number = expected
            sample = self.samples[number]
            compared += 1
            if sample["result"].take:
                delays.add(sample["delay"])
            wrong = (tick.en, tick.data) != (en, bit)
            if xm is not None and tick.xm is not None:
                compared_xm += 1
                wrong |= tick.xm != xm
            if wrong:
                mismatches += 1
                if mismatches <= 6:
                    self.fail("tick at %d (take of the handover at %d + %d ticks, %s, phi %d, D %d): en %d data %d x_m "
                              "%s, model en %d data %d x_m %s" % (
                                  tick.cycle, sample["cycle"], (tick.cycle - sample["take"]) // TICK_CYCLES,
                                  sample["result"].state, sample["result"].phi, sample["delay"], tick.en, tick.data,
                                  tick.xm, en, bit, xm))
        self.delays_compared = delays
        on = sum(1 for tick in self.ticks if tick.en)
        states = {}
        for sample in self.samples:
            states[sample["result"].state] = states.get(sample["result"].state, 0) + 1
        self.results.figure("aco: %d ticks compared bit-exactly (%d with rcv_en_o high, %d with x_m), %d differ, "
                            "%d handovers by state %s, D compared %s" % (
                                compared, on, compared_xm, mismatches, len(self.samples), states, sorted(delays)))
        self.expect(compared > 0, "no tick compared")
        for delay in self.setup.get("delays", []):
            self.expect(delay in delays, "D = %d never compared bit-exactly" % delay)
        self.expect(set(self.offsets) <= {1}, "rcv pins changed at %s cycles after a tick, expected only the cycle "
                    "after it" % sorted(self.offsets))
        takes = {sample["take"] - sample["cycle"] for sample in self.samples if sample.get("take") is not None}
        self.take_offset = min(takes) if takes else None
        self.expect(len(takes) == 1 and TAKE_AFTER <= self.take_offset <= TAKE_LATEST,
                    "take ticks %s cycles after the handover, one offset from %d to %d expected" % (
                        sorted(takes), TAKE_AFTER, TAKE_LATEST))

    # input tap

    def check_input(self):
        mics = [(cycle, [int(x) for x in fields]) for cycle, tag, fields in self.checker.events if tag == "MIC"]
        mic_cycles = [cycle for cycle, _ in mics]
        wrong = 0
        handovers = [(cycle, int(fields[0])) for cycle, tag, fields in self.checker.events if tag == "ACO"]
        for cycle, x in handovers:
            index = bisect.bisect_left(mic_cycles, cycle) - 1
            if index < 0:
                continue
            values = mics[index][1]
            expected = min(max(values[0] + values[2], -(1 << 19)), (1 << 19) - 1)
            if x != expected:
                wrong += 1
                if wrong <= 3:
                    self.fail("handover at %d is %d, the microphone set at %d gives sat20(%d + %d) = %d" % (
                        cycle, x, mics[index][0], values[0], values[2], expected))
        releases = [cycle for cycle, tag, fields in self.checker.events if tag == "RST" and fields[0] == "1"]
        phases = {(cycle - max(r for r in releases if r < cycle)) % SAMPLE_CYCLES for cycle, _ in handovers}
        samples = [(c, int(f[0])) for c, tag, f in self.checker.events if tag == "SAMPLE"]
        differ = sum(1 for (_, a), (_, b) in zip(handovers, samples) if a != b)
        self.results.figure("aco: %d handovers at c = %s, %d differ from sat20(mic[0] + accessory) of their set, %d "
                            "differ from the analysis sample" % (len(handovers), sorted(phases), wrong, differ))
        self.expect(len(handovers) > 0, "no handover logged")
        self.expect(len(phases) == 1, "handovers at c = %s of the sample period" % sorted(phases))
        gaps = {b - a for (a, _), (b, _) in zip(handovers, handovers[1:]) if not any(a < r < b for r in releases)}
        self.expect(gaps <= {SAMPLE_CYCLES}, "handovers %s cycles apart" % sorted(gaps))

    # targets

    def episodes(self):
        """Runs of samples from an enable out of OFF to the return to OFF or the end of the log."""
        runs = []
        current = None
        for index, sample in enumerate(self.samples):
            if sample["state_before"] == aco_model.OFF and sample["result"].take:
                current = []
                runs.append(current)
            if current is not None and sample["result"].take:
                current.append(index)
            if sample["state_after"] == aco_model.OFF:
                current = None
        return runs

    def episode_of(self, cycle):
        for run in self.episodes():
            first, last = self.samples[run[0]], self.samples[run[-1]]
            if first["cycle"] <= cycle <= last["cycle"] + SAMPLE_CYCLES:
                return run
        return None

    def linear_gain(self, run):
        gains = {self.samples[i]["g"] for i in run if self.samples[i]["result"].phi == aco_model.UNITY}
        return gains.pop() if len(gains) == 1 else None

    def ticks_between(self, first, last):
        return self.tick_at_or_after(first), self.tick_at_or_after(last)

    def check_response(self):
        audio = self.marks.get("audio")
        if not self.expect(audio is not None, "no audio mark"):
            return
        rows = []
        crossover = self.setup["crossover_hz"]
        worst = 0.0
        for segment in self.setup["segments"]:
            begin = audio + int((segment["start_ms"] + self.setup["settle_ms"]) * 64000)
            end = audio + int((segment["start_ms"] + segment["ms"] - 0.25) * 64000)
            run = self.episode_of(begin)
            if not self.expect(run is not None, "segment at %.1f ms outside an enabled run" % segment["start_ms"]):
                continue
            gain = self.linear_gain(run)
            if not self.expect(gain is not None, "the gain of the run at %.1f ms is not constant" % segment["start_ms"]):
                continue
            first = self.samples[run[0]]
            reference = analysis.float_interpolate(
                analysis.float_path([self.samples[i]["x"] for i in run], first["sections"], first["delay"], gain))
            low, high = self.ticks_between(begin, end)
            offset = first["take_index"]
            measured = [self.ticks[i].xm for i in range(low, high)]
            if not self.expect(all(v is not None for v in measured) and high > low,
                               "no x_m logged in the segment at %.1f ms" % segment["start_ms"]):
                continue
            phases = [self.samples[self.expect_ticks[i][3]]["result"].phi for i in range(low, high)
                      if i in self.expect_ticks]
            self.expect(set(phases) == {aco_model.UNITY}, "segment at %.1f ms is not at full fade gain" % (
                segment["start_ms"]))
            expected = reference[low - offset:high - offset]
            frequency = segment["frequency"]
            level = analysis.level_db(measured, frequency, analysis.TICK_RATE, aco_model.FULL_SCALE)
            model_level = analysis.level_db(expected, frequency, analysis.TICK_RATE, aco_model.FULL_SCALE)
            error = level - model_level
            rows.append((frequency, segment["level"], level, error))
            if frequency <= crossover:
                worst = max(worst, abs(error))
                self.expect(abs(error) <= LEVEL_TOLERANCE_DB,
                            "%g Hz at %s level: x_m %.3f dB, double precision %.3f dB" % (
                                frequency, segment["level"], level, model_level))
                self.expect(level >= -60.0, "%g Hz at %s level is %.1f dB, below 60 dB under full scale" % (
                    frequency, segment["level"], level))
        self.results.figure("aco response: %s" % ", ".join("%g Hz %s %.2f dB (%+.3f)" % row for row in rows))
        checked = [row for row in rows if row[0] <= crossover]
        self.results.figure("aco response: largest difference %.4f dB over %d tones from %g Hz to the crossover at %g Hz, "
                            "levels %.1f to %.1f dB of full scale" % (
                                worst, len(checked), min(r[0] for r in checked), crossover,
                                min(r[2] for r in checked), max(r[2] for r in checked)))
        self.expect(len(checked) >= 5 and min(r[2] for r in checked) < -50.0,
                    "the sweep does not reach 50 dB under full scale below the crossover")

    def receiver_output(self):
        """Receiver output at 16 kHz over every logged tick, with the tick index its content belongs to. The
        driver is off while rcv_en_o is low, which the receiver sees as zero."""
        if not hasattr(self, "received"):
            first, second = analysis.receiver_filters()
            levels = np.array([(2.0 * t.data - 1.0) * t.en for t in self.ticks])
            middle = signal.upfirdn(first, levels, down=8)
            self.received = signal.upfirdn(second, middle, down=10) * aco_model.FULL_SCALE
            delay = analysis.receiver_delay()
            self.received_at = np.round((np.arange(len(self.received)) - delay) * TICKS).astype(int)
        return self.received, self.received_at

    def received_between(self, low, high):
        output, places = self.receiver_output()
        return output[(places >= low) & (places < high)]

    def on_runs(self):
        """Index ranges of consecutive ticks with rcv_en_o high."""
        runs = []
        start = None
        for index, tick in enumerate(self.ticks):
            if tick.en and start is None:
                start = index
            elif not tick.en and start is not None:
                runs.append((start, index))
                start = None
        if start is not None:
            runs.append((start, len(self.ticks)))
        return runs

    def check_sinad(self):
        audio = self.marks.get("audio")
        first_ms, last_ms = self.setup["sinad_ms"]
        begin, end = audio + int(first_ms * 64000), audio + int(last_ms * 64000)
        low, high = self.ticks_between(begin, end)
        run = [r for r in self.on_runs() if r[0] <= low and high <= r[1]]
        if not self.expect(run, "rcv_en_o is not high through the SINAD window"):
            return
        chosen = self.received_between(low, high)
        count = len(chosen) // 16 * 16
        values = chosen[:count]
        frequency = self.setup["sinad_hz"]
        sinad = analysis.sinad(values, frequency)
        measured = [self.ticks[i].xm for i in range(low, high)]
        amplitude = analysis.tone_level(measured, frequency, analysis.TICK_RATE) if None not in measured else None
        self.results.figure("aco SINAD: %.1f dB at %g Hz over %d samples of the receiver output (100 Hz to 2 kHz), x_m "
                            "amplitude %s against %g" % (sinad, frequency, count,
                                                         "%.0f" % amplitude if amplitude else "n/a",
                                                         self.setup["tone_x_m"]))
        self.expect(count >= 256, "only %d samples in the SINAD window" % count)
        self.expect(sinad >= SINAD_TARGET_DB, "SINAD %.1f dB below %.0f dB" % (sinad, SINAD_TARGET_DB))
        if amplitude is not None:
            self.expect(abs(20 * np.log10(amplitude / self.setup["tone_x_m"])) < 0.25,
                        "x_m amplitude %.0f, the test needs %g" % (amplitude, self.setup["tone_x_m"]))

    def check_fades(self):
        fades = []
        current = None
        for index, sample in enumerate(self.samples):
            fading = sample["result"].state in (aco_model.FADE_OUT, aco_model.FADE_IN) or (
                sample["result"].state == aco_model.FILL and sample["output_on"])
            if fading and current is None:
                current = [index, index]
                fades.append(current)
            elif fading:
                current[1] = index
            else:
                current = None
        worst = []
        for first, last in fades:
            start, stop = self.samples[first], self.samples[min(last + 1, len(self.samples) - 1)]
            if start.get("take_index") is None or stop.get("take_index") is None:
                continue
            low, high = start["take_index"] - 2 * TICKS, stop["take_index"] + 3 * TICKS
            chosen = self.received_between(low, high)
            reference = []
            for sample in self.samples[max(first - 4, 0):last + 5]:
                c = min(max((sample["d"] * sample["g"] + 2048) >> 12, -sample["cfg"]["ceiling"]),
                        sample["cfg"]["ceiling"])
                reference.append(aco_model.CIC_GAIN * c)
            shift = start["cfg"]["fade_shift"]
            largest, allowance = analysis.fade_check(chosen, reference, shift)
            allowance += RECEIVER_NOISE
            worst.append((start["cycle"], last - first + 1, largest, allowance))
            self.expect(largest <= allowance, "fade from the handover at %d over %d samples: step %.1f in the receiver "
                        "output, allowed %.1f" % (start["cycle"], last - first + 1, largest, allowance))
        self.results.figure("aco fades: %d checked, largest step against its allowance %s" % (
            len(worst), ", ".join("%.0f/%.0f" % (w[2], w[3]) for w in worst)))
        self.expect(worst, "no fade reached")

    def check_delay(self):
        """Each onset is replayed through a copy of the unit model with the onset word set to zero. The first
        tick at which the logged x_m departs from that run is the first that depends on the onset, and the
        bit of the next tick is the first that it affects."""
        measured = []
        for run in self.onset_runs:
            handover = run["handover"]
            sample = next(s for s in self.samples if s["cycle"] == handover)
            delay = sample["delay"]
            moved = flipped = None
            for take, result in run["ticks"]:
                if take is None or not result.take:
                    continue
                start = self.tick_at_or_after(take)
                for i in range(TICKS):
                    if start + i >= len(self.ticks):
                        break
                    tick = self.ticks[start + i]
                    if moved is None and tick.xm is not None and tick.xm != int(result.xm[i]):
                        moved = tick.cycle
                    if flipped is None and tick.data != int(result.bits[i]):
                        flipped = tick.cycle
                if moved is not None and flipped is not None:
                    break
            if not self.expect(moved is not None, "x_m never depends on the onset at %d" % handover):
                continue
            first_bit = moved + TICK_CYCLES - handover
            changed = flipped - handover if flipped is not None else None
            measured.append((delay, first_bit, changed))
            expected = self.take_offset + FIRST_BIT_CYCLES + SAMPLE_CYCLES * delay
            phase = (handover - sample["release"]) % SAMPLE_CYCLES
            self.expect(aco_model.fixed_delay(phase, delay) == expected, "the unit model gives a delay of %d cycles "
                        "for a handover at c = %d and D = %d, the logs %d" % (
                            aco_model.fixed_delay(phase, delay), phase, delay, expected))
            self.expect(first_bit == expected, "onset at %d with D = %d: first affected bit %d cycles after the "
                        "handover, the specification gives %d" % (handover, delay, first_bit, expected))
            self.expect(changed is not None and changed >= first_bit,
                        "onset at %d: the pins part from the run without the onset at %s cycles" % (handover, changed))
        self.results.figure("aco delay: %s" % ", ".join(
            "D %d first affected bit %d cycles after the handover, first changed bit %s" % row for row in measured))
        self.expect(sorted({row[0] for row in measured}) == sorted(self.setup["delays"]),
                    "onsets measured at D %s, the test needs %s" % (sorted({row[0] for row in measured}),
                                                                   self.setup["delays"]))

    def check_fill_silent(self):
        checked = 0
        for index, sample in enumerate(self.samples):
            if not (sample["state_before"] == aco_model.OFF and sample["result"].take):
                continue
            later = self.samples[index:]
            audible = next((s for s in later if s["result"].phi > 0), None)
            rise = next((s for s in later if s["output_on"]), None)
            if audible is None or audible.get("take_index") is None or rise is None:
                continue
            low, high = sample["take_index"], audible["take_index"] + 3
            values = [self.ticks[i].xm for i in range(low, high)]
            self.expect(all(v == 0 for v in values), "x_m moves before the first faded-in sample after the enable at %d"
                        % sample["cycle"])
            first_on = next((i for i in range(low, high) if self.ticks[i].en), None)
            self.expect(first_on is not None and self.ticks[first_on].cycle == audible["take"] - SAMPLE_CYCLES,
                        "after the enable at %d rcv_en_o rises at %s, one sample period before the take at %d "
                        "expected" % (sample["cycle"], first_on and self.ticks[first_on].cycle, audible["take"]))
            self.expect(audible["cycle"] - sample["cycle"] == SAMPLE_CYCLES * (sample["delay"] + 1),
                        "after the enable at %d with D = %d the first sample with phi > 0 is handed over at %d" % (
                            sample["cycle"], sample["delay"], audible["cycle"]))
            checked += 1
        self.results.figure("aco fill: %d enables out of OFF, x_m at rest and rcv_en_o rising one sample period before "
                            "the first sample with phi > 0" % checked)
        self.expect(checked >= 2, "only %d enables out of OFF checked" % checked)

    def edges(self):
        return [(cycle, [int(x) for x in fields]) for cycle, tag, fields in self.checker.events if tag == "EDGES"]

    def busy_cycles(self):
        """Cycles in which the unit needs its clock (Acoustic output, section Clocking), and the periods that
        the list cannot decide because of an overload."""
        busy = set()
        undecided = set()
        on = []
        start = None
        lows = [c for c, tag, fields in self.checker.events if tag == "RST" and fields[0] == "0"]
        for sample in self.samples:
            cycle = sample["cycle"]
            cut = [low for low in lows if start is not None and start < low < cycle]
            if cut:
                on.append((start, cut[0] - 1))
                start = None
            if sample["state_before"] == aco_model.OFF:
                if sample["cfg"]["enable"]:
                    busy.add(cycle)
                    start = cycle
            else:
                busy.add(cycle)
            if sample["result"].take:
                busy.update(range(cycle + 1, cycle + SCHEDULE))
            if sample["result"].overload:
                undecided.add(cycle // SAMPLE_CYCLES)
            if sample["state_after"] == aco_model.OFF and start is not None:
                # the unit steps up to and including the take tick at which it returns to OFF
                on.append((start, sample["take"] if sample["result"].take else cycle))
                start = None
        if start is not None:
            on.append((start, self.ticks[-1].cycle if self.ticks else start))
        for first, last in on:
            low, high = self.ticks_between(first, last + 1)
            busy.update(self.ticks[i].cycle for i in range(low, high))
            busy.update(c for c, tag, _ in self.checker.events if tag == "COMMIT" and first <= c <= last)
        for cycle, tag, _ in self.checker.events:
            if tag == "ACOTAB":
                # the request is valid from the cycle before its ack
                busy.update((cycle - 1, cycle))
        return busy, undecided

    def check_clock(self):
        """Clock edges of wci_aco in every sample period against the cycles that need them."""
        lines = [e for e in self.edges() if len(e[1]) > UNIT_ACO]
        busy, undecided = self.busy_cycles()
        ordered = sorted(busy)
        compared = off = 0
        counts = {}
        for (start, before), (end, after) in zip(lines, lines[1:]):
            if end - start != SAMPLE_CYCLES or (start // SAMPLE_CYCLES) in undecided:
                continue
            # an edge ends its busy cycle, so a line counts the busy cycles up to the one before it
            low = bisect.bisect_left(ordered, start - 1)
            high = bisect.bisect_left(ordered, end - 1)
            near = [c for c in ordered[max(low - 1, 0):high + 1] if abs(c - start) < 3 or abs(c - end) < 3]
            if near:
                continue
            expected = high - low
            edges = after[UNIT_ACO] - before[UNIT_ACO]
            compared += 1
            off += expected == 0
            counts[expected] = counts.get(expected, 0) + 1
            self.expect(edges == expected, "wci_aco clocked %d times in the sample period at %d, %d cycles need the "
                        "clock" % (edges, start, expected))
        self.results.figure("aco clock: %d sample periods compared, %d of them without an edge, edges per period %s" % (
            compared, off, dict(sorted(counts.items()))))
        self.expect(compared > 0, "no sample period compared")

    def check_reset(self):
        lows = [cycle for cycle, tag, fields in self.checker.events if tag == "RST" and fields[0] == "0"]
        releases = [cycle for cycle, tag, fields in self.checker.events if tag == "RST" and fields[0] == "1"]
        cases = []
        for low in lows:
            before = [t for t in self.ticks if t.cycle < low]
            self.expect(before and before[-1].en == 1, "reset at %d while rcv_en_o is low, not in mid-output" % low)
            release = min((c for c in releases if c > low), default=None)
            if not self.expect(release is not None, "reset at %d never released" % low):
                continue
            first = min((a for a in self.checker.apb if a[0] > release), default=None)
            self.expect(first is not None and first[0] == release + 2 and not first[5],
                        "first transfer after the release at %d: %s, expected one completing at %d" % (
                            release, first, release + 2))
            enable = next((s for s in self.samples if s["cycle"] > release and s["cfg"]["enable"]), None)
            if not self.expect(enable is not None, "the unit is never enabled after the reset at %d" % low):
                continue
            after = [t for t in self.ticks if release <= t.cycle < enable["cycle"]]
            self.expect(after and all((t.en, t.data) == (0, 0) for t in after),
                        "pins not low from the release at %d to the enable at %d" % (release, enable["cycle"]))
            lines = [e for e in self.edges() if release <= e[0] <= enable["cycle"]]
            accesses = sum(1 for c, tag, _ in self.checker.events if tag == "ACOTAB" and release <= c <= enable["cycle"])
            edges = lines[-1][1][UNIT_ACO] - lines[0][1][UNIT_ACO] if len(lines) >= 2 else None
            self.expect(edges is not None and edges <= TABLE_REQUEST_CYCLES * accesses,
                        "wci_aco clocked %s times between the release at %d and the enable at %d with %d table "
                        "accesses" % (edges, release, enable["cycle"], accesses))
            cases.append((low, (enable["cycle"] - release) // SAMPLE_CYCLES, edges, accesses))
        self.results.figure("aco reset: %s (reset, sample periods off after the release, edges, table accesses)" % cases)
        self.expect(cases, "no reset")

    def check_sleep_wake(self):
        events = self.checker.events
        asleep = [cycle for cycle, tag, fields in events if tag == "ASLEEP" and fields[0] == "1"]
        wakes = [cycle for cycle, tag, fields in events if tag == "TICK" and fields[0] == "wake"]
        slept = [c for c in asleep if c > self.marks.get("audio", 0)]
        if not self.expect(slept, "the analysis path never slept"):
            return
        wake = min((w for w in wakes if w > slept[0]), default=None)
        if not self.expect(wake is not None, "no wake after the sleep at %d" % slept[0]):
            return
        loud = [cycle for cycle, tag, fields in events if tag == "SAMPLE" and fields[1] == "1" and cycle < slept[0]]
        point = loud[-1] + 100 * 64000
        lines = [e for e in self.edges() if point <= e[0] < wake]
        if not self.expect(len(lines) >= 2, "the wake at %d comes before 100 ms of silence" % wake):
            return
        counts = {name: lines[-1][1][unit] - lines[0][1][unit] for unit, name in UNIT_NAMES.items()}
        aco_edges = lines[-1][1][UNIT_ACO] - lines[0][1][UNIT_ACO]
        on = [t for t in self.ticks if lines[0][0] <= t.cycle < lines[-1][0]]
        for name, count in counts.items():
            self.expect(count == 0, "wci_%s clocked %d times after 100 ms of silence" % (name, count))
        self.expect(aco_edges > 0 and on and all(t.en for t in on), "the acoustic output stopped while asleep")
        starts = [c for c, tag, f in events if tag == "TICK" and f[0] == "boundary" and f[1] == "1"]
        self.expect(not [c for c in starts if point < c < wake], "frame start after the 100 ms point before the wake")
        self.expect([c for c in starts if c > wake], "no frame start after the wake at %d" % wake)
        self.results.figure("aco sleep: %.1f ms from 100 ms after the last loud sample to the wake, clock edges %s, "
                            "wci_aco %d edges with rcv_en_o high" % (
                                (lines[-1][0] - lines[0][0]) / 64000, counts, aco_edges))

    def check_expansion(self):
        audio = self.marks.get("audio")
        first_ms, last_ms = self.setup["quiet_ms"]
        begin, end = audio + int(first_ms * 64000), audio + int(last_ms * 64000)
        run = self.episode_of(begin)
        if not self.expect(run is not None, "the quiet part is outside an enabled run"):
            return
        first = self.samples[run[0]]
        reference = analysis.float_interpolate(
            analysis.float_path([self.samples[i]["x"] for i in run], first["sections"], first["delay"], aco_model.UNITY))
        low, high = self.ticks_between(begin, end)
        offset = first["take_index"]
        linear = float(np.sqrt(np.mean(np.square(reference[low - offset:high - offset]))))
        measured = np.array([self.ticks[i].xm for i in range(low, high)], dtype=float)
        output = float(np.sqrt(np.mean(np.square(measured))))
        gains = sorted({s["g"] for s in self.samples if begin <= s["cycle"] < end})
        attenuation = 20 * np.log10(linear / output) if output > 0 else float("inf")
        self.results.figure("aco expansion: x_m rms %.3f in the quiet part against %.3f through a unity table (%.1f dB), "
                            "gains %s" % (output, linear, attenuation, gains[:6]))
        self.expect(linear > 0.05, "the quiet part is silent even through a unity table, so expansion is not shown")
        self.expect(attenuation >= 20.0, "the quiet part is attenuated by only %.1f dB" % attenuation)

    def check_running(self):
        begin, end = self.marks.get("activity_start"), self.marks.get("activity_end")
        inside = [t for t in self.ticks if begin <= t.cycle < end]
        states = {s["result"].state for s in self.samples if begin <= s["cycle"] < end}
        self.expect(inside and all(t.en for t in inside) and states == {aco_model.ON},
                    "the acoustic output is not on through the activity window (states %s)" % sorted(states))

    def check_pins_low(self):
        high = [t.cycle for t in self.ticks if t.en or t.data]
        self.results.figure("aco pins: %d ticks, %d with a pin high" % (len(self.ticks), len(high)))
        self.expect(self.ticks, "no PDM tick logged")
        self.expect(not high, "rcv pins high at %s" % high[:3])

    def run(self):
        self.check_settings()
        if self.names <= {"pins_low"}:
            self.check_pins_low()
            return
        self.replay()
        self.check_exact()
        if "status" in self.names:
            self.expect(self.stats.get("status_reads", 0) > 0, "no ACO_STATUS read")
        for name in ("input", "response", "sinad", "fades", "delay", "fill_silent", "reset", "sleep_wake",
                     "expansion", "running"):
            if name in self.names:
                getattr(self, "check_" + name)()
        self.check_clock()
        self.results.figure("aco events: %d clips, %d overflows, %d overloads in the model, %d status reads compared" % (
            self.totals["clips"], self.totals["overflow"], self.totals["overload"], self.stats.get("status_reads", 0)))
        unknown = sum(model.unknown_reads for model in self.models)
        self.expect(unknown == 0, "the unit model read %d words of the delay line never written" % unknown)
        if "clips" in self.names:
            self.expect(self.totals["clips"] > 0, "no clip event")
        if "overflow" in self.names:
            self.expect(self.totals["overflow"] > 0, "no crossover overflow")


KNOWN = {"exact", "input", "response", "sinad", "fades", "delay", "fill_silent", "reset", "sleep_wake", "expansion",
         "running", "status", "clips", "overflow", "pins_low"}


def check_aco(checker, results):
    aco = AcoCheck(checker, results)
    for name in aco.names - KNOWN:
        results.fail("testbench", "acoustic check %s is not implemented" % name)
    aco.run()

