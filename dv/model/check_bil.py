#!/usr/bin/env python3
# readings of the bil log and test formats where they leave a choice:
# - lines of one cycle may come in any order. The inputs of a cycle act in the order cfg, stim, sample,
#   slot, bit, and a burst that closes at a tick of that cycle is judged after them. The slot count and
#   its holdover and loss checks come after that judgement.
# - a log may start without a reset line, and then its first line is the first cycle out of reset.
# - a fine line logged in the cycle of a sample strobe belongs to the strobe before that one.
# - the peer hop is the hop itself, the message field plus one.
# - a message cut short by a commit that changes the role is logged in the cycle after the commit with the
#   bits whose ticks ended before it.
# - the lock time runs from the last bit of the follower's first steering message to its first lock event.
# - a status or peer line that repeats the line before it is an error, and so is a bit whose position
#   differs from the one given by the slot and sample lines before it.
# - the slot error of a follower slot is taken against the nearest leader slot, and slots within half of
#   the leader's last slot interval of the end of its log are not compared.
# - relock counts a reset of a locked follower as a loss of lock, and needs at least one loss.
# - stays_locked and relock set to false expect the opposite outcome.
import argparse
import bisect
import json
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import wci_bil_model as model  # noqa: E402

REPORT_LIMIT = 10
SIDES = ("a", "b")
ROLE_VALUES = {"leader": (model.LEADER,), "follower": (model.FOLLOWER,), "off": (0, 3)}
TEST_KEYS = {"name", "build", "leader", "roles", "clock_ps", "hop", "offset_ticks", "latency_cycles",
             "radio_latency_ps", "disturbances", "expect"}
EXPECT_KEYS = {"lock_within_ms", "locked_error_cycles", "unlocked_ok", "stays_locked", "relock", "events",
               "no_events", "coarse_min"}
DISTURBANCE_KINDS = {"loss", "bit_errors", "reset", "hop", "sleep"}


def report(results, label):
    inputs = ", ".join("%s %d" % (kind, results.inputs[kind]) for kind in model.INPUT_KINDS
                       if results.inputs[kind])
    checked = ", ".join("%s %d" % (stream, count) for stream, count in sorted(results.checked.items()))
    print("%s: inputs: %s" % (label, inputs or "none"))
    print("%s: outputs matched: %s" % (label, checked or "none"))
    if results.unsettled:
        print("%s: not settled before the end of the log: %s"
              % (label, ", ".join("%s %d" % item for item in sorted(results.unsettled.items()))))
    if not sum(results.inputs.values()):
        print("%s: FAIL no input event in the log" % label)
    for kind, text in results.failures[:REPORT_LIMIT]:
        print("%s: MISMATCH [%s] %s" % (label, kind, text))
    if len(results.failures) > REPORT_LIMIT:
        print("%s: %d more mismatches" % (label, len(results.failures) - REPORT_LIMIT))
    print("%s: %s" % (label, "PASS" if results.passed else "FAIL"))


def check_unit(path):
    results = model.replay(path)
    report(results, os.path.basename(path))
    return results.passed


# two-processor expectations

class Pair:
    def __init__(self, folder):
        self.folder = folder
        self.failed = False
        self.failures = []
        self.figures = []
        self.sides = {}
        self.leader = None
        self.follower = None

    def fail(self, text):
        self.failed = True
        self.failures.append(text)
        print("FAIL %s" % text)

    def good(self, text):
        print("PASS %s" % text)

    def outcome(self, condition, text):
        if condition:
            self.good(text)
        else:
            self.fail(text)

    def figure(self, text):
        self.figures.append(text)
        print("FIGURE %s" % text)


def role_table(test, pair):
    roles = test.get("roles")
    leader = test.get("leader")
    if roles is None:
        if leader not in SIDES:
            pair.fail("test.json names no leader side and no roles")
            return None
        roles = {side: ("leader" if side == leader else "follower") for side in SIDES}
    if set(roles) != set(SIDES) or any(role not in ROLE_VALUES for role in roles.values()):
        pair.fail("test.json roles must give leader, follower or off for a and b: %r" % roles)
        return None
    if leader is not None and roles.get(leader) != "leader":
        pair.fail("test.json leader %r is not a leader in its roles" % leader)
    return roles


def first_cfg(results):
    for line in results.lines:
        if line.kind == "cfg" and line.fields[0] not in (0, 3):
            return line
    return None


def cross_check(test, roles, sides, pair):
    for side, results in sides.items():
        line = first_cfg(results)
        role = roles[side]
        if role == "off":
            if line is not None:
                pair.fail("%s is off in test.json, but its log sets role %d (%r)" % (side, line.fields[0], line))
            continue
        if line is None or line.fields[0] not in ROLE_VALUES[role]:
            pair.fail("%s is %s in test.json, but its log sets no such role" % (side, role))
            continue
        values = dict(zip(model.CFG_FIELDS, line.fields))
        if "hop" in test and values["hop"] != test["hop"]:
            pair.fail("%s: hop %d in its log, %r in test.json" % (side, values["hop"], test["hop"]))
        if role == "follower":
            for key, name in (("offset_ticks", "offset"), ("latency_cycles", "latency")):
                if key in test and values[name] != test[key]:
                    pair.fail("%s: %s %d in its log, %r in test.json" % (side, name, values[name], test[key]))


def events_of(results, name):
    return [line for line in results.lines if line.kind == "event" and line.fields[0] == name]


def lock_drops(results):
    drops, gains = [], []
    locked = 0
    for line in results.lines:
        if line.kind == "reset" and line.fields[0] == 1:
            if locked:
                drops.append(line.time)
            locked = 0
        elif line.kind == "status":
            if line.fields[0] and not locked:
                gains.append(line.time)
            elif locked and not line.fields[0]:
                drops.append(line.time)
            locked = line.fields[0]
    return drops, gains


def slot_errors(test, leader, follower, pair, windows):
    period = test["clock_ps"]
    leader_times = [line.time for line in leader.lines if line.kind == "slot"]
    if not leader_times:
        return None
    first_lock = events_of(follower, "lock")
    if not first_lock:
        return None
    start = first_lock[0].time
    offset = 32 * test.get("offset_ticks", 0)
    follower_period = period[pair.follower]
    if len(leader_times) > 1:
        interval = leader_times[-1] - leader_times[-2]
    else:
        interval = 4000 * test["hop"] * period[pair.leader]
    leader_end = leader.lines[-1].time
    errors = []
    skipped = 0
    for line in follower.lines:
        if line.kind != "slot" or line.time < start:
            continue
        if any(low <= line.time <= high for low, high in windows):
            continue
        target = line.time - offset * follower_period
        if target > leader_end - interval / 2:
            skipped += 1
            continue
        index = bisect.bisect_left(leader_times, target)
        nearest = min((leader_times[i] for i in (index - 1, index) if 0 <= i < len(leader_times)),
                      key=lambda time: abs(target - time))
        errors.append(((line.time - nearest) / follower_period - offset, line))
    if skipped:
        print("NOTE %d follower slots past the end of the leader's log are not compared" % skipped)
    return errors


def check_expect(test, roles, sides, pair):
    expect = test.get("expect", {})
    unknown = set(expect) - EXPECT_KEYS
    if unknown:
        pair.fail("unknown expect keys: %s" % ", ".join(sorted(unknown)))
    followers = [side for side in SIDES if roles[side] == "follower"]
    leaders = [side for side in SIDES if roles[side] == "leader"]
    pair.follower = followers[0] if len(followers) == 1 else None
    pair.leader = leaders[0] if len(leaders) == 1 else None
    follower = sides.get(pair.follower)
    leader = sides.get(pair.leader)

    windows = []
    for entry in expect.get("unlocked_ok", []):
        if not (isinstance(entry, list) and len(entry) == 2 and entry[0] <= entry[1]):
            pair.fail("unlocked_ok entry %r is not a [from_ps, to_ps] window" % (entry,))
        else:
            windows.append(tuple(entry))

    # lock time
    lock_time = None
    if follower is not None and follower.observations["steering"]:
        first = follower.observations["steering"][0][1]
        locks = [line.time for line in events_of(follower, "lock") if line.time >= first]
        if locks:
            lock_time = (locks[0] - first) / 1e9
            pair.figure("lock time %.3f ms (%s, from the first steering message)" % (lock_time, pair.follower))
    if "lock_within_ms" in expect:
        if lock_time is None:
            pair.fail("lock_within_ms: the follower has no steering message followed by a lock")
        else:
            pair.outcome(lock_time <= expect["lock_within_ms"],
                         "lock_within_ms: %.3f ms against %s ms" % (lock_time, expect["lock_within_ms"]))

    # slot error
    errors = None
    if follower is not None and leader is not None and "clock_ps" in test and "hop" in test:
        errors = slot_errors(test, leader, follower, pair, windows)
        if errors:
            worst, line = max(errors, key=lambda item: abs(item[0]))
            pair.figure("largest locked slot error %.1f cycles over %d follower slots (slot at %d ps)"
                        % (abs(worst), len(errors), line.time))
    if "locked_error_cycles" in expect:
        if not errors:
            pair.fail("locked_error_cycles: no locked follower slot to compare")
        else:
            bound = expect["locked_error_cycles"]
            outside = [(error, line) for error, line in errors if abs(error) > bound]
            text = "locked_error_cycles: %d of %d slots beyond %s cycles" % (len(outside), len(errors), bound)
            if outside:
                text += ", first at %d ps (%.1f cycles)" % (outside[0][1].time, outside[0][0])
            pair.outcome(not outside, text)

    if "stays_locked" in expect:
        locks = events_of(follower, "lock") if follower is not None else []
        if not locks:
            pair.fail("stays_locked: the follower never locks")
        else:
            unlocks = [line for line in events_of(follower, "unlock") if line.cycle >= locks[0].cycle]
            stays = not unlocks
            pair.outcome(stays == bool(expect["stays_locked"]),
                         "stays_locked: %d unlock events after the first lock" % len(unlocks))

    if "relock" in expect:
        if follower is None:
            pair.fail("relock: no follower")
        else:
            drops, gains = lock_drops(follower)
            if not drops:
                pair.fail("relock: the follower never loses lock")
            else:
                again = [any(gain > drop for gain in gains) for drop in drops]
                if expect["relock"]:
                    pair.outcome(all(again), "relock: %d of %d losses of lock regained" % (sum(again), len(drops)))
                else:
                    pair.outcome(not again[-1], "relock false: the last loss of lock is not regained")

    for key, wanted in (("events", True), ("no_events", False)):
        table = expect.get(key, {})
        if not isinstance(table, dict):
            pair.fail("%s must map sides to event names" % key)
            continue
        for side, names in table.items():
            if side not in SIDES or not isinstance(names, list):
                pair.fail("%s: bad side %r or list %r" % (key, side, names))
                continue
            for name in names:
                if name not in model.EVENT_NAMES:
                    pair.fail("%s: unknown event %r" % (key, name))
                    continue
                count = len(events_of(sides[side], name))
                pair.outcome((count > 0) == wanted, "%s: %s %s %d times" % (key, side, name, count))

    if "coarse_min" in expect:
        if follower is None:
            pair.fail("coarse_min: no follower")
        else:
            count = sum(1 for line in follower.lines if line.kind == "coarse")
            pair.outcome(count >= expect["coarse_min"], "coarse_min: %d coarse steps against %s"
                         % (count, expect["coarse_min"]))


def check_pair(folder):
    pair = Pair(folder)
    path = os.path.join(folder, "test.json")
    try:
        with open(path) as handle:
            test = json.load(handle)
    except (OSError, ValueError) as error:
        pair.fail("cannot read %s: %s" % (path, error))
        return pair
    if not isinstance(test, dict) or not isinstance(test.get("expect", {}), dict):
        pair.fail("%s is not a test description" % path)
        return pair
    extra = set(test) - TEST_KEYS
    if extra:
        pair.fail("unknown keys in test.json: %s" % ", ".join(sorted(extra)))
    for entry in test.get("disturbances", []):
        if not isinstance(entry, dict) or entry.get("kind") not in DISTURBANCE_KINDS:
            pair.fail("unknown disturbance %r" % (entry,))
    print("test %s" % test.get("name", folder))
    roles = role_table(test, pair)
    if roles is None:
        return pair

    sides = pair.sides
    for side in SIDES:
        log = os.path.join(folder, "%s.bil.log" % side)
        if not os.path.isfile(log):
            pair.fail("%s is missing" % log)
            continue
        results = model.replay(log, side)
        report(results, "%s.bil.log" % side)
        if not results.passed:
            pair.failed = True
        sides[side] = results
    if len(sides) != len(SIDES):
        return pair
    cross_check(test, roles, sides, pair)
    check_expect(test, roles, sides, pair)
    print("%s %s" % ("FAIL" if pair.failed else "PASS", test.get("name", folder)))
    return pair


def main():
    parser = argparse.ArgumentParser()
    mode = parser.add_mutually_exclusive_group(required=True)
    mode.add_argument("--unit", metavar="LOG")
    mode.add_argument("--pair", metavar="FOLDER")
    args = parser.parse_args()
    try:
        passed = check_unit(args.unit) if args.unit else not check_pair(args.pair).failed
    except Exception as error:
        print("FAIL checker error: %s: %s" % (type(error).__name__, error))
        raise
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
