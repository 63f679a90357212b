#!/usr/bin/env python3
import bisect
import json
import os
import re
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import wci_bil_model as bil_model  # noqa: E402

CFG_INTERVAL = bil_model.CFG_FIELDS.index("interval")
CFG_LOSS_COUNT = bil_model.CFG_FIELDS.index("loss_count")
CFG_HOP = bil_model.CFG_FIELDS.index("hop")

class Failed(Exception):
    pass


def read_log(path):
    if not os.path.isfile(path):
        raise Failed("%s is missing" % path)
    events = []
    with open(path) as handle:
        for number, text in enumerate(handle, start=1):
            parts = text.split()
            if len(parts) < 3 or not parts[0].isdigit() or not parts[1].isdigit():
                raise Failed("%s:%d cannot be parsed: %s" % (path, number, text.strip()))
            events.append((int(parts[0]), int(parts[1]), parts[2], parts[3:]))
    if not events:
        raise Failed("%s is empty" % path)
    return events


def simulation(folder, status):
    path = os.path.join(folder, "sim.log")
    if not os.path.isfile(path):
        raise Failed("sim.log is missing")
    text = open(path, errors="replace").read()
    assertions = len([line for line in text.splitlines()
                      if "Assertion failed in" in line and "wci_tb_bil.finish_test" not in line])
    errors = len(re.findall(r"^ERROR ", text, re.M))
    print("simulation: exit status %s, %d assertions failed, %d testbench errors" % (status, assertions,
                                                                                   errors))
    if "PASS simulation" not in text:
        raise Failed("the simulation did not pass")
    if status != "0" or assertions or errors or re.search(r"^%Error", text, re.M):
        raise Failed("the simulation reported errors")


def follower_of(test):
    return "b" if test["leader"] == "a" else "a"


def states(events):
    """Locked flag after every status line, by cycle."""
    locked = []
    for cycle, _, kind, fields in events:
        if kind == "status":
            locked.append((cycle, fields[0] == "1"))
    return locked


def locked_at(locked, cycle):
    value = False
    for at, flag in locked:
        if at > cycle:
            break
        value = flag
    return value


def by_time(events, kind):
    return [(time_ps, cycle, fields) for cycle, time_ps, k, fields in events if k == kind]


# Timebase corrections (Washoe-CI interface specification, section Corrections), from the sample, slot,
# fine and coarse lines of one side. A fine request goes to the next cycle with c = 2001, a coarse step of
# k samples lengthens the slot interval in progress, or the next one when it is requested in a boundary
# period between the boundary and its slot.
CORRECTION_CYCLE = 2001
BOUNDARY_CYCLE = 512


def segments(events):
    """The events of every stretch out of reset."""
    part = []
    for event in events:
        if event[2] == "reset":
            if part:
                yield part
            part = []
        else:
            part.append(event)
    if part:
        yield part


def timebase(side, events):
    periods = corrected = intervals = steps = 0
    for part in segments(events):
        samples = [cycle for cycle, _, kind, _ in part if kind == "sample"]
        slots = [(cycle, int(fields[0]), int(fields[1])) for cycle, _, kind, fields in part if kind == "slot"]
        fines = [(cycle, fields[0]) for cycle, _, kind, fields in part if kind == "fine"]
        coarses = [(cycle, int(fields[0])) for cycle, _, kind, fields in part if kind == "coarse"]

        # one correction per sample period, in the period of the next c = 2001
        applied = {}
        waiting_until = -1
        for cycle, direction in fines:
            index = bisect.bisect_right(samples, cycle) - 1
            if index < 0:
                raise Failed("side %s: fine request at %d before the first sample" % (side, cycle))
            target = index if cycle - samples[index] < CORRECTION_CYCLE else index + 1
            if target <= waiting_until:
                continue
            applied[target] = 1 if direction == "+1" else -1
            waiting_until = target
        for index in range(len(samples) - 1):
            length = samples[index + 1] - samples[index]
            expected = 4000 + applied.get(index, 0)
            if length != expected:
                raise Failed("side %s: sample period at cycle %d has %d cycles, expected %d"
                             % (side, samples[index], length, expected))
            periods += 1
            corrected += expected != 4000

        # slot intervals of hop samples, plus k for the slot that ends a coarse step
        carriers = {}
        pending_until = -1
        for cycle, k in coarses:
            following = [i for i, slot in enumerate(slots) if slot[0] > cycle]
            if not following or following[0] <= pending_until:
                continue
            first = following[0]
            index = bisect.bisect_right(samples, cycle) - 1
            same_period = index >= 0 and bisect.bisect_right(samples, slots[first][0]) - 1 == index
            position = cycle - samples[index] if index >= 0 else 0
            if same_period and position > BOUNDARY_CYCLE:
                choices = {first + 1}
            elif same_period and position == BOUNDARY_CYCLE:
                choices = {first, first + 1}
            else:
                choices = {first}
            carriers[cycle] = (k, choices)
            pending_until = max(choices)
        carried = {i for i, slot in enumerate(slots) if slot[1]}
        for cycle, (k, choices) in carriers.items():
            hits = [i for i in choices if i < len(slots) and slots[i][1] == k]
            if not hits and max(choices) < len(slots):
                raise Failed("side %s: coarse step of %d requested at cycle %d ends at no slot"
                             % (side, k, cycle))
            carried -= set(hits)
            steps += bool(hits)
        if carried:
            raise Failed("side %s: slot at cycle %d carries a coarse step that was not requested"
                         % (side, slots[min(carried)][0]))
        for index in range(len(slots) - 1):
            start, end = slots[index][0], slots[index + 1][0]
            count = bisect.bisect_left(samples, end) - bisect.bisect_right(samples, start)
            expected = slots[index][2] + slots[index + 1][1]
            if count != expected:
                raise Failed("side %s: slot interval from cycle %d has %d samples, expected %d"
                             % (side, start, count, expected))
            intervals += 1
    print("timebase %s: %d sample periods, %d corrected, %d slot intervals, %d coarse steps"
          % (side, periods, corrected, intervals, steps))


# cases that test.json does not state, each must be reached

def case_holdover(test, logs, folder):
    follower = follower_of(test)
    events = logs[follower]
    locked = states(events)
    for item in test["disturbances"]:
        if item["kind"] != "loss":
            continue
        slots = [(t, c) for t, c, _ in by_time(events, "slot") if item["from_ps"] <= t < item["to_ps"]]
        bits = [t for t, _, _ in by_time(events, "bit") if item["from_ps"] <= t < item["to_ps"]]
        interval = 1
        for cycle, _, kind, fields in events:
            if kind == "cfg":
                interval = max(1, int(fields[CFG_INTERVAL]))
        if len(slots) < interval + 2:
            raise Failed("the loss window holds %d follower slots, fewer than interval + 2" % len(slots))
        last_bit = max(bits, default=item["from_ps"])
        quiet = [c for t, c in slots if t > last_bit]
        if len(quiet) < interval + 1 or not locked_at(locked, quiet[0]):
            raise Failed("the follower did not enter holdover while locked")
        print("case: %d follower slots without a message in the loss window, locked at its start"
              % len(quiet))


def case_hop_change(test, logs, sides):
    for side in sides:
        changes = [item for item in test["disturbances"] if item["kind"] == "hop" and item["side"] == side]
        for item in changes:
            seen = [t for t, _, fields in by_time(logs[side], "cfg")
                    if t >= item["at_ps"] and int(fields[CFG_HOP]) == item["hop"]]
            if not seen:
                raise Failed("side %s never took hop %d" % (side, item["hop"]))
            print("case: side %s at hop %d from %.3f ms" % (side, item["hop"], seen[0] / 1e9))


def case_coarse_with_hop(test, logs, folder):
    follower = follower_of(test)
    new_hop = [item["hop"] for item in test["disturbances"] if item["kind"] == "hop"][0]
    slots = by_time(logs[follower], "slot")
    for index in range(1, len(slots)):
        _, _, fields = slots[index]
        _, _, before = slots[index - 1]
        if int(fields[0]) > 0 and int(fields[1]) == new_hop and int(before[1]) != new_hop:
            print("case: the slot at %.3f ms ends a coarse step of %s samples and starts hop %d"
                  % (slots[index][0] / 1e9, fields[0], new_hop))
            return
    raise Failed("no coarse step ended in the slot that started hop %d" % new_hop)


def case_roles(test, logs, folder):
    for side in ("a", "b"):
        roles = [int(fields[0]) for _, _, fields in by_time(logs[side], "cfg")]
        if 1 not in roles or 2 not in roles[roles.index(1):]:
            raise Failed("side %s did not run as leader and then as follower" % side)
    print("case: both sides leaders, then both followers")


def case_reset(test, logs, folder):
    for item in test["disturbances"]:
        if item["kind"] != "reset":
            continue
        resets = [t for t, _, fields in by_time(logs[item["side"]], "reset")
                  if fields[0] == "1" and t >= item["at_ps"]]
        if not resets:
            raise Failed("side %s was not reset" % item["side"])
        print("case: side %s reset at %.3f ms" % (item["side"], resets[0] / 1e9))


def case_sleep(test, logs, folder):
    for item in test["disturbances"]:
        if item["kind"] != "sleep":
            continue
        events = logs[item["side"]]
        locked = states(logs[follower_of(test)])
        asleep = [(t, c) for t, c, fields in by_time(events, "stim") if fields[2] == "1" and t > item["from_ps"]]
        if not asleep:
            raise Failed("side %s did not fall asleep" % item["side"])
        follower_cycle = [c for t, c, _ in by_time(logs[follower_of(test)], "slot") if t >= asleep[0][0]]
        if not follower_cycle or not locked_at(locked, follower_cycle[0]):
            raise Failed("side %s fell asleep while the follower was unlocked" % item["side"])
        print("case: side %s asleep from %.3f ms while locked" % (item["side"], asleep[0][0] / 1e9))


def read_radio(folder):
    """Messages of radio.log as (start, sender, receiver, outcome), and the first lock of each side."""
    path = os.path.join(folder, "radio.log")
    if not os.path.isfile(path):
        raise Failed("radio.log is missing")
    messages, locks = [], {}
    with open(path) as handle:
        for number, text in enumerate(handle, start=1):
            parts = text.split()
            if len(parts) == 7 and parts[0].isdigit():
                messages.append((int(parts[0]), parts[1], parts[2], parts[3]))
            elif len(parts) == 3 and parts[0].isdigit() and parts[2] == "lock":
                locks.setdefault(parts[1], int(parts[0]))
            else:
                raise Failed("radio.log:%d cannot be parsed: %s" % (number, text.strip()))
    return sorted(messages), locks


def lock_losses(folder):
    losses = []
    with open(os.path.join(folder, "radio.txt")) as handle:
        for text in handle:
            parts = text.split()
            if parts and parts[0] == "loss_after_lock":
                losses.append((parts[1], int(parts[2]), int(parts[3])))
    return losses


def first_event(events, name):
    times = [t for t, _, fields in by_time(events, "event") if fields[0] == name]
    return times[0] if times else None


def case_lock_loss(test, logs, folder):
    losses = lock_losses(folder)
    if len(losses) != 1:
        raise Failed("radio.txt has %d losses after a lock, expected one" % len(losses))
    side, skip, count = losses[0]
    if side != follower_of(test):
        raise Failed("the loss after the lock is not at the follower")
    events = logs[side]
    messages, radio_locks = read_radio(folder)
    lock_ps = first_event(events, "lock")
    if lock_ps is None or side not in radio_locks:
        raise Failed("the follower never locked")
    period = test["clock_ps"][side]
    if abs(radio_locks[side] - lock_ps) > period:
        raise Failed("the radio saw the lock at %d ps, the bil log at %d ps" % (radio_locks[side], lock_ps))

    # leader messages after the lock: skip delivered, count lost, then one delivered
    incoming = [m for m in messages if m[2] == side]
    after = [m for m in incoming if m[0] > radio_locks[side]]
    if len(after) < skip + count + 1:
        raise Failed("only %d leader messages after the lock" % len(after))
    outcomes = [m[3] for m in after[:skip + count + 1]]
    wanted = ["delivered"] * skip + ["lost"] * count + ["delivered"]
    if outcomes != wanted:
        raise Failed("leader messages after the lock were %s" % " ".join(outcomes))
    if [m[3] for m in incoming].count("lost") != count:
        raise Failed("the radio lost other leader messages as well")
    first_lost, last_lost = after[skip], after[skip + count - 1]

    # the follower slots between the last steering message and the next one
    bits = [t for t, _, _ in by_time(events, "bit")]
    before = [t for t in bits if t < first_lost[0]]
    later = [t for t in bits if t > last_lost[0]]
    if not before or not later:
        raise Failed("no received bits around the loss")
    if skip == 0 and not before[-1] < lock_ps < first_lost[0]:
        raise Failed("the last message before the loss is not the lock message")
    gap = [(t, c) for t, c, _ in by_time(events, "slot") if before[-1] < t < later[0]]
    loss_count = None
    for t, _, fields in by_time(events, "cfg"):
        if t < first_lost[0]:
            loss_count = int(fields[CFG_LOSS_COUNT])
    locked = states(events)
    if len(gap) != count + 1:
        raise Failed("%d follower slots without a steering message, expected %d" % (len(gap), count + 1))
    if loss_count is None or len(gap) >= loss_count:
        raise Failed("%d slots without a steering message reach the loss count %s" % (len(gap), loss_count))
    if not locked_at(locked, gap[0][1]):
        raise Failed("the follower was not locked when the messages stopped")
    start = "at the lock message" if skip == 0 else "%d leader messages after the lock" % skip
    print("case: lock at %.3f ms, %d leader messages lost from %.3f ms (%s), %d follower slots without a "
          "steering message against a loss count of %d" % (lock_ps / 1e9, count, first_lost[0] / 1e9, start,
                                                           len(gap), loss_count))


def case_overlap(test, logs, folder):
    follower = follower_of(test)
    messages, _ = read_radio(folder)
    lock_ps = first_event(logs[follower], "lock")
    limit = lock_ps if lock_ps is not None else float("inf")
    clashes = [m for m in messages if m[0] < limit and m[3] in ("deaf", "cut")]
    if not clashes:
        raise Failed("no message met the other side's message before the lock")
    kinds = ", ".join("%d %s from %s" % (len([m for m in clashes if (m[1], m[3]) == key]), key[1], key[0])
                      for key in sorted({(m[1], m[3]) for m in clashes}))
    print("case: %d messages met the other side's message before the lock (%s), the first at %.3f ms"
          % (len(clashes), kinds, clashes[0][0] / 1e9))


def case_slew_loss(test, logs, folder):
    follower = follower_of(test)
    events = logs[follower]
    messages, _ = read_radio(folder)
    lock_ps = first_event(events, "lock")
    for item in test["disturbances"]:
        if item["kind"] != "loss":
            continue
        lost = [m for m in messages if item["from_ps"] <= m[0] < item["to_ps"] and m[3] == "lost"]
        if len(lost) != 1 or lost[0][2] != follower:
            raise Failed("the loss window lost %d messages, expected one to the follower" % len(lost))
        status = [fields for t, _, fields in by_time(events, "status") if t < lost[0][0]]
        if not status or status[-1][0] != "0" or int(status[-1][2]) == 0:
            raise Failed("the follower was not slewing unlocked when the message was lost")
        if lock_ps is None or lock_ps < lost[0][0]:
            raise Failed("the follower did not lock after the lost message")
        print("case: leader message at %.3f ms lost while unlocked with an error of %s cycles and a frequency "
              "word of %s, lock at %.3f ms" % (lost[0][0] / 1e9, status[-1][1], status[-1][2], lock_ps / 1e9))


CASES = {
    "bil-holdover": case_holdover,
    "bil-holdover-100ppm": case_lock_loss,
    "bil-holdover-at-lock": case_lock_loss,
    "bil-holdover-long-hop32": case_lock_loss,
    "bil-holdover-long-hop32-15ppm": case_lock_loss,
    "bil-slew-loss-hop32": case_slew_loss,
    "bil-overlap-lock": case_overlap,
    "bil-overlap-lock-100ppm": case_overlap,
    "bil-hop-one-side": lambda test, logs, folder: case_hop_change(test, logs, [follower_of(test)]),
    "bil-hop-both": lambda test, logs, folder: case_hop_change(test, logs, ["a", "b"]),
    "bil-hop-both-coarse": case_coarse_with_hop,
    "bil-hop-both-coarse-10ppm": case_coarse_with_hop,
    "bil-role-conflict": case_roles,
    "bil-reset-leader": case_reset,
    "bil-reset-leader-near": case_reset,
    "bil-reset-follower": case_reset,
    "bil-reset-follower-near": case_reset,
    "bil-sleep-one-side": case_sleep,
}


def sides(folder):
    """Frames of both sides against the top-level reference model, each on its own timebase."""
    import check_follower

    failed = [side for side in ("a", "b") if not check_follower.check(folder, side)]
    if failed:
        raise Failed("side %s fails the checks of the reference model" % " and ".join(failed))


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: check_bench.py <folder> <simulation exit status>")
    folder, status = sys.argv[1:3]
    try:
        path = os.path.join(folder, "test.json")
        if not os.path.isfile(path):
            raise Failed("test.json is missing")
        test = json.load(open(path))
        simulation(folder, status)
        logs = {side: read_log(os.path.join(folder, "%s.bil.log" % side)) for side in ("a", "b")}
        for side in ("a", "b"):
            timebase(side, logs[side])
        if test["name"] in CASES:
            CASES[test["name"]](test, logs, folder)
        sides(folder)
    except Failed as failure:
        print("FAIL bench %s: %s" % (os.path.basename(folder.rstrip("/")), failure))
        sys.exit(1)
    print("PASS bench %s" % test["name"])


if __name__ == "__main__":
    main()
