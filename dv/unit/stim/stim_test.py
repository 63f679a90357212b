"""Scenario generator and checker for the wci_stim unit testbench."""

import copy
import random
import sys

from stim_model import SHIFT_NO_COARSE, SHIFT_PLAIN, SHIFT_SPEC, Build, StimConfig, StimModel

FIRST_BOUNDARY = 7 * 4000 + 512
SLOT_DELAY = 2400
LATE_DELAY = 3000
HOLDOFF_FRAMES = 15

# pull patterns of the testbench
PACE_EVERY_CYCLE, PACE_SHORT, PACE_LONG, PACE_HOLD = range(4)

# fine corrections of the testbench timebase, per sample of a frame interval
FINE_NONE, FINE_LENGTHEN, FINE_SHORTEN, FINE_ALTERNATE = range(4)

# a previous pulse ending this far before the epoch cannot constrain a start at or after it
RULE_MAX = 255


class Frame:
    """pace picks the testbench's pull pattern (by frame index when None), hold keeps pulse_ready
    low for that many cycles after the take, and clear_after asserts clear_lockout while that many
    records of the frame have been taken and the next one waits on pulse_o. coarse lengthens the
    interval that ends at the frame's slot by that many samples, and fine corrects every sample
    period from the frame's boundary to the next one (lengthened on even samples for
    FINE_ALTERNATE)."""

    def __init__(self, hop, awake=True, cfg=None, limits=None, delay=400, force=None,
                 clear=False, strategy=0, records=None, reset=False, commit_write=None,
                 pace=None, hold=0, clear_after=None, coarse=0, fine=FINE_NONE):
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
        self.coarse = coarse
        self.fine = fine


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


def coarse_frames(rng, build, hop, count, channels, steps, zc_channels=(), strategies=(0,)):
    """Frames at one hop with the coarse steps given by frame index, every one with the core
    channels and a few others, and crossings on some of zc_channels."""
    frames = []
    pool = list(range(build.channels))
    for f in range(count):
        chosen = sorted(set(channels) | set(rng.sample(pool, rng.randint(0, 4))))
        crossing = [c for c in zc_channels if c in chosen and rng.random() < 0.5]
        zc = {c: rng.randrange(125 * hop) for c in crossing}
        frames.append(Frame(hop, strategy=rng.choice(strategies), coarse=steps.get(f, 0),
                            records=map_records(rng, build, chosen, zc)))
    return frames


def case_coarse4(build, rng):
    cfg = StimConfig(build)
    cfg.enable = 1
    cfg.width, cfg.gap, cfg.min_gap = 25, 4, 4
    cfg.period = [16 * 300, 16 * 170, 16 * 430, 0, 0, 0, 0, 0]
    limits = {e: 4000 for e in range(build.electrodes)}
    frames = holdoff_frames(rng, build, cfg, limits, list(range(8)))
    # two steps in a row, so the second slot finds channels carried across the first
    steps = {3: 1, 9: 3, 10: 2, 17: 3, 24: 1}
    frames += coarse_frames(rng, build, 4, 30, range(8), steps, zc_channels=(0, 2),
                            strategies=(0, 0, 1, 2))
    return frames


def case_coarse32(build, rng):
    cfg = StimConfig(build)
    cfg.enable = 1
    cfg.width, cfg.gap, cfg.min_gap = 255, 63, 255
    cfg.period = [65535, 16 * 500, 0, 0, 0, 0, 0, 0]
    limits = {e: 51000 for e in range(build.electrodes)}
    everyone = list(range(build.channels))
    frames = [Frame(32, cfg=cfg, limits=limits, records=map_records(rng, build, everyone))]
    frames += coarse_frames(rng, build, 32, 5, everyone, {}, zc_channels=(1, 3))

    # channels carried into the long step but not selected in it, then selected again
    frames.append(Frame(32, coarse=31, pace=PACE_EVERY_CYCLE,
                        records=map_records(rng, build, list(range(6)), {1: 3000})))
    frames.append(Frame(32, records=map_records(rng, build, everyone)))
    frames += coarse_frames(rng, build, 32, 4, everyone, {1: 5, 3: 17}, zc_channels=(0, 3))

    # the longest step from hop 4 to 32 leaves the carried channels that it does not select
    # furthest behind at the next slot
    frames.append(Frame(4, cfg=cfg.copy(build), records=map_records(rng, build, everyone)))
    frames += [Frame(4, records=map_records(rng, build, everyone)) for _ in range(12)]
    frames.append(Frame(32, cfg=cfg.copy(build), coarse=62, pace=PACE_EVERY_CYCLE,
                        records=map_records(rng, build, list(range(6)))))
    frames.append(Frame(32, records=map_records(rng, build, everyone)))

    # the budget period, shorter than a pulse and its gap, so every step catches up and the long
    # step costs the most catch-up cycles
    faster = cfg.copy(build)
    faster.width, faster.gap, faster.min_gap = 40, 8, 20
    frames.append(Frame(32, cfg=faster, strategy=2, records=map_records(rng, build, everyone)))
    frames += [Frame(32, strategy=strategy, coarse=k, pace=PACE_EVERY_CYCLE,
                     records=map_records(rng, build, everyone))
               for k, strategy in ((0, 2), (31, 2), (1, 1), (0, 1))]
    return frames


def hop_change_config(build):
    # a period that does not divide the window changes, so every epoch step moves the phases
    cfg = StimConfig(build)
    cfg.enable = 1
    cfg.width, cfg.gap, cfg.min_gap = 100, 10, 20
    cfg.spacing = 63
    cfg.period = [16 * 240] * 8
    return cfg


def case_coarse_hop(build, rng):
    cfg = hop_change_config(build)
    limits = {e: 25000 for e in range(build.electrodes)}
    everyone = list(range(build.channels))
    frames = holdoff_frames(rng, build, cfg, limits, [0, 5])

    # from hop 32 to 4 with one sample, so the last window runs past the next epochs, then with 30
    for k in (1, 30):
        frames.append(Frame(32, cfg=cfg.copy(build), records=map_records(rng, build, everyone)))
        frames += [Frame(32, records=map_records(rng, build, everyone)) for _ in range(2)]
        frames.append(Frame(4, cfg=cfg.copy(build), coarse=k, pace=PACE_EVERY_CYCLE,
                            records=map_records(rng, build, everyone)))
        frames += [Frame(4, records=map_records(rng, build, everyone)) for _ in range(8)]

    # from hop 4 to 32 with three samples and with two, under pulses short enough to leave the
    # due times free, and two crossings late in the window, so the second one is carried
    short = cfg.copy(build)
    short.width, short.gap, short.min_gap = 20, 4, 4
    few = [0, 1, 5, 9]
    for k in (3, 2):
        frames.append(Frame(4, cfg=short.copy(build), records=map_records(rng, build, few)))
        frames += [Frame(4, records=map_records(rng, build, few)) for _ in range(7)]
        frames += [Frame(4, records=map_records(rng, build, few, {0: 470, 1: 475}))
                   for _ in range(3)]
        frames.append(Frame(32, cfg=short.copy(build), coarse=k, pace=PACE_EVERY_CYCLE,
                            records=map_records(rng, build, few)))
        frames += [Frame(32, records=map_records(rng, build, few)) for _ in range(2)]
    return frames


def case_coarse_drop(build, rng):
    cfg = StimConfig(build)
    cfg.enable = 1
    cfg.width, cfg.gap, cfg.min_gap = 25, 4, 4
    # periods past the window, so the due times outlive a drop
    cfg.period = [16 * 1800, 16 * 700, 16 * 2500, 0, 0, 0, 0, 0]
    limits = {e: 4000 for e in range(build.electrodes)}
    frames = holdoff_frames(rng, build, cfg, limits, list(range(6)))
    more = cfg.copy(build)
    frames += coarse_frames(rng, build, 4, 4, range(10), {}, strategies=(0, 1))
    frames.append(Frame(8, cfg=more, records=map_records(rng, build, list(range(10)))))
    frames += coarse_frames(rng, build, 8, 22, range(10), {2: 4, 7: 2, 13: 1, 14: 7, 19: 3},
                            zc_channels=(0, 1), strategies=(0, 2, 2))
    # a step right after a drop, a step on a drop, and a step at a slot while the path sleeps
    base = len(frames) - 22
    for f in (1, 7, 12):
        frames[base + f].delay = LATE_DELAY
    frames[base + 2].pace = PACE_EVERY_CYCLE
    frames[base + 13] = Frame(8, awake=False, coarse=1)
    return frames


def case_fine(build, rng):
    cfg = StimConfig(build)
    cfg.enable = 1
    cfg.width, cfg.gap, cfg.min_gap = 30, 4, 6
    cfg.period = [5000, 9000, 0, 0, 0, 0, 0, 0]
    limits = {e: 6000 for e in range(build.electrodes)}
    frames = holdoff_frames(rng, build, cfg, limits, list(range(9)))
    frames += coarse_frames(rng, build, 4, 6, range(9), {4: 2}, zc_channels=(0, 3),
                            strategies=(0, 1))
    frames.append(Frame(8, cfg=cfg.copy(build), records=map_records(rng, build, list(range(12)))))
    frames += coarse_frames(rng, build, 8, 12, range(12), {5: 6}, zc_channels=(1, 2),
                            strategies=(0, 1))
    frames[-3].delay = LATE_DELAY
    modes = [FINE_ALTERNATE, FINE_LENGTHEN, FINE_SHORTEN]
    for f, frame in enumerate(frames):
        frame.fine = FINE_ALTERNATE if f < HOLDOFF_FRAMES else modes[f % 3]
    return frames


CASES = {"inphase": case_inphase, "hop32": case_hop32, "hopchange": case_hopchange,
         "violation": case_violation, "limit_commit": case_limit_commit,
         "catchup": case_catchup, "carried": case_carried, "ties": case_ties,
         "boundary": case_boundary, "review": case_review, "stall": case_stall,
         "clear_ramp": case_clear_ramp, "coarse4": case_coarse4, "coarse32": case_coarse32,
         "coarse_hop": case_coarse_hop, "coarse_drop": case_coarse_drop, "fine": case_fine}


class Replay:
    """The model driven frame by frame as the testbench drives the unit."""

    def __init__(self, build, catch_up=True, shift=SHIFT_SPEC):
        self.build = build
        self.model = StimModel(build, catch_up, shift)
        self.boundary = FIRST_BOUNDARY
        self.prev_hop = 8
        self.lines = []
        self.handed = {}
        self.timed = 0
        self.fine = None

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
        assert 0 <= fr.coarse <= 62, "a coarse step is 1 to 62 samples"
        assert not (fr.reset and fr.fine), "the fine count of a frame ends at the next boundary"
        self.boundary += 4000 * fr.coarse
        self.finish()
        slot = self.boundary + SLOT_DELAY
        ready = fr.awake and fr.delay + len(fr.records) + 50 < SLOT_DELAY
        frame = {r[0]: (r[1], r[2], r[4], r[5]) for r in fr.records if r[3]}
        before = model.violations
        records = model.slot(fr.hop, slot // 32, fr.awake, ready, frame, fr.strategy, fr.force,
                             fr.coarse)
        if fr.awake:
            self.lines.append(f"S {b} {'take' if ready else 'drop'}")
        view = model.checker_view
        self.lines.append("Q {} {} {} {}".format(b, *((1,) + view if view else (0, 0, 0))))
        if fr.reset:
            self.model = StimModel(self.build, model.catch_up, model.shift)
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

        # handoff cycles while the link takes every record on offer
        pace = fr.pace if fr.pace is not None else b % 4
        if pace == PACE_EVERY_CYCLE and fr.hold == 0 and fr.clear_after is None and model.handoffs:
            self.lines += [f"H {b} {cycle}" for cycle in model.handoffs]
            self.timed += 1

        self.lines += [f"V {b}"] * (model.violations - before)
        self.lines.append(f"T {b} {model.stimulating()} {model.lockout()}")
        if fr.fine:
            self.fine = (b, fr.fine, self.boundary)
        self.boundary += 4000 * fr.hop
        self.prev_hop = fr.hop

    def finish(self):
        """Corrections of the last frame, which end at the boundary now due."""
        if self.fine is not None:
            b, mode, start = self.fine
            self.lines.append("F {} {} {}".format(b, *fine_counts(mode, start, self.boundary)))
            self.fine = None

    def fork(self, catch_up=True, shift=None):
        other = copy.deepcopy(self)
        other.model.catch_up = catch_up
        if shift is not None:
            other.model.shift = shift
        other.lines, other.handed = [], {}
        return other


def fine_counts(mode, boundary, end):
    """Lengthened and shortened sample periods from one boundary to the next."""
    samples = range(boundary // 4000, end // 4000)
    if mode == FINE_LENGTHEN:
        return len(samples), 0
    if mode == FINE_SHORTEN:
        return 0, len(samples)
    even = sum(1 for n in samples if n % 2 == 0)
    return even, len(samples) - even


def replay(build, frames):
    """Runs the model and, from the state before every frame, the superseded rule over that frame,
    which must give the same records. Returns the run and the states before every frame."""
    run = Replay(build)
    states = []
    for b, fr in enumerate(frames):
        states.append(run.fork())
        old = run.fork(False)
        run.frame(b, fr)
        old.frame(b, fr)
        if old.handed.get(b) != run.handed.get(b):
            raise AssertionError(f"frame {b}: the two catch-up rules give different records")
        if (old.model.due, old.model.carried) != (run.model.due, run.model.carried):
            run.model.events["timers_differ"] += 1
    run.finish()
    return run, states


def first_difference(frames, states, start, shift=SHIFT_SPEC, stop=None):
    """First frame from start on (and before stop) whose records differ between the model and a
    superseded rule, the one-at-a-time catch-up or the epoch step given, both started from the
    model's state before start."""
    new = states[start].fork()
    old = states[start].fork(shift != SHIFT_SPEC, shift)
    for b in range(start, min(stop or len(frames), len(frames))):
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


def coarse_steps(frames):
    return [b for b, fr in enumerate(frames) if fr.coarse]


def separated(frames, states, shift, steps, span=10):
    return [b for b in steps if first_difference(frames, states, b, shift, b + span) is not None]


def goals_coarse(build, frames, run, states):
    steps = coarse_steps(frames)
    apart = separated(frames, states, SHIFT_NO_COARSE, steps)
    if apart != steps:
        return [f"coarse steps {steps}, only {apart} change the records when k is ignored"]
    return []


def goals_coarse_hop(build, frames, run, states):
    errors = goals_coarse(build, frames, run, states)
    for b in coarse_steps(frames):
        fr, before = frames[b], frames[b - 1]
        if fr.hop == before.hop:
            continue
        if not separated(frames, states, SHIFT_PLAIN, [b]):
            errors.append(f"frame {b}: a slot-to-slot epoch step gives the same records")
        # only a window that ends after the next epoch can run into the next frames
        if 125 * before.hop <= 125 * (fr.hop + fr.coarse):
            continue

        # the plain step puts pulses among those of the frame before, and its checker passes them
        plain = states[b].fork(True, SHIFT_PLAIN)
        plain.frame(b, fr)
        ends = [r["offset"] + 2 * r["width"] + r["gap"] for r in run.handed[b - 1] if r["present"]]
        shift = 125 * (fr.hop + fr.coarse)
        starts = [shift + o for o in offsets(plain, b)]
        gap = plain.model.cfg.min_gap
        if plain.model.violations != states[b].model.violations:
            errors.append(f"frame {b}: the checker of the slot-to-slot step finds a violation")
        if not ends or not any(start < ends[-1] + gap for start in starts):
            errors.append(f"frame {b}: no pulse of the slot-to-slot step runs into frame {b - 1}")
    return errors


GOALS = {
    "catchup": ({"zc_beside": 20, "zc_caught": 3, "plain_caught": 30, "catch_up_end": 20,
                 "timers_differ": 3}, None),
    "carried": ({"carried_selected": 20, "carried_first": 10, "carried_unselected": 10,
                 "carried_restaggered": 5}, None),
    "ties": ({"tie": 20}, None),
    "boundary": ({"catch_up_end": 2}, goals_boundary),
    "review": ({"catch_up_end": 1}, goals_review),
    "coarse4": ({"coarse_carried_selected": 20}, goals_coarse),
    "coarse32": ({"coarse_carried_selected": 20, "coarse_carried_other": 5,
                  "due_below_range": 2}, goals_coarse),
    "coarse_hop": ({"coarse_carried_selected": 8}, goals_coarse_hop),
    "coarse_drop": ({}, goals_coarse),
}

# the checker must pass every record of these cases
CLEAN = {"coarse4", "coarse32", "coarse_hop", "coarse_drop", "fine"}


def expected(build, case, frames):
    run, states = replay(build, frames)
    minimums, extra = GOALS.get(case, ({}, None))
    errors = [f"{name} reached {run.model.events[name]} times, at least {n} needed"
              for name, n in minimums.items() if run.model.events[name] < n]
    if extra is not None:
        errors += extra(build, frames, run, states)
    if case in CLEAN and run.model.violations:
        errors.append(f"{run.model.violations} violations in a case that must have none")
    if case in CLEAN and run.timed < 5:
        errors.append(f"{run.timed} frames with their handoffs timed, at least 5 needed")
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
            f.write("B {} {} {} {} {} {} {} {} {} {} {} {} {} {} {} {}\n".format(
                fr.hop, int(fr.awake), int(fr.cfg is not None), fr.delay,
                force_code(fr.force), int(fr.clear), fr.strategy, len(fr.limits),
                len(fr.records) if fr.awake else 0, int(fr.reset),
                int(fr.commit_write is not None), -1 if fr.pace is None else fr.pace, fr.hold,
                -1 if fr.clear_after is None else fr.clear_after, fr.coarse, fr.fine))
            if fr.cfg is not None:
                f.write("C " + " ".join(str(w) for w in fr.cfg.words()) + "\n")
            for e, v in fr.limits.items():
                f.write(f"L {e} {v}\n")
            if fr.commit_write is not None:
                f.write("M {} {}\n".format(*fr.commit_write))
            if fr.awake:
                for r in fr.records:
                    f.write("R " + " ".join(str(x) for x in r) + "\n")


def fields(lines, kind):
    return [[int(x) for x in l.split()[1:]] for l in lines if l.startswith(kind + " ")]


def check_handoffs(exp, obs):
    """Handoff cycles after the take, in the frames that the model times."""
    expected = fields(exp, "H")
    timed = {e[0] for e in expected}
    seen = [o for o in fields(obs, "H") if o[0] in timed]
    for e, o in zip(expected, seen):
        if e != o:
            return f"frame {e[0]}: a record handed over in cycle {o[1]} after the take, expected {e[1]}"
    if len(expected) != len(seen):
        return f"{len(expected)} timed handoffs expected, {len(seen)} observed"
    return None


def check_checker(exp, obs):
    """The checker's previous pulse after every window update. A pulse that ends more than
    RULE_MAX ticks before the epoch cannot constrain a record, and the unit is free to forget it."""
    expected, seen = fields(exp, "Q"), fields(obs, "Q")
    if len(expected) != len(seen):
        return f"checker state at {len(expected)} slots expected, {len(seen)} observed"
    for e, o in zip(expected, seen):
        if e[1] and e[3] + RULE_MAX >= 0:
            if o[1:] != e[1:]:
                return (f"frame {e[0]}: checker previous pulse {o[2]} to {o[3]} (valid {o[1]}) "
                        f"after the window update, expected {e[2]} to {e[3]}")
        elif o[1] and o[3] + RULE_MAX >= 0:
            return (f"frame {e[0]}: checker previous pulse {o[2]} to {o[3]} after the window "
                    f"update, expected none that can constrain a record")
    return None


def check_fine(exp, obs):
    expected, seen = fields(exp, "F"), fields(obs, "F")
    if expected != seen:
        return f"lengthened and shortened sample periods per frame {seen}, expected {expected}"
    return None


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
    side = ("V", "T", "K", "Q", "H", "F")
    exp_r = [l for l in exp if not l.startswith(side)]
    obs_r = [l for l in obs if not l.startswith(side)]
    for i, (e, o) in enumerate(zip(exp_r, obs_r)):
        if e != o:
            print(f"{case}: mismatch at line {i}: expected '{e}', observed '{o}'")
            return 1
    if len(exp_r) != len(obs_r):
        print(f"{case}: {len(exp_r)} expected lines, {len(obs_r)} observed")
        return 1
    for error in (check_handoffs(exp, obs), check_checker(exp, obs), check_fine(exp, obs)):
        if error:
            print(f"{case}: {error}")
            return 1
    takes = sum(1 for l in exp_r if l.endswith("take"))
    pulses = sum(1 for l in exp_r if l.startswith("P") and l.split()[2] == "1")
    ends = [l for l in exp_t if l.startswith("T")]
    stimulating = sum(1 for l in ends if l.split()[2] == "1")
    timed = len({l.split()[1] for l in exp if l.startswith("H")})
    print(f"{case}: {len(exp_r)} lines match ({takes} frames, {pulses} pulses, "
          f"{len(exp_v)} violations, stimulating in {stimulating} of {len(ends)} frames, "
          f"handoffs timed in {timed} frames)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
