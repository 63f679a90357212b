"""Scenario generator and checker for the wci_stim unit testbench."""

import copy
import random
import sys

from stim_model import Build, StimConfig, StimModel

FIRST_BOUNDARY = 7 * 4000 + 512
SLOT_DELAY = 2400
LATE_DELAY = 3000
HOLDOFF_FRAMES = 15

# pull patterns of the testbench
PACE_EVERY_CYCLE, PACE_SHORT, PACE_LONG, PACE_HOLD = range(4)


class Frame:
    """pace picks the testbench's pull pattern (by frame index when None), hold keeps pulse_ready
    low for that many cycles after the take, and clear_after asserts clear_lockout while that many
    records of the frame have been taken and the next one waits on pulse_o."""

    def __init__(self, hop, awake=True, cfg=None, limits=None, delay=400, force=None,
                 clear=False, strategy=0, records=None, reset=False, commit_write=None,
                 pace=None, hold=0, clear_after=None):
        self.hop = hop
        self.awake = awake
        self.cfg = cfg
        self.limits = limits or {}
        self.delay = delay
        self.force = force
        self.clear = clear
        self.strategy = strategy
        self.records = records or []
        self.reset = reset
        self.commit_write = commit_write
        self.pace = pace
        self.hold = hold
        self.clear_after = clear_after


def map_records(rng, build, channels, zc=None, electrode_map=None, codes=(0, 255)):
    """One frame of map records over all channels, unselected ones with present 0."""
    zc = zc or {}
    records = []
    for c in range(build.channels):
        if c in channels:
            e = electrode_map[c] if electrode_map else c
            zv, zo = (1, zc[c]) if c in zc else (0, 0)
            records.append((c, e, rng.randint(*codes), 1, zv, zo))
        elif rng.random() < 0.3:
            records.append((c, 0, 0, 0, 0, 0))
    if not records:
        records.append((0, 0, 0, 0, 0, 0))
    return [r + (int(i == len(records) - 1),) for i, r in enumerate(records)]


def case_inphase(build, rng):
    cfg = StimConfig(build)
    cfg.enable = 1
    cfg.width = 25
    cfg.period = [8000] * 8
    limits = {e: 2000 for e in range(build.electrodes)}
    frames = []
    channels = list(range(12))
    for f in range(44):
        # the zero-crossing channels share one crossing time, so they tie
        zc = {c: (0 if f % 2 else 250) for c in range(4)} if f % 3 else None
        frame = Frame(4, records=map_records(rng, build, channels, zc))
        if f == 0:
            frame.cfg, frame.limits = cfg, limits
        if f == 30:
            frame.delay = LATE_DELAY
        frames.append(frame)
    return frames


def case_hop32(build, rng):
    cfg = StimConfig(build)
    cfg.enable = 1
    cfg.width, cfg.gap, cfg.min_gap = 200, 30, 10
    cfg.period = [35556] * 8
    limits = {e: rng.randrange(8000, 40000) for e in range(build.electrodes)}
    frames = []
    for f in range(9):
        frame = Frame(32, records=map_records(rng, build, list(range(build.channels))))
        if f == 0:
            frame.cfg, frame.limits = cfg, limits
        frames.append(frame)
    frames[-1].reset = True

    # after a reset in mid-frame, hop 4 and enable at the first boundary
    short = StimConfig(build)
    short.enable = 1
    short.period = [8000] * 8
    for f in range(24):
        frame = Frame(4, records=map_records(rng, build, list(range(8))))
        if f == 0:
            frame.cfg, frame.limits = short, {e: 5000 for e in range(build.electrodes)}
        frames.append(frame)
    return frames


def case_hopchange(build, rng):
    frames = []
    emap = list(reversed(range(build.channels)))
    base = StimConfig(build)
    base.enable = 1
    base.period = [35556, 12000, 20000, 6000, 35556, 35556, 35556, 35556]
    limits = {e: 3000 + 100 * e for e in range(build.electrodes)}

    def rec(n, zc=None):
        return map_records(rng, build, sorted(rng.sample(range(build.channels), n)), zc, emap)

    frames.append(Frame(32, cfg=base, limits=limits, records=rec(8)))
    for _ in range(2):
        frames.append(Frame(32, strategy=1, records=rec(10)))
    to4 = base.copy(build)
    frames.append(Frame(4, cfg=to4, strategy=1, records=rec(8)))
    for _ in range(6):
        frames.append(Frame(4, strategy=3, records=rec(6, {0: 125, 1: 0, 2: 250})))
    off = base.copy(build)
    off.enable = 0
    frames.append(Frame(4, cfg=off, records=rec(6)))
    frames.append(Frame(4, records=rec(6)))
    on = base.copy(build)
    on.width, on.gap, on.min_gap = 80, 8, 6
    frames.append(Frame(4, cfg=on, limits={e: 900 + 37 * e for e in range(build.electrodes)},
                        records=rec(7)))
    for _ in range(4):
        frames.append(Frame(4, strategy=2, records=rec(7, {3: 375})))
    asleep = on.copy(build)
    asleep.width, asleep.gap = 60, 6
    for f in range(3):
        # a phase width commit while the path sleeps
        frames.append(Frame(4, awake=False, cfg=asleep if f == 1 else None))
    frames.append(Frame(4, records=rec(9)))
    frames.append(Frame(32, cfg=asleep.copy(build), records=rec(12)))
    for _ in range(2):
        frames.append(Frame(32, strategy=1, records=rec(12)))
    return frames


def case_violation(build, rng):
    cfg = StimConfig(build)
    cfg.enable = 1
    cfg.ramp_frames = 3
    cfg.period = [16000] * 8
    limits = {e: 12000 for e in range(build.electrodes)}
    frames = []
    faults = {8: ("width", 1), 19: ("offset", 0), 24: ("code", 255), 28: ("offset", 1100)}
    for f in range(32):
        frame = Frame(8, records=map_records(rng, build, sorted(rng.sample(range(build.channels), 8))))
        if f == 0:
            frame.cfg, frame.limits = cfg, limits
        frame.force = faults.get(f)
        frame.clear = f in (15, 23, 27)
        if f == 18:
            frame.delay = LATE_DELAY
        frames.append(frame)
    return frames


def case_limit_commit(build, rng):
    cfg = StimConfig(build)
    cfg.enable = 1
    cfg.width = 25
    cfg.period = [8000] * 8
    frames = []
    channels = list(range(12))
    # limit writes acknowledged in the commit cycle, each made active by a later commit
    commit_writes = {20: (2, 100), 23: (5, 50), 26: (7, 1000)}
    for f in range(30):
        frame = Frame(4, records=map_records(rng, build, channels))
        if f == 0:
            frame.limits = {e: 2000 for e in range(build.electrodes)}
        if f in (0, 20, 23, 26, 28):
            frame.cfg = cfg.copy(build)
        frame.commit_write = commit_writes.get(f)
        frames.append(frame)
    return frames


def long_pulse_config(build):
    cfg = StimConfig(build)
    cfg.enable = 1
    cfg.width, cfg.gap, cfg.min_gap = 200, 20, 100
    cfg.spacing = 63
    cfg.period = [0] * 8
    return cfg


def holdoff_frames(rng, build, cfg, limits, channels):
    """Frames up to the end of the hold-off at hop 4, which stay empty."""
    frames = [Frame(4, records=map_records(rng, build, channels)) for _ in range(HOLDOFF_FRAMES)]
    frames[0].cfg, frames[0].limits = cfg, limits
    return frames


def case_catchup(build, rng):
    cfg = long_pulse_config(build)
    # strategy 2 has a period longer than the window, so a zero-crossing channel can be missed
    # while a plain one is not
    cfg.period = [0, 16 * 90, 16 * 700, 16 * 300, 0, 0, 0, 0]
    limits = {e: 51000 for e in range(build.electrodes)}
    frames = holdoff_frames(rng, build, cfg, limits, [0, 4, 9])
    short = cfg.copy(build)
    short.width, short.gap, short.min_gap = 90, 10, 40
    for f in range(36):
        channels = sorted(rng.sample(range(build.channels), rng.randint(5, 10)))
        zero_crossing = rng.sample(channels, rng.randint(1, 3))
        zc = {c: rng.choice([0, rng.randint(0, 80), rng.randint(0, 480)]) for c in zero_crossing}
        frame = Frame(4, strategy=rng.choice([0, 0, 1, 2, 3]),
                      records=map_records(rng, build, channels, zc))
        if f in (12, 24):
            frame.cfg = (short if f == 12 else cfg).copy(build)
        if f % 7 == 5:
            frame.delay = LATE_DELAY
        frames.append(frame)
    return frames


def case_carried(build, rng):
    cfg = StimConfig(build)
    cfg.enable = 1
    cfg.width, cfg.gap, cfg.min_gap = 25, 4, 4
    cfg.period = [8000, 6000, 11000, 8000, 8000, 8000, 8000, 8000]
    limits = {e: 4000 for e in range(build.electrodes)}
    frames = holdoff_frames(rng, build, cfg, limits, list(range(6)))
    pool = list(range(build.channels))
    off = cfg.copy(build)
    off.enable = 0
    for f in range(30):
        # a core that stays selected, and a rotating rest that drops carried channels
        channels = sorted(set(range(8)) | set(rng.sample(pool, rng.randint(2, 8))))
        zc = {c: rng.randint(0, 499) for c in rng.sample(channels, 2)}
        frame = Frame(4, strategy=rng.choice([0, 1, 2]), records=map_records(rng, build, channels, zc))
        if f in (9, 21):
            frame.delay = LATE_DELAY
        if f in (15, 16):
            frame.cfg = (off if f == 15 else cfg).copy(build)
        frames.append(frame)
    return frames


def case_ties(build, rng):
    # a period of 128 ticks puts the plain channels of one parity on one phase, so the catch-up
    # lands them on one due time
    cfg = long_pulse_config(build)
    cfg.period = [16 * 128] * 8
    limits = {e: 51000 for e in range(build.electrodes)}
    frames = holdoff_frames(rng, build, cfg, limits, [0, 3])
    for f in range(10):
        channels = sorted(rng.sample(range(build.channels), rng.randint(4, 9)))
        frames.append(Frame(4, records=map_records(rng, build, channels)))

    # crossings on the stagger of plain channels, which stay in phase at a period of one window
    short = StimConfig(build)
    short.enable = 1
    short.width, short.gap, short.min_gap = 20, 4, 4
    short.period = [8000] * 8
    for f in range(14):
        plain = [0, 3, 5, 8]
        zc = {1: 192, 2: 0, 6: 0, 7: 192, 10: 320, 11: 320}
        if f % 2:
            zc = {1: 320, 4: 320, 9: 0, 12: 192, 13: 192}
        channels = plain + list(zc)
        frame = Frame(4, records=map_records(rng, build, channels, zc))
        if f == 0:
            frame.cfg = short
        frames.append(frame)
    return frames


def case_boundary(build, rng):
    cfg = long_pulse_config(build)
    limits = {e: 51000 for e in range(build.electrodes)}
    frames = holdoff_frames(rng, build, cfg, limits, [0, 9])

    # channel 1 crosses at 40 ticks and ends the frame, and the catch-up moves channel 2 past the
    # window, so the longer window of hop 8 restaggers it
    frames.append(Frame(4, records=map_records(rng, build, [0, 1, 2, 9], {1: 40})))
    frames.append(Frame(8, cfg=cfg.copy(build), records=map_records(rng, build, [0, 2, 9])))

    # late crossings at hop 8 with alternating periods
    cfg.period[1] = 16 * 130
    frames.append(Frame(8, cfg=cfg.copy(build), records=map_records(rng, build, [0, 2, 5, 9], {2: 600})))
    for f in range(6):
        frames.append(Frame(8, strategy=f % 2, records=map_records(rng, build, [0, 3, 5, 9], {3: 600})))
    return frames


def case_review(build, rng):
    cfg = long_pulse_config(build)
    limits = {e: 51000 for e in range(build.electrodes)}
    frames = holdoff_frames(rng, build, cfg, limits, [0, 9])

    # channel 0 at 0, channel 1 crossing at 40 ticks, channel 9 at 76 ticks
    frames.append(Frame(4, records=map_records(rng, build, [0, 1, 9], {1: 40})))
    frames.append(Frame(4, delay=LATE_DELAY, records=map_records(rng, build, [0, 1, 9], {1: 40})))
    for _ in range(3):
        frames.append(Frame(4, records=map_records(rng, build, [9])))
    return frames


def case_stall(build, rng):
    cfg = StimConfig(build)
    cfg.enable = 1
    cfg.width, cfg.gap, cfg.min_gap = 20, 4, 4
    cfg.period = [0] * 8
    limits = {e: rng.randrange(2000, 6000) for e in range(build.electrodes)}
    frames = []
    for f in range(6):
        count = rng.randint(build.channels - 6, build.channels)
        channels = sorted(rng.sample(range(build.channels), count))
        zc = {c: rng.randint(0, 3999) for c in rng.sample(channels, 3)}
        frame = Frame(32, records=map_records(rng, build, channels, zc))
        if f == 0:
            frame.cfg, frame.limits = cfg, limits
        frame.pace = [PACE_LONG, PACE_EVERY_CYCLE, PACE_SHORT][f % 3]
        frame.hold = [40000, 90000, 20000][f % 3]
        frames.append(frame)
    return frames


def case_clear_ramp(build, rng):
    cfg = StimConfig(build)
    cfg.enable = 1
    cfg.ramp_frames = 4
    cfg.width = 40
    cfg.period = [16000] * 8
    # code limits of 250, so a forced code of 255 violates
    limits = {e: 250 * 40 for e in range(build.electrodes)}
    frames = []
    for f in range(30):
        channels = sorted(rng.sample(range(build.channels), 8))
        frame = Frame(8, records=map_records(rng, build, channels, codes=(200, 255)))
        if f == 0:
            frame.cfg, frame.limits = cfg, limits
        frames.append(frame)

    # clear inside the first ramp frame after the record queue has filled
    frames[12].force = ("code", 255)
    frames[13].clear_after = 3
    frames[13].hold = 2000
    frames[13].pace = PACE_EVERY_CYCLE

    # clear in mid-frame deep in the ramp, then the rest of the frame violates again
    frames[16].force = ("offset", 0)
    frames[18].force = ("offset", 0)
    frames[18].clear_after = 2
    frames[18].pace = PACE_LONG

    # clear while an empty frame of the lock is on the link
    frames[27].clear_after = 0
    frames[27].hold = 500
    return frames


CASES = {"inphase": case_inphase, "hop32": case_hop32, "hopchange": case_hopchange,
         "violation": case_violation, "limit_commit": case_limit_commit,
         "catchup": case_catchup, "carried": case_carried, "ties": case_ties,
         "boundary": case_boundary, "review": case_review, "stall": case_stall,
         "clear_ramp": case_clear_ramp}


class Replay:
    """The model driven frame by frame as the testbench drives the unit."""

    def __init__(self, build, catch_up=True):
        self.build = build
        self.model = StimModel(build, catch_up)
        self.boundary = FIRST_BOUNDARY
        self.prev_hop = 8
        self.lines = []
        self.handed = {}

    def frame(self, b, fr):
        model = self.model
        for e, v in fr.limits.items():
            model.write_limit(e, v)
        if fr.cfg is not None:
            model.commit(fr.cfg.copy(self.build))
        else:
            assert fr.hop == self.prev_hop, "hop changes need a commit"
        if fr.commit_write is not None:
            assert fr.cfg is not None, "the write needs a commit in its ack cycle"
            model.write_limit(*fr.commit_write)
        if fr.clear:
            model.clear_lockout()
        slot = self.boundary + SLOT_DELAY
        ready = fr.awake and fr.delay + len(fr.records) + 50 < SLOT_DELAY
        frame = {r[0]: (r[1], r[2], r[4], r[5]) for r in fr.records if r[3]}
        before = model.violations
        records = model.slot(fr.hop, slot // 32, fr.awake, ready, frame, fr.strategy, fr.force)
        if fr.awake:
            self.lines.append(f"S {b} {'take' if ready else 'drop'}")
        if fr.reset:
            self.model = StimModel(self.build, model.catch_up)
            self.boundary = FIRST_BOUNDARY
            self.prev_hop = 8
            self.lines.append(f"T {b} {self.model.stimulating()} {self.model.lockout()}")
            return
        if fr.clear_after is not None:
            assert records is not None and fr.clear_after < len(records), \
                "a mid-frame clear needs a taken frame with that many records"

        # the record on pulse_o has been checked, so the clear comes after its check
        handed = []
        for k, rec in enumerate(records or []):
            rec = model.check(rec)
            handed.append(rec)
            self.lines.append("P {} {present} {last} {electrode} {width} {gap} {code} {offset}".format(
                b, **rec))
            if k == fr.clear_after:
                model.clear_lockout()
                self.lines.append(f"K {b} {model.stimulating()} {model.lockout()}")
        if records is not None:
            self.handed[b] = handed
        self.lines += [f"V {b}"] * (model.violations - before)
        self.lines.append(f"T {b} {model.stimulating()} {model.lockout()}")
        self.boundary += 4000 * fr.hop
        self.prev_hop = fr.hop

    def fork(self, catch_up):
        other = copy.deepcopy(self)
        other.model.catch_up = catch_up
        other.lines, other.handed = [], {}
        return other


def replay(build, frames):
    """Runs the model and, from the state before every frame, the superseded rule over that frame,
    which must give the same records. Returns the run and the states before every frame."""
    run = Replay(build)
    states = []
    for b, fr in enumerate(frames):
        states.append(run.fork(True))
        old = run.fork(False)
        run.frame(b, fr)
        old.frame(b, fr)
        if old.handed.get(b) != run.handed.get(b):
            raise AssertionError(f"frame {b}: the two catch-up rules give different records")
        if (old.model.due, old.model.carried) != (run.model.due, run.model.carried):
            run.model.events["timers_differ"] += 1
    return run, states


def first_difference(frames, states, start):
    """First frame from start on whose records differ between the model and the superseded rule,
    both started from the model's state before start."""
    new, old = states[start].fork(True), states[start].fork(False)
    for b in range(start, len(frames)):
        new.frame(b, frames[b])
        old.frame(b, frames[b])
        if new.handed.get(b) != old.handed.get(b):
            return b
    return None


def offsets(run, b):
    return [r["offset"] for r in run.handed.get(b, []) if r["present"]]


# Channel 9 after the frame that the crossing ends (due in ticks, carried) under the catch-up and
# the superseded rule, and the offsets of the first frame with channel 9 alone under both, worked
# by hand from the specification. The small build has a spacing minimum of 125 ticks, which keeps
# channel 9 inside the window, so both rules send its record there.
REVIEW_FIGURES = {
    "large": ((517, False), (76, True), [], [76]),
    "small": ((451, True), (76, True), [76], [76]),
}


def goals_review(build, frames, run, states):
    b = HOLDOFF_FRAMES
    new, old = states[b].fork(True), states[b].fork(False)
    seen = []
    for f in range(b, b + 3):
        new.frame(f, frames[f])
        old.frame(f, frames[f])
        if f == b:
            seen += [(side.model.due[9] / 16, side.model.carried[9]) for side in (new, old)]
    seen += [offsets(new, b + 2), offsets(old, b + 2)]
    figures = list(REVIEW_FIGURES[build.name])
    return [] if seen == figures else [f"review figures {figures}, model gives {seen}"]


def goals_boundary(build, frames, run, states):
    at = first_difference(frames, states, HOLDOFF_FRAMES)
    return [] if at == HOLDOFF_FRAMES + 1 else [f"the superseded rule first differs in frame {at}"]


GOALS = {
    "catchup": ({"zc_beside": 20, "zc_caught": 3, "plain_caught": 30, "catch_up_end": 20,
                 "timers_differ": 3}, None),
    "carried": ({"carried_selected": 20, "carried_first": 10, "carried_unselected": 10,
                 "carried_restaggered": 5}, None),
    "ties": ({"tie": 20}, None),
    "boundary": ({"catch_up_end": 2}, goals_boundary),
    "review": ({"catch_up_end": 1}, goals_review),
}


def expected(build, case, frames):
    run, states = replay(build, frames)
    minimums, extra = GOALS.get(case, ({}, None))
    errors = [f"{name} reached {run.model.events[name]} times, at least {n} needed"
              for name, n in minimums.items() if run.model.events[name] < n]
    if extra is not None:
        errors += extra(build, frames, run, states)
    return run.lines, errors


def force_code(force):
    if force is None:
        return 0
    field = {"width": 1, "offset": 2, "code": 3}[force[0]]
    return (field << 16) | force[1]


def write_scenario(path, frames):
    with open(path, "w") as f:
        f.write(f"N {len(frames)}\n")
        for fr in frames:
            f.write("B {} {} {} {} {} {} {} {} {} {} {} {} {} {}\n".format(
                fr.hop, int(fr.awake), int(fr.cfg is not None), fr.delay,
                force_code(fr.force), int(fr.clear), fr.strategy, len(fr.limits),
                len(fr.records) if fr.awake else 0, int(fr.reset),
                int(fr.commit_write is not None), -1 if fr.pace is None else fr.pace, fr.hold,
                -1 if fr.clear_after is None else fr.clear_after))
            if fr.cfg is not None:
                f.write("C " + " ".join(str(w) for w in fr.cfg.words()) + "\n")
            for e, v in fr.limits.items():
                f.write(f"L {e} {v}\n")
            if fr.commit_write is not None:
                f.write("M {} {}\n".format(*fr.commit_write))
            if fr.awake:
                for r in fr.records:
                    f.write("R " + " ".join(str(x) for x in r) + "\n")


def main():
    cmd, build_name, case, out = sys.argv[1:5]
    build = Build(build_name)
    rng = random.Random(f"{build_name}-{case}")
    frames = CASES[case](build, rng)
    if cmd == "gen":
        lines, errors = expected(build, case, frames)
        if errors:
            for e in errors:
                print(f"{case}: case not reached, {e}")
            return 1
        write_scenario(out + ".scn", frames)
        with open(out + ".exp", "w") as f:
            f.write("\n".join(lines) + "\n")
        return 0
    exp = open(out + ".exp").read().split("\n")
    obs = open(out + ".obs").read().split("\n")
    exp = [l for l in exp if l]
    obs = [l for l in obs if l]
    if not obs or obs[-1] != "E":
        print(f"{case}: simulation did not finish")
        return 1
    obs = obs[:-1]
    exp_v = sorted(l for l in exp if l.startswith("V"))
    obs_v = sorted(l for l in obs if l.startswith("V"))
    if exp_v != obs_v:
        print(f"{case}: violations expected {exp_v}, observed {obs_v}")
        return 1
    # status lines are written at the end of each frame and after a mid-frame clear
    exp_t = [l for l in exp if l.startswith(("T", "K"))]
    obs_t = [l for l in obs if l.startswith(("T", "K"))]
    for e, o in zip(exp_t, obs_t):
        if e != o:
            print(f"{case}: status expected '{e}', observed '{o}'")
            return 1
    if len(exp_t) != len(obs_t):
        print(f"{case}: {len(exp_t)} status lines expected, {len(obs_t)} observed")
        return 1
    exp = [l for l in exp if not l.startswith(("V", "T", "K"))]
    obs = [l for l in obs if not l.startswith(("V", "T", "K"))]
    for i, (e, o) in enumerate(zip(exp, obs)):
        if e != o:
            print(f"{case}: mismatch at line {i}: expected '{e}', observed '{o}'")
            return 1
    if len(exp) != len(obs):
        print(f"{case}: {len(exp)} expected lines, {len(obs)} observed")
        return 1
    takes = sum(1 for l in exp if l.endswith("take"))
    pulses = sum(1 for l in exp if l.startswith("P") and l.split()[2] == "1")
    ends = [l for l in exp_t if l.startswith("T")]
    stimulating = sum(1 for l in ends if l.split()[2] == "1")
    print(f"{case}: {len(exp)} lines match ({takes} frames, {pulses} pulses, "
          f"{len(exp_v)} violations, stimulating in {stimulating} of {len(ends)} frames)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
