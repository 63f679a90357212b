#!/usr/bin/env python3
import bisect
import json
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import check_top  # noqa: E402

SAMPLE_CYCLES = 4000
BOUNDARY_CYCLE = 512
SLOT_CYCLES = 2400
UNIT_BIL = 11
KNOWN_CHECKS = {"chain", "no_drop", "latency", "activity"}


def read_bil(path):
    lines = []
    with open(path) as handle:
        for text in handle:
            parts = text.split()
            lines.append((int(parts[0]), parts[2], parts[3:]))
    return lines


class FollowerChecker(check_top.Checker):
    """The single-processor checker on one side of a two-processor test, on the side's own timebase.

    The side's monitor, APB and setup files are in a folder of its own, its implant log and bil log are
    in the test folder. Times are the cycles of the side's own clock."""

    def __init__(self, test, build, folder, side, results):
        self.link_path = os.path.join(folder, "%s.link.log" % side)
        bil = read_bil(os.path.join(folder, "%s.bil.log" % side))
        self.bil = bil
        self.samples = [cycle for cycle, kind, _ in bil if kind == "sample"]
        self.bil_slots = [(cycle, int(fields[0]), int(fields[1])) for cycle, kind, fields in bil if kind == "slot"]
        self.record_cycles = {}
        super().__init__(test, build, os.path.join(folder, side), results)
        self.slots = [cycle for cycle, tag, fields in self.events if tag == "TICK" and fields[0] == "slot"]

    def read_link(self):
        """Frames of the implant log, which is on the tick grid, keyed by the cycle in which they start."""
        frames, answers, dropped = check_top.parse_link(self.link_path)
        cycles = {}
        with open(self.link_path) as handle:
            for text in handle:
                parts = text.split()
                if len(parts) == 4 and parts[1] == "cycles":
                    cycles[int(parts[0])] = (int(parts[2]), int(parts[3]))
        keyed = {}
        for time, frame in frames.items():
            if time not in cycles:
                raise RuntimeError("frame at tick time %d of %s has no cycles line" % (time, self.link_path))
            start, record = cycles[time]
            keyed[start] = frame
            self.record_cycles[start] = record
        return keyed, answers, dropped

    # A boundary lies at c = 512 of its sample period, and the next one hop + k sample periods later,
    # where k is the coarse step carried by the slot that ends the interval.
    def boundary_after(self, cycle, hop):
        index = bisect.bisect_right(self.samples, cycle) - 1
        carrier = [k for slot, k, _ in self.bil_slots if slot > cycle + SLOT_CYCLES + 1]
        if index < 0 or not carrier or index + hop + carrier[0] >= len(self.samples):
            return None
        return self.samples[index + hop + carrier[0]] + BOUNDARY_CYCLE

    def slot_after(self, boundary):
        index = bisect.bisect_right(self.slots, boundary)
        return self.slots[index] if index < len(self.slots) else boundary + SLOT_CYCLES

    def record_bit(self, slot):
        return self.record_cycles.get(slot + 1)

    # The scheduler and link models keep the nominal timebase and know no coarse step, so the pulse records
    # and slot decisions of a follower are not compared. The implant model checks every frame on the tick
    # grid instead.
    def on_slot(self, cycle, slot_frame, hop, frame_id):
        self.count("slots")

    def on_PULSE(self, cycle, fields):
        self.count("pulse_records")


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


def check(folder):
    """Runs the follower checks of a two-processor test and returns True when they pass."""
    results = check_top.Results()
    test = json.load(open(os.path.join(folder, "test.json")))
    followers = [side for side, role in test["roles"].items() if role == "follower"]
    if len(followers) != 1:
        print("FAIL follower: test.json names %d followers" % len(followers))
        return False
    side = followers[0]
    try:
        checker = FollowerChecker(test["name"], test["build"], folder, side, results)
        checker.build_name = test["build"]
        checker.run()
        checks = checker.setup["checks"]
        stats = checker.stats
        print("STATS %s" % {k: v for k, v in stats.items() if not isinstance(v, list)})
        for name in checks:
            results.expect("testbench", name in KNOWN_CHECKS, "check %s is not implemented for a follower" % name)
        results.expect("frames", stats.get("frames", 0) > 0, "no analysis frame")
        if "chain" in checks:
            for name in ("fft_frames", "env_frames", "feat_frames", "tree_frames", "strategy_checked",
                         "sel_records", "map_records"):
                results.expect("testbench", stats.get(name, 0) > 0, "no %s checked" % name)
            # the accessory check counts sample periods of 4,000 cycles and is left out
            check_top.check_decimator(checker, results)
        if "no_drop" in checks:
            results.expect("frames", stats.get("drop_events", 0) == 0, "%d drops" % stats.get("drop_events", 0))
        offsets = check_timebase(checker, results)
        results.figure("follower: slots %s cycles after their boundaries" % offsets)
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
        print("FAIL %s (%s): %d mismatches" % (stage, check_top.UNIT_OF_STAGE.get(stage, stage), len(messages)))
    return not results.failures


if __name__ == "__main__":
    if len(sys.argv) != 2:
        sys.exit("usage: check_follower.py <folder>")
    sys.exit(0 if check(sys.argv[1]) else 1)
