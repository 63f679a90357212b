#!/usr/bin/env python3
import argparse
import bisect
import copy
import multiprocessing
import os
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import test_bil_model as bench  # noqa: E402

LEADER_CLOCK_PS = bench.LEADER_CLOCK_PS
LAST_START = 20
RECOVERY_SLOTS = 40
SHORT_CASES = ((8, 100, 2010, "coarse step, -1990 left"), (8, 100, 15, "small error"),
               (32, -100, 1990, "no step"), (32, 100, -1990, "no step"))


def case_setup(hop, drift_ppm, delay_ps, cfg):
    setup = bench.lock_setup("sweep", hop, delay_ps, 1000, {})
    setup["clock_ps"] = {"a": LEADER_CLOCK_PS, "b": LEADER_CLOCK_PS * (1 + drift_ppm * 1e-6)}
    setup["cfg"] = {"b": dict(cfg)}
    setup["record"] = False
    return setup


def slot_errors(leader, follower, since):
    times = [entry[0] for entry in leader.slot_log]
    half = (times[-1] - times[-2]) / 2
    errors = []
    for moment, locked in follower.slot_log:
        if moment < since:
            continue
        # the leader slot that matches the last follower slots may not have come yet
        if moment > times[-1] - half:
            break
        if not locked:
            return errors, True
        index = bisect.bisect_left(times, moment)
        nearest = min((times[i] for i in (index - 1, index) if 0 <= i < len(times)),
                      key=lambda value: abs(moment - value))
        errors.append((moment - nearest) / follower.clock)
    return errors, False


def trim(side, keep=4):
    del side.slot_log[:-keep]


def run_steering(simulation, side, count, limit_ps):
    target = side.steered + count
    simulation.run(limit_ps, lambda: side.steered >= target)
    return side.steered >= target


def run_slots(simulation, side, count, limit_ps):
    target = len(side.slot_log) + count
    simulation.run(limit_ps, lambda: len(side.slot_log) >= target or not side.locked)


def run_case(case):
    hop, drift_ppm, delay_ps, label, cfg, holdovers = case
    setup = case_setup(hop, drift_ppm, delay_ps, cfg)
    simulation = bench.build(setup)
    leader, follower = simulation.sides["a"], simulation.sides["b"]
    limit_ps = setup["end_ps"]
    simulation.run(limit_ps, lambda: bool(follower.locks))
    result = {"hop": hop, "drift": drift_ppm, "cfg": cfg, "delay": delay_ps, "label": label, "lock_ms": None,
              "first_error": None, "worst": 0.0, "worst_case": None, "worst_at_lock": 0.0,
              "failures": []}
    steering = simulation.steering.get("b")
    result["first_error"] = steering[1] if steering else None
    if not follower.locks:
        result["failures"].append("no lock within %.0f ms" % (limit_ps / 1e9))
        return result
    lock_ps = follower.locks[0]
    result["lock_ms"] = (lock_ps - simulation.valid["b"]) / 1e9
    result["lock_error"] = follower.phase

    def note(errors, where, at_lock=False):
        for value in errors:
            if abs(value) > abs(result["worst"]):
                result["worst"] = value
                result["worst_case"] = where
            if at_lock:
                result["worst_at_lock"] = max(result["worst_at_lock"], abs(value))

    # holdovers branch from the state after each steering message, the lock message first
    trim(leader)
    follower.slot_log = []
    for start in range(LAST_START + 1):
        if start:
            if not run_steering(simulation, follower, 1, limit_ps) or not follower.locked:
                result["failures"].append("lost lock %d messages after lock without a holdover" % start)
                break
        base = copy.deepcopy(simulation)
        errors, _ = slot_errors(leader, follower, lock_ps)
        note(errors, "no holdover, %d messages after lock" % start)
        trim(leader)
        del follower.slot_log[:]
        if not holdovers:
            continue
        hold = base
        hold_leader, hold_follower = hold.sides["a"], hold.sides["b"]
        hold_follower.slot_log = []
        hold_leader.drop = holdovers
        for lost in range(1, holdovers + 1):
            hold.run(limit_ps, lambda: hold_leader.dropped >= lost)
            branch = copy.deepcopy(hold)
            branch_leader, branch_follower = branch.sides["a"], branch.sides["b"]
            branch_leader.drop = 0
            run_slots(branch, branch_follower, lost + RECOVERY_SLOTS, limit_ps)
            errors, unlocked = slot_errors(branch_leader, branch_follower, 0)
            where = "holdover of %d messages after message %d from lock" % (lost, start)
            note(errors, where, start == 0)
            if unlocked and lost + 1 < cfg["loss_count"]:
                result["failures"].append("unlocked in the " + where)
    if follower.locked:
        run_slots(simulation, follower, RECOVERY_SLOTS, limit_ps)
        errors, _ = slot_errors(leader, follower, 0)
        note(errors, "no holdover, after message %d from lock" % LAST_START)
    return result


def first_error(hop, drift_ppm, cfg, delay_ps):
    probe = bench.build(case_setup(hop, drift_ppm, delay_ps, cfg))
    probe.run(200e9, lambda: "b" in probe.steering)
    return probe.steering["b"][1], probe.sides["b"].clock


# the release delay is corrected until the first steering message has exactly the error aimed at
def aim(hop, drift_ppm, cfg, target):
    slot_ps = 4000 * hop * LEADER_CLOCK_PS
    delay = 0.0
    for _ in range(6):
        error, clock = first_error(hop, drift_ppm, cfg, delay)
        if error == target:
            return delay, error
        delay = (delay + bench.model.wrap(error - target, 4000 * hop) * clock) % slot_ps
    raise RuntimeError("hop %d, %+d ppm: no release delay gives a first error of %d" % (hop, drift_ppm, target))


def run_safely(case):
    try:
        return run_case(case)
    except Exception as error:
        hop, drift_ppm, delay_ps, label, cfg, _ = case
        return {"hop": hop, "drift": drift_ppm, "cfg": cfg, "delay": delay_ps, "label": label, "lock_ms": None,
                "first_error": None, "worst": 0.0, "worst_case": None, "worst_at_lock": 0.0,
                "failures": ["cannot run: %s: %s" % (type(error).__name__, error)]}


def phase_delays(hop, drift_ppm, cfg, count):
    targets = [(-2010, "coarse step, 1990 left"), (2010, "coarse step, -1990 left"), (-1990, "no step"),
               (1990, "no step")]
    targets += [(error, "small error") for error in (-16, -15, -14, 14, 15, 16)]
    targets += [(round(-2000 * hop + 4000 * hop * index / count), "spread %d of %d" % (index, count))
                for index in range(count)]
    delays = []
    for target, label in targets:
        delay, error = aim(hop, drift_ppm, cfg, target)
        delays.append((delay, "aimed at %d, %s" % (target, label)))
    return delays


def cases(hops, drifts, phases, changes=None):
    for hop in hops:
        cfg = dict(bench.loop_settings(hop), **(changes or {}))
        for drift in drifts:
            for delay, label in phase_delays(hop, drift, cfg, phases):
                yield hop, drift, delay, label, cfg, cfg["loss_count"] - 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--short", action="store_true")
    parser.add_argument("--processes", type=int, default=3)
    parser.add_argument("--hops", type=int, nargs="+", default=[4, 8, 16, 32])
    parser.add_argument("--drifts", type=int, nargs="+", default=[-100, -40, 40, 100])
    parser.add_argument("--phases", type=int, default=8)
    parser.add_argument("--set", nargs="+", default=[], help="name=value changes to the loop settings")
    args = parser.parse_args()
    changes = {item.split("=")[0]: int(item.split("=")[1]) for item in args.set}
    started = time.time()
    if args.short:
        work = []
        for hop, drift, target, label in SHORT_CASES:
            cfg = bench.loop_settings(hop)
            delay, _ = aim(hop, drift, cfg, target)
            work.append((hop, drift, delay, "aimed at %d, %s" % (target, label), cfg, cfg["loss_count"] - 1))
    else:
        work = list(cases(args.hops, args.drifts, args.phases, changes))
    with multiprocessing.Pool(min(3, args.processes)) as pool:
        results = pool.map(run_safely, work, chunksize=1)
    failures = 0
    for result in results:
        if result["lock_ms"] is not None and result["lock_ms"] > bench.LOCK_TARGET_MS:
            result["failures"].append("lock after %.2f ms" % result["lock_ms"])
        if abs(result["worst"]) > bench.ERROR_TARGET_CYCLES:
            result["failures"].append("slot error %.1f cycles" % abs(result["worst"]))
        failures += bool(result["failures"])
        lock = "%.2f" % result["lock_ms"] if result["lock_ms"] is not None else "none"
        print("%s hop %2d drift %+4d %-42s first error %6s, lock %7s ms, error %3s at lock, worst %5.1f cycles "
              "(%s), %.1f with the holdover after the lock message%s" % (
                  "FAIL" if result["failures"] else "PASS", result["hop"], result["drift"], result["label"],
                  result["first_error"], lock, result.get("lock_error"), abs(result["worst"]), result["worst_case"],
                  result["worst_at_lock"], ": " + "; ".join(result["failures"]) if result["failures"] else ""))
    for hop in sorted({result["hop"] for result in results}):
        group = [result for result in results if result["hop"] == hop]
        locked = [result for result in group if result["lock_ms"] is not None]
        print("hop %d: %s" % (hop, " ".join("%s %d" % item for item in sorted(group[0]["cfg"].items()))))
        if locked:
            slowest = max(locked, key=lambda result: result["lock_ms"])
            print("  worst lock time %.2f ms (drift %+d ppm, %s)" % (slowest["lock_ms"], slowest["drift"],
                                                                 slowest["label"]))
        widest = max(group, key=lambda result: abs(result["worst"]))
        print("  worst locked slot error %.1f cycles (drift %+d ppm, %s, %s)" % (
            abs(widest["worst"]), widest["drift"], widest["label"], widest["worst_case"]))
    print("%d cases, %d failed, %.1f s with %d processes" % (len(results), failures, time.time() - started,
                                                            min(3, args.processes)))
    print("%s %s" % ("FAIL" if failures else "PASS", "test-bil-sweep" if args.short else "bil-sweep"))
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
