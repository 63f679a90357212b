#!/usr/bin/env python3
import bisect
import json
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import check_top  # noqa: E402
import wci_bil_model as bil_model  # noqa: E402
import wci_model as model  # noqa: E402
import wci_units as units  # noqa: E402

SAMPLE_CYCLES = model.CYCLES_PER_SAMPLE
BOUNDARY_CYCLE = model.BOUNDARY_PHASE
SLOT_CYCLES = model.SLOT_PHASE - model.BOUNDARY_PHASE
CORRECTION_CYCLE = bil_model.CORRECTION_CYCLE
UNIT_BIL = 11
KNOWN_CHECKS = {"chain", "no_drop", "latency", "activity"}


def read_bil(path):
    if not os.path.isfile(path):
        raise RuntimeError("%s is missing" % path)
    lines = []
    with open(path) as handle:
        for text in handle:
            parts = text.split()
            lines.append((int(parts[0]), parts[2], parts[3:]))
    return lines


class SteeredCrossing(units.ZeroCrossing):
    """Only the first hop samples of a hop can carry a crossing, so a hop lengthened by a coarse step
    records none in its last k samples."""

    hop = None

    def sample(self, x, coefficients, enable):
        first = list(self.first)
        index = self.index
        super().sample(x, coefficients, enable)
        if self.hop is not None and index >= self.hop:
            self.first = first


class SideChecker(check_top.Checker):
    """The single-processor checker on one side of a two-processor test, on the side's own timebase.

    The side's monitor, APB and setup files are in a folder of its own, its implant log and bil log are
    in the test folder. Times are the cycles of the side's own clock. The sample periods and the coarse
    step of each slot come from the bil log, which the side writes from the timebase on the ungated clock."""

    def __init__(self, test, build, folder, side, results):
        self.side = side
        self.link_path = os.path.join(folder, "%s.link.log" % side)
        bil = read_bil(os.path.join(folder, "%s.bil.log" % side))
        self.bil = bil
        self.samples = [cycle for cycle, kind, _ in bil if kind == "sample"]
        self.bil_slots = [(cycle, int(fields[0]), int(fields[1])) for cycle, kind, fields in bil if kind == "slot"]
        self.bil_slot_cycles = [cycle for cycle, _, _ in self.bil_slots]
        self.coarse_of = {cycle: k for cycle, k, _ in self.bil_slots}
        self.record_cycles = {}
        self.frame_ticks = []
        self.cut_lines = []
        super().__init__(test, build, os.path.join(folder, side), results)
        self.slots = [cycle for cycle, tag, fields in self.events if tag == "TICK" and fields[0] == "slot"]
        # the telemetry field of every frame is compared with the request model
        self.setup["checks"] = list(self.setup["checks"]) + ["telemetry"]
        self.cut_index = 0

    def read_link(self):
        """Frames of the implant log, which is on the tick grid, keyed by the cycle in which they start."""
        frames, answers, dropped = check_top.parse_link(self.link_path)
        cycles = {}
        with open(self.link_path) as handle:
            for text in handle:
                parts = text.split()
                if len(parts) == 4 and parts[1] == "cycles":
                    cycles[int(parts[0])] = (int(parts[2]), int(parts[3]))
                elif len(parts) >= 3 and parts[1] == "cut":
                    self.cut_lines.append((int(parts[0]), int(parts[2]), parts[3] if len(parts) > 3 else ""))
        keyed = {}
        for time, frame in frames.items():
            if time not in cycles:
                raise RuntimeError("frame at tick time %d of %s has no cycles line" % (time, self.link_path))
            start, record = cycles[time]
            keyed[start] = frame
            self.record_cycles[start] = record
            self.frame_ticks.append((start, time))
        self.frame_ticks.sort()
        return keyed, answers, dropped

    def reset_models(self, cycle):
        super().reset_models(cycle)
        self.zc = SteeredCrossing()

    # A boundary lies at c = 512 of its sample period, and the next one hop + k sample periods later,
    # where k is the coarse step carried by the slot that ends the interval.
    def boundary_after(self, cycle, hop):
        index = bisect.bisect_right(self.samples, cycle) - 1
        carrier = bisect.bisect_right(self.bil_slot_cycles, cycle + SLOT_CYCLES + 1)
        if index < 0 or carrier >= len(self.bil_slots):
            return None
        following = index + hop + self.bil_slots[carrier][1]
        return self.samples[following] + BOUNDARY_CYCLE if following < len(self.samples) else None

    def slot_after(self, boundary):
        index = bisect.bisect_right(self.slots, boundary)
        return self.slots[index] if index < len(self.slots) else boundary + SLOT_CYCLES

    def record_bit(self, slot):
        return self.record_cycles.get(slot + 1)

    def on_boundary(self, cycle, frame_start, commit, hop, frame_id, asleep):
        self.zc.hop = hop
        super().on_boundary(cycle, frame_start, commit, hop, frame_id, asleep)

    # A sample period has 125 link ticks whatever its correction, and a fine correction at c = 2001 moves
    # the later cycles of its period by one.
    def ticks_before(self, cycle):
        if self.release is None:
            return 0
        index = bisect.bisect_right(self.samples, cycle) - 1
        first = bisect.bisect_left(self.samples, self.release)
        if index < first:
            return (cycle - self.release + 31) // 32
        position = cycle - self.samples[index]
        if index + 1 < len(self.samples) and position > CORRECTION_CYCLE:
            position -= self.samples[index + 1] - self.samples[index] - SAMPLE_CYCLES
        return model.TICKS_PER_SAMPLE * (index - first) + (position + 31) // 32

    def coarse_at(self, slot):
        if slot not in self.coarse_of:
            self.results.fail("testbench", "slot at %d of the monitor log is missing from the bil log" % slot)
            return 0
        if self.coarse_of[slot]:
            self.count("coarse_slots")
        return self.coarse_of[slot]

    def check_cut_frame(self, slot, low, kind, hop):
        """A frame cut by a reset, checked on the implant's record of the cut: its header bits and its
        place between the frames before and after it on the tick grid."""
        r = self.results
        self.count("frames_cut_by_reset")
        if not r.expect("link", self.cut_index < len(self.cut_lines),
                        "frame of the slot at %d cut by the reset at %d, the implant has no cut frame" % (slot, low)):
            return
        tick, count, raw = self.cut_lines[self.cut_index]
        self.cut_index += 1
        position = bisect.bisect_left(self.frame_ticks, (slot + 1, -1))
        before = self.frame_ticks[position - 1][1] if position > 0 else -1
        after = self.frame_ticks[position][1] if position < len(self.frame_ticks) else None
        r.expect("link", before < tick and (after is None or tick < after),
                 "cut frame at tick time %d lies outside its slot at %d" % (tick, slot))
        header = model.to_bits(0xA7, 8) + [kind, int(self.restart)] + model.to_bits(self.sequence, 8)
        header += model.to_bits(hop - 1, 5)
        sent = check_top.raw_bits(raw, count)[:len(header)]
        if r.expect("link", sent == header[:len(sent)],
                    "frame cut by the reset at %d sends %s, model header %s" % (low, sent, header[:len(sent)])):
            self.cut_frames[low] = tick


def measured_window(checker):
    marks = check_top.marks_of(checker)
    if "activity_start" in marks or "activity_end" in marks:
        return marks.get("activity_start"), marks.get("activity_end")
    return marks.get("measure"), checker.end_cycle


def check_timebase(checker, results):
    """Every slot 2,400 cycles after its boundary, one more or less when the sample period is corrected."""
    samples = checker.samples
    boundaries = [cycle for cycle, tag, fields in checker.events if tag == "TICK" and fields[0] == "boundary"]
    offsets = set()
    for boundary in boundaries:
        index = bisect.bisect_right(samples, boundary) - 1
        slot = checker.slot_after(boundary)
        if index < 0 or index + 1 >= len(samples) or slot > checker.end_cycle:
            continue
        correction = samples[index + 1] - samples[index] - SAMPLE_CYCLES
        offsets.add(slot - boundary)
        results.expect("timebase", slot - boundary == SLOT_CYCLES + correction,
                       "slot %d cycles after the boundary at %d, the sample period has %d cycles" % (
                           slot - boundary, boundary, SAMPLE_CYCLES + correction))
    results.expect("timebase", len(offsets) > 0, "no boundary with its slot")
    return sorted(offsets)


def check_steering(checker, results, start, end):
    """Locked before the window with a coarse step behind it, and fine corrections in every frame of it."""
    if not results.expect("bil", start is not None and end is not None and start < end, "no measured window"):
        return
    locks = [cycle for cycle, kind, fields in checker.bil if kind == "event" and fields[0] == "lock"]
    unlocks = [cycle for cycle, kind, fields in checker.bil if kind == "event" and fields[0] == "unlock"]
    steps = [(cycle, k) for cycle, k, _ in checker.bil_slots if k and cycle < start]
    results.expect("bil", locks and locks[0] < start, "not locked before the window at %d (locks %s)" % (
        start, locks[:3]))
    results.expect("bil", not unlocks, "lock lost at %s" % unlocks[:3])
    results.expect("bil", steps, "no coarse step before the window at %d" % start)
    samples = checker.samples
    inside = [(samples[i], samples[i + 1] - samples[i]) for i in range(len(samples) - 1)
              if start <= samples[i] and samples[i + 1] <= end]
    corrected = [cycle for cycle, length in inside if length != SAMPLE_CYCLES]
    boundaries = [cycle for cycle, tag, fields in checker.events if tag == "TICK" and fields[0] == "boundary"
                  and start <= cycle <= end]
    without = [(low, high) for low, high in zip(boundaries, boundaries[1:])
               if not any(low <= cycle < high for cycle in corrected)]
    results.expect("bil", not without, "%d frame intervals of the window without a fine correction, first %s" % (
        len(without), without[:1]))
    results.figure("follower: locked %.2f ms before the window, %d coarse steps of %s samples before it, "
                   "%d of %d sample periods in the window corrected by a cycle" % (
                       (start - locks[0]) / 64000 if locks else float("nan"), len(steps),
                       sorted({k for _, k in steps}), len(corrected), len(inside)))


def bil_clock(checker, results, start, end):
    """The activity counts wci_bil at the follower's own gate, which must open in every sample cycle."""
    edges = [(cycle, int(fields[UNIT_BIL])) for cycle, tag, fields in checker.events
             if tag == "EDGES" and start <= cycle <= end]
    if not results.expect("activity", len(edges) >= 2, "no clock edges of wci_bil in the window"):
        return
    counted = edges[-1][1] - edges[0][1]
    samples = sum(1 for cycle in checker.samples if edges[0][0] <= cycle < edges[-1][0])
    results.expect("activity", counted >= samples > 0, "wci_bil clocked %d times in %d sample periods" % (
        counted, samples))
    results.figure("follower: wci_bil clock edges per 1000 cycles %.1f in the activity window, %d edges in %d "
                   "sample periods" % (1000.0 * counted / (edges[-1][0] - edges[0][0]), counted, samples))


def asleep_throughout(test, side):
    """The side's scene is silent from the start to past the end, so it never starts a frame."""
    end_ps = max([item.get("to_ps", 0) for item in test["disturbances"]] + [0])
    return any(item["kind"] == "sleep" and item["side"] == side and item["from_ps"] == 0 and item["to_ps"] >= end_ps
               for item in test["disturbances"])


def check_frames(checker, results, test, side):
    """Frames, records, drops and keepalives of the side against the model."""
    stats = checker.stats
    sent = stats.get("stim_frames", 0) + stats.get("keepalives", 0)
    results.expect("frames", sent > 0, "no frame compared")
    if asleep_throughout(test, side):
        results.expect("frames", stats.get("frames", 0) == 0, "%d analysis frames on a side that sleeps" % (
            stats.get("frames", 0)))
    else:
        results.expect("frames", stats.get("frames", 0) > 0, "no analysis frame")
        for name in ("fft_frames", "env_frames", "feat_frames", "tree_frames", "strategy_checked", "sel_records",
                     "map_records", "pulse_records"):
            results.expect("testbench", stats.get(name, 0) > 0, "no %s checked" % name)
        results.expect("stim", stats.get("records_sent", 0) > 0, "no pulse record reached the link")
    # no bil test enables telemetry, and an answer would carry a time on the tick grid
    results.expect("telemetry", not checker.answers, "%d telemetry answers, none requested by the program" % (
        len(checker.answers)))
    for start in sorted(checker.dropped):
        results.expect("link", start in checker.cut_frames.values(),
                       "the implant dropped a frame at tick time %d that the model does not expect cut" % start)
    results.expect("link", checker.cut_index == len(checker.cut_lines), "%d frames cut by a reset, model %d" % (
        len(checker.cut_lines), checker.cut_index))
    results.figure("side %s: %d stimulation frames with %d records, %d keepalives, %d drops, %d slots ending a "
                   "coarse step, %d frames cut by a reset" % (
                       side, stats.get("stim_frames", 0), stats.get("records_sent", 0), stats.get("keepalives", 0),
                       stats.get("drops", 0), stats.get("coarse_slots", 0), stats.get("frames_cut_by_reset", 0)))


def check(folder, side):
    """Runs the single-processor checks on one side of a two-processor test and returns True when they pass."""
    results = check_top.Results()
    try:
        test = json.load(open(os.path.join(folder, "test.json")))
        checker = SideChecker(test["name"], test["build"], folder, side, results)
        checker.build_name = test["build"]
        checker.run()
        checks = checker.setup["checks"]
        stats = checker.stats
        print("STATS side %s %s" % (side, {k: v for k, v in stats.items() if not isinstance(v, list)}))
        for name in checks:
            results.expect("testbench", name in KNOWN_CHECKS | {"telemetry"},
                           "check %s is not implemented for a side" % name)
        check_frames(checker, results, test, side)
        if "chain" in checks and stats.get("frames", 0):
            # the accessory check counts sample periods of 4,000 cycles and is left out
            check_top.check_decimator(checker, results)
        if "no_drop" in checks:
            results.expect("frames", stats.get("drop_events", 0) == 0, "%d drops" % stats.get("drop_events", 0))
        offsets = check_timebase(checker, results)
        results.figure("side %s: slots %s cycles after their boundaries" % (side, offsets))
        if {"latency", "activity"} & set(checks):
            start, end = measured_window(checker)
            check_steering(checker, results, start, end)
        if "latency" in checks:
            check_top.check_latency(checker, results)
        if "activity" in checks:
            check_top.check_activity(checker, results)
            bil_clock(checker, results, start, end)
    except Exception as error:  # a crash of the checker is a failure
        import traceback
        traceback.print_exc()
        results.fail("testbench", "checker crashed: %s" % error)
    for stage, messages in sorted(results.failures.items()):
        print("FAIL side %s %s (%s): %d mismatches" % (side, stage, check_top.UNIT_OF_STAGE.get(stage, stage),
                                                       len(messages)))
    return not results.failures


if __name__ == "__main__":
    if len(sys.argv) != 3 or sys.argv[2] not in ("a", "b"):
        sys.exit("usage: check_follower.py <folder> <side>")
    sys.exit(0 if check(sys.argv[1], sys.argv[2]) else 1)
