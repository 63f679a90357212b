#!/usr/bin/env python3
import json
import math
import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gen_top  # noqa: E402
import wci_regs as regs  # noqa: E402

RATE = 16000
CYCLES_PER_SAMPLE = 4000
TICK_CYCLES = 32
FIRST_SLOT_CYCLE = 7 * CYCLES_PER_SAMPLE + 2912
PERIOD_PS = 15625.0
RADIO_LATENCY_PS = 150000
INTERAURAL_SAMPLES = 4
SCENE_SEED = 61
ROLE_CODE = {"off": 0, "leader": 1, "follower": 2}

# setting of the bilateral loop per hop range (Washoe-CI interface specification, section Settings):
# lowest hop, highest hop, kp_shift, ki_shift
GAIN_RANGES = (
    (4, 5, 5, 9),
    (6, 11, 6, 10),
    (12, 32, 7, 11),
)
COMMON_SETTING = {"lock_window": 8, "unlock_window": 64, "settle_window": 2, "lock_count": 12, "loss_count": 8}


def loop_setting(hop):
    for low, high, kp_shift, ki_shift in GAIN_RANGES:
        if low <= hop <= high:
            return dict(COMMON_SETTING, kp_shift=kp_shift, ki_shift=ki_shift)
    raise ValueError("no loop setting for hop %d" % hop)


def clock_period(ppm):
    """Period in ps whose half period is a whole number of fs."""
    half_fs = round(PERIOD_PS * (1.0 + ppm * 1e-6) * 500.0)
    return 2.0 * half_fs / 1000.0


def ms(value):
    return int(round(value * 1e9))


class Side:
    """The timeline of one processor, from the release of its pin reset."""

    def __init__(self, name, period_ps):
        self.name = name
        self.period = period_ps
        self.release_ps = None

    def release_before(self, cycle0_ps):
        """A release time whose cycle 0 starts within one period of cycle0_ps."""
        negedge = math.floor((cycle0_ps - 2.5 * self.period) / self.period) * self.period
        self.negedge = negedge
        self.release_ps = negedge - self.period / 4.0
        return self.release_ps

    def cycle_ps(self, cycle):
        return self.negedge + (2.5 + cycle) * self.period

    def slot_ps(self, hop, index):
        return self.cycle_ps(FIRST_SLOT_CYCLE + index * hop * CYCLES_PER_SAMPLE)


class BilBlock(regs.RegBlock):
    """The BIL register block, read from its package like the other blocks."""

    def __init__(self, build):
        self.name = "bil"
        constants = regs.package_constants(build)
        package = open(os.path.join(regs.ROOT, "rtl/pkg/wci_pkg.sv")).read()
        self.index = int(re.search(r"BLOCK_BIL\s*=\s*\d+'d(\d+)", package).group(1))
        text = open(os.path.join(regs.ROOT, "rtl/pkg/wci_bil_types.svh")).read()
        body = re.search(r"typedef struct packed \{(.*?)\}\s*wci_bil_cfg_t;", text, re.S).group(1)
        self.fields = []
        for line in body.splitlines():
            line = line.split("//")[0].strip()
            if not line:
                continue
            match = re.match(r"logic\s*(?:signed)?\s*((?:\[[^\]]+\])*)\s*(\w+);", line)
            if not match:
                raise ValueError("cannot parse field: %s" % line)
            self.fields.append((match.group(2), regs.dimension_width(match.group(1), constants)))
        self.words = int(re.search(r"BIL_CFG_WORDS\s*=\s*(\d+)", text).group(1))
        position = sum(width for _, width in self.fields)
        if position != 32 * self.words:
            raise ValueError("bil block has %d bits for %d words" % (position, self.words))
        self.layout = {}
        for field, width in self.fields:
            position -= width
            self.layout[field] = (position, width)
        # a signed literal reads as its unsigned bits
        self.reset = self._parse_reset(text.replace("'sd", "'d"), constants)


class Program(gen_top.Test):
    """The APB program of one side, with its scene."""

    def __init__(self, test, side):
        super().__init__(test.name, test.build, test.folder, test.seed)
        self.side = side
        self.blocks["bil"] = BilBlock(test.build)
        self.shadow["bil"] = self.blocks["bil"].reset
        self.monitor_dir = os.path.join(test.folder, side.name)
        os.makedirs(self.monitor_dir, exist_ok=True)

    def wait_until(self, at_ps):
        self.cmd("wait_until %d" % int(round(at_ps)))

    def audio(self, samples):
        path = os.path.join(self.out_dir, "%s.stimulus.txt" % self.side.name)
        with open(path, "w") as handle:
            for index in range(len(samples)):
                handle.write("%.7f %.7f 0 0\n" % (samples[index], samples[index]))
        self.cmd("audio %s" % path)

    def bil_block(self, role, **fields):
        # fields not given keep their reset values
        self.field("bil", "role", ROLE_CODE[role])
        for field, value in fields.items():
            self.field("bil", field, value)
        self.flush("bil")

    def configure(self, hop, bil, sleep_samples):
        # hop and role first, so that both take effect at the first boundary
        self.field("ctl", "hop", hop)
        self.field("ctl", "sleep_samples", sleep_samples)
        self.flush("ctl")
        self.bil_block(**bil)
        self.commit()
        gen_top.standard_setup(self, hop=hop)

    def save_program(self):
        self.cmd("finish")
        with open(os.path.join(self.out_dir, "%s.program.txt" % self.side.name), "w") as handle:
            handle.write("\n".join(self.lines) + "\n")
        # the frames of the side are compared in every test, the decimators only in a workload
        self.setup["checks"] = []
        with open(os.path.join(self.monitor_dir, "setup.json"), "w") as handle:
            json.dump(self.setup, handle)


class WorkloadProgram(Program):
    """A side that runs the program of a single-processor test, with its files in a folder of its own."""

    audio = gen_top.Test.audio

    def __init__(self, test, side):
        super().__init__(test, side)
        self.folder = test.folder
        self.out_dir = os.path.join(test.folder, side.name)
        os.makedirs(self.out_dir, exist_ok=True)

    def save_program(self):
        self.cmd("finish")
        with open(os.path.join(self.folder, "%s.program.txt" % self.side.name), "w") as handle:
            handle.write("\n".join(self.lines) + "\n")
        with open(os.path.join(self.out_dir, "setup.json"), "w") as handle:
            json.dump(self.setup, handle)


class BilTest:
    """Two processors, their programs, the scene, the radio settings and test.json."""

    def __init__(self, name, build, folder, seed, hop, leader="a", ppm=0.0, offset=0,
                 end_ms=30.0, loss_count=None, sleep_samples=1592, scene_ms=None):
        self.name = name
        self.build = build
        self.folder = folder
        self.seed = seed
        self.hop = hop
        self.leader = leader
        self.follower = "b" if leader == "a" else "a"
        self.roles = {leader: "leader", self.follower: "follower"}
        self.offset = offset
        self.end_ms = end_ms
        self.scene_ms = end_ms if scene_ms is None else scene_ms
        self.loss_count = loss_count
        self.sleep_samples = sleep_samples
        periods = {self.leader: clock_period(0.0), self.follower: clock_period(ppm)}
        self.sides = {name: Side(name, periods[name]) for name in ("a", "b")}
        # edge after the tick, radio, first follower edge (half a cycle on average) and two more
        self.latency = int(round(3.5 + RADIO_LATENCY_PS / periods[self.follower]))
        self.disturbances = []
        self.lock_losses = []
        self.expect = {}
        self.silences = {"a": [], "b": []}
        self.events = {"a": [], "b": []}
        self.workloads = {}

    @property
    def leader_side(self):
        return self.sides[self.leader]

    @property
    def follower_side(self):
        return self.sides[self.follower]

    def frame_ps(self, side=None):
        side = side or self.leader_side
        return self.hop * CYCLES_PER_SAMPLE * side.period

    def place(self, error_cycles, leader_cycle0_ps=2e6):
        """Release times that give the follower this phase error at the leader's first message."""
        leader = self.leader_side
        follower = self.follower_side
        leader.release_before(leader_cycle0_ps)
        leader_slot = leader.slot_ps(self.hop, 0)
        shift = (TICK_CYCLES * self.offset - error_cycles) * follower.period
        frame = self.frame_ps(follower)
        shift = (shift + frame / 2) % frame - frame / 2
        target = leader_slot + shift - FIRST_SLOT_CYCLE * follower.period
        if target < 1e6:
            target += frame
        follower.release_before(target)

    def bil(self, side_name, hop=None):
        role = self.roles[side_name]
        values = {"role": role}
        values.update(loop_setting(hop or self.hop))
        if self.loss_count is not None:
            values["loss_count"] = self.loss_count
        if role == "follower":
            values["offset"] = self.offset
            values["latency"] = self.latency
        return values

    # disturbances, in the order of test.json
    def loss(self, from_ms, to_ms):
        self.disturbances.append({"kind": "loss", "from_ps": ms(from_ms), "to_ps": ms(to_ms)})

    def loss_after_lock(self, skip, count):
        """The radio loses count messages to the follower after skipping skip from its first lock on."""
        self.lock_losses.append((skip, count))

    def setting(self, field):
        values = self.bil(self.follower)
        return values[field]

    def message_ps(self, index):
        """Start of the leader's message at its slot index."""
        leader = self.leader_side
        return leader.slot_ps(self.hop, index) + 16 * TICK_CYCLES * leader.period

    def bit_errors(self, side, from_ms, to_ms):
        self.disturbances.append({"kind": "bit_errors", "from_ps": ms(from_ms), "to_ps": ms(to_ms),
                                  "side": side})

    def reset(self, side, at_ps, release_cycle0_ps):
        """A reset after at_ps whose release puts cycle 0 within a period of release_cycle0_ps."""
        timeline = self.sides[side]
        # the program waits for a falling edge after at_ps, and the reset falls 3 ns after the next one
        negedge = (math.floor(at_ps / timeline.period) + 2) * timeline.period
        release = Side(side, timeline.period)
        release.release_before(release_cycle0_ps)
        low = int(round((release.negedge - negedge) / timeline.period))
        self.disturbances.append({"kind": "reset", "side": side, "at_ps": int(round(negedge + 3000)),
                                  "length_ps": int(round(low * timeline.period - 3000))})
        self.events[side].append((at_ps, "reset", low))

    def hop_change(self, side, at_ps, hop):
        self.disturbances.append({"kind": "hop", "side": side, "at_ps": int(round(at_ps)), "hop": hop})
        self.events[side].append((at_ps, "hop", hop))

    def role_change(self, side, at_ps, role):
        self.events[side].append((at_ps, "role", role))

    def sleep(self, side, from_ms, to_ms):
        self.disturbances.append({"kind": "sleep", "side": side, "from_ps": ms(from_ms), "to_ps": ms(to_ms)})
        self.silences[side].append((from_ms, to_ms))

    # scene: one speech mix, the far side a few samples later
    def scene(self):
        # The level of the noise is scaled to its peak over the whole scene. A run cut short of its
        # scene therefore draws the scene at its former length and plays only the beginning of it.
        seconds = self.scene_ms / 1000.0 + 0.002
        rng = np.random.default_rng(SCENE_SEED)
        mix = gen_top.speech_noise(seconds, 0.3, rng) + gen_top.harmonic(seconds, 180.0, 0.15, rng=rng)
        mix = np.concatenate([gen_top.silence(0.001), mix])
        mix = mix[:len(gen_top.silence(0.001)) + int((self.end_ms / 1000.0 + 0.002) * RATE)]
        delayed = np.concatenate([np.zeros(INTERAURAL_SAMPLES), mix[:-INTERAURAL_SAMPLES]])
        scenes = {"a": mix, "b": delayed}
        for side, windows in self.silences.items():
            for from_ms, to_ms in windows:
                scenes[side][int(from_ms * RATE / 1000):int(to_ms * RATE / 1000)] = 0.0
        return scenes

    def program(self, side_name, scene):
        if side_name in self.workloads:
            return self.workload_program(side_name)
        side = self.sides[side_name]
        program = Program(self, side)
        program.cmd("clock %.3f" % side.period)
        program.cmd("monitor %s" % program.monitor_dir)
        program.audio(scene)
        program.cmd("release %d" % int(round(side.release_ps)))
        program.configure(self.hop, self.bil(side_name), self.sleep_samples)
        hop = self.hop
        for event in sorted(self.events[side_name], key=lambda e: e[0]):
            at_ps, kind = event[0], event[1]
            program.wait_until(at_ps)
            if kind == "reset":
                low = event[2]
                # a write in the first cycle after the synchronizer releases, read back after it
                program.mark("reset")
                program.cmd("reset %d 2 %04x %08x" % (low, regs.ADDR["IRQ_ENABLE"], 0x7F))
                program.read(regs.ADDR["IRQ_ENABLE"], 0x7F)
                program.shadow = {name: block.reset for name, block in program.blocks.items()}
                program.configure(hop, self.bil(side_name, hop), self.sleep_samples)
            elif kind == "hop":
                hop = event[2]
                program.mark("hop")
                program.field("ctl", "hop", hop)
                program.flush("ctl")
                # the loop takes the setting of the new hop range in the same commit
                setting = loop_setting(hop)
                if self.loss_count is not None:
                    setting["loss_count"] = self.loss_count
                for field, value in setting.items():
                    program.field("bil", field, value)
                program.flush("bil")
                program.commit()
            elif kind == "role":
                program.mark("role")
                program.field("bil", "role", ROLE_CODE[event[2]])
                program.flush("bil")
                program.commit()
        program.wait_until(ms(self.end_ms))
        program.save_program()

    def workload_program(self, side_name):
        """Hop and role first, then the program of a single-processor test after a delay from the release."""
        side = self.sides[side_name]
        body, delay_ms = self.workloads[side_name]
        program = WorkloadProgram(self, side)
        program.cmd("clock %.3f" % side.period)
        program.cmd("monitor %s" % program.out_dir)
        program.cmd("release %d" % int(round(side.release_ps)))
        program.field("ctl", "hop", self.hop)
        program.flush("ctl")
        program.bil_block(**self.bil(side_name))
        program.commit()
        if delay_ms:
            program.wait_until(side.release_ps + ms(delay_ms))
        program.mark("workload")
        body(program)
        program.save_program()

    def radio(self):
        lines = ["latency %d" % RADIO_LATENCY_PS]
        for item in self.disturbances:
            if item["kind"] == "loss":
                lines.append("loss %d %d" % (item["from_ps"], item["to_ps"]))
            elif item["kind"] == "bit_errors":
                lines.append("bit_errors %s %d %d" % (item["side"], item["from_ps"], item["to_ps"]))
        for skip, count in self.lock_losses:
            lines.append("loss_after_lock %s %d %d" % (self.follower, skip, count))
        with open(os.path.join(self.folder, "radio.txt"), "w") as handle:
            handle.write("\n".join(lines) + "\n")

    def save(self):
        os.makedirs(self.folder, exist_ok=True)
        scenes = self.scene()
        for side in ("a", "b"):
            self.program(side, scenes[side])
        self.radio()
        description = {
            "name": self.name,
            "build": self.build,
            "leader": self.leader,
            "roles": self.roles,
            "clock_ps": {side: self.sides[side].period for side in ("a", "b")},
            "hop": self.hop,
            "offset_ticks": self.offset,
            "latency_cycles": self.latency,
            "radio_latency_ps": RADIO_LATENCY_PS,
            "disturbances": self.disturbances,
            "expect": self.expect,
        }
        with open(os.path.join(self.folder, "test.json"), "w") as handle:
            json.dump(description, handle, indent=2)
            handle.write("\n")


# tests

def t_lock(test, error):
    # one coarse step of error // 4000 samples, then a fine acquisition of the rest
    test.place(error)
    test.expect.update({"lock_within_ms": test.lock_ms, "locked_error_cycles": 32, "stays_locked": True,
                        "coarse_min": 1,
                        "no_events": {test.leader: ["conflict", "mismatch", "lock", "unlock"],
                                      test.follower: ["conflict", "mismatch"]}})


def t_hold(test, error):
    test.place(error)
    test.expect.update({"lock_within_ms": test.lock_ms, "locked_error_cycles": 32, "stays_locked": True,
                        "no_events": {test.leader: ["conflict", "mismatch", "lock", "unlock"],
                                      test.follower: ["conflict", "mismatch", "unlock"]}})


def t_holdover(test):
    t_hold(test, 6)
    # ten slots without a message, past interval + 1 and short of loss_count
    test.loss(15.0, 20.0)


def t_holdover_early_loss(test):
    # The first corrections of the error lengthen the follower's periods while its slow crystal needs them
    # shortened. The radio loses ten messages from the second leader message after the lock on.
    t_hold(test, 6)
    test.loss_after_lock(2, 10)


def t_holdover_at_lock(test):
    # A coarse step of one sample leaves about 15 cycles, and the lost messages follow the lock message
    # at once. Losing loss_count - 2 messages gives loss_count - 1 slots without a steering message.
    t_hold(test, CYCLES_PER_SAMPLE + 15)
    test.expect["coarse_min"] = 1
    test.loss_after_lock(0, test.setting("loss_count") - 2)


def t_holdover_long(test, error=CYCLES_PER_SAMPLE - 100):
    # At 100 ppm a coarse step of one sample leaves -100 cycles, on the side that the slow crystal drifts
    # to, which shortens the acquisition at hop 32. loss_count - 1 slots without a steering message follow
    # from the third leader message after the lock on.
    t_hold(test, error)
    test.expect["coarse_min"] = 1
    test.loss_after_lock(2, test.setting("loss_count") - 2)


def t_slew_loss(test, error, index):
    # no coarse step, so the follower slews the whole error with fine corrections and loses the message
    # of leader slot index on the way
    test.place(error)
    test.expect.update({"lock_within_ms": test.lock_ms, "locked_error_cycles": 32, "stays_locked": True,
                        "no_events": {test.leader: ["conflict", "mismatch", "lock", "unlock"],
                                      test.follower: ["conflict", "mismatch", "unlock"]}})
    start = test.message_ps(index)
    quarter = test.frame_ps() / 4
    test.loss((start - quarter) / 1e9, (start + quarter) / 1e9)


def t_overlap_lock(test, residual):
    # An error of half a frame puts the unlocked follower's message on the leader's, which the half-duplex
    # radio cannot carry both ways. At hop 8 half a frame is exactly four samples, so the coarse step
    # leaves only the residual and no long fine slew follows the overlap.
    test.place(test.hop * CYCLES_PER_SAMPLE // 2 + residual)
    test.expect.update({"lock_within_ms": test.lock_ms, "locked_error_cycles": 32, "stays_locked": True,
                        "coarse_min": 1,
                        "no_events": {test.leader: ["conflict", "mismatch", "lock", "unlock"],
                                      test.follower: ["conflict", "mismatch", "unlock"]}})


def t_bit_errors(test):
    t_hold(test, -9)
    test.bit_errors(test.follower, 12.0, 13.6)
    test.expect["events"] = {test.follower: ["discard"]}


def t_hop_one_side(test):
    t_hold(test, 4)
    at_ps = test.leader_side.slot_ps(test.hop, 24) + 0.4 * test.frame_ps()
    # at hop 12 the two grids keep the messages apart, so each side hears the other's hop
    test.hop_change(test.follower, at_ps, 12)
    test.expect = {"lock_within_ms": test.lock_ms, "locked_error_cycles": 32,
                   "unlocked_ok": [[int(round(at_ps)), ms(test.end_ms)]],
                   "events": {test.follower: ["mismatch", "unlock"], test.leader: ["mismatch"]},
                   "no_events": {test.leader: ["conflict"], test.follower: ["conflict"]}}


def t_role_conflict(test):
    test.roles = {"a": "leader", "b": "leader"}
    test.place(3000)
    # both leaders first, then both followers
    at_ps = test.leader_side.slot_ps(test.hop, 12) + 0.3 * test.frame_ps()
    for side in ("a", "b"):
        test.role_change(side, at_ps, "follower")
    test.expect = {"events": {"a": ["conflict"], "b": ["conflict"]},
                   "no_events": {"a": ["lock", "mismatch"], "b": ["lock", "mismatch"]}}


def t_hop_both(test, new_hop, coarse, residual=200):
    if coarse:
        # The leader's first message arrives a quarter frame after the follower's first slot and asks
        # for a coarse step in that slot interval, whose boundary also commits the new hop on both sides.
        test.place(2 * CYCLES_PER_SAMPLE + residual)
        at_ps = test.follower_side.slot_ps(test.hop, 0) + 0.6 * test.frame_ps()
        test.expect = {"lock_within_ms": test.lock_ms, "locked_error_cycles": 32, "stays_locked": True,
                       "coarse_min": 1}
    else:
        test.place(-5)
        at_ps = test.leader_side.slot_ps(test.hop, 30) + 0.4 * test.frame_ps()
        test.expect = {"lock_within_ms": test.lock_ms, "locked_error_cycles": 32, "stays_locked": True}
    test.expect["no_events"] = {test.leader: ["conflict", "mismatch", "lock", "unlock"],
                                test.follower: ["conflict", "mismatch"]}
    for side in ("a", "b"):
        test.hop_change(side, at_ps, new_hop)


def t_reset_leader(test, shift=150):
    t_hold(test, 7)
    test.expect["no_events"][test.follower].remove("unlock")
    del test.expect["stays_locked"]
    # the new leader grid lies shift cycles after the old one, after about 6 ms without a message
    leader = test.leader_side
    at_ps = leader.slot_ps(test.hop, 30) + 0.7 * test.frame_ps()
    cycle0 = leader.cycle_ps(0) + (44 * test.hop * CYCLES_PER_SAMPLE + shift) * leader.period
    test.reset(test.leader, at_ps, cycle0)
    test.expect.update({"relock": True, "events": {test.follower: ["unlock", "lock"]},
                        "unlocked_ok": [[int(round(at_ps)), int(round(at_ps)) + ms(test.relock_ms)]]})


def t_reset_follower(test, residual=120):
    t_hold(test, -6)
    test.expect["no_events"][test.follower].remove("unlock")
    del test.expect["stays_locked"]
    # after the release the follower needs a coarse step of one sample and residual cycles of fine steering
    follower = test.follower_side
    leader = test.leader_side
    at_ps = follower.slot_ps(test.hop, 24) + 0.5 * test.frame_ps()
    leader_slot = leader.slot_ps(test.hop, 30)
    target_slot = leader_slot + (TICK_CYCLES * test.offset - (CYCLES_PER_SAMPLE + residual)) * follower.period
    cycle0 = target_slot - FIRST_SLOT_CYCLE * follower.period
    test.reset(test.follower, at_ps, cycle0)
    test.expect.update({"relock": True, "coarse_min": 1, "events": {test.follower: ["lock"]},
                        "unlocked_ok": [[int(round(at_ps)), int(round(at_ps)) + ms(test.relock_ms)]]})


def t_sleep_one_side(test):
    t_hold(test, 5)
    test.sleep(test.follower, 8.0, 30.0)


def t_follower_workload(test, body, delay_ms):
    # one coarse step of a sample, then a fine acquisition of the rest, both before the measured window
    test.place(CYCLES_PER_SAMPLE + 9)
    test.workloads[test.follower] = (body, delay_ms)
    # the leader has no workload and sleeps in silence over its whole scene
    test.sleep(test.leader, 0.0, test.end_ms + 3.0)
    test.expect.update({"lock_within_ms": test.lock_ms, "locked_error_cycles": 32, "stays_locked": True,
                        "coarse_min": 1,
                        "no_events": {test.leader: ["conflict", "mismatch", "lock", "unlock"],
                                      test.follower: ["conflict", "mismatch", "unlock"]}})


# the programs and seeds of the single-processor tests, so a follower draws the same audio and trees
LATENCY_BODY, LATENCY_SEED = gen_top.TESTS["latency"]
ACTIVITY_BODY, ACTIVITY_SEED = gen_top.TESTS["activity"]

# name: body, build, seed, hop, leader, follower ppm, offset, end ms, lock bound ms, relock ms, options
# The settle window holds off the lock until the error changes by at most settle_window cycles from one
# message to the next, so the drift must be mostly in the frequency word first. That raised the lock
# bounds and lengths of lock-hop4, lock-hop32, hold-offset, holdover-100ppm, bit-errors, hop-both-coarse,
# reset-leader (with its relock window), the relock window of reset-follower and sleep-one-side. holdover and holdover-100ppm keep a loss
# count of 16, so that their ten lost messages stay a holdover.
TESTS = {
    "bil-lock-hop4": (lambda t: t_lock(t, -7850), "large", 71, 4, "a", 40.0, 0, 26.0, 24.0, 0, {"scene_ms": 32.0}),
    "bil-lock-hop32": (lambda t: t_lock(t, 40100), "large", 72, 32, "a", -40.0, 0, 80.0, 70.0, 0, {}),
    "bil-lock-full-hop4": (lambda t: t_lock(t, -2010), "large", 73, 4, "a", -100.0, 0, 300.0, 295.0, 0, {}),
    "bil-lock-full-hop32": (lambda t: t_lock(t, -2050), "large", 74, 32, "a", -100.0, 0, 300.0, 295.0, 0, {}),
    "bil-hold-offset0": (lambda t: t_hold(t, 5), "large", 75, 8, "a", 30.0, 0, 14.0, 8.0, 0, {"scene_ms": 22.0}),
    "bil-hold-offset": (lambda t: t_hold(t, -8), "small", 76, 16, "b", -60.0, 45, 76.0, 66.0, 0, {}),
    "bil-holdover": (t_holdover, "large", 77, 8, "a", 40.0, 0, 24.0, 8.0, 0, {"loss_count": 16, "scene_ms": 28.0}),
    "bil-holdover-100ppm": (t_holdover_early_loss, "large", 86, 8, "a", 100.0, 0, 36.0, 30.0, 0,
                            {"loss_count": 16, "scene_ms": 45.0}),
    "bil-bit-errors": (t_bit_errors, "large", 78, 8, "b", -50.0, -20, 30.0, 26.0, 0, {}),
    "bil-hop-one-side": (t_hop_one_side, "large", 79, 8, "a", 30.0, 0, 26.0, 8.0, 0, {"loss_count": 8}),
    "bil-role-conflict": (t_role_conflict, "large", 80, 8, "a", 20.0, 0, 14.0, 0, 0, {}),
    "bil-hop-both": (lambda t: t_hop_both(t, 16, False), "large", 81, 8, "a", -30.0, 0, 20.0, 8.0, 0,
                     {"scene_ms": 26.0}),
    "bil-hop-both-coarse": (lambda t: t_hop_both(t, 16, True), "large", 82, 8, "a", 30.0, 0, 100.0, 90.0,
                            0, {}),
    "bil-reset-leader": (t_reset_leader, "large", 83, 8, "a", 40.0, 0, 70.0, 12.0, 45.0, {"loss_count": 8}),
    "bil-reset-follower": (t_reset_follower, "large", 84, 8, "b", -40.0, 30, 65.0, 8.0, 45.0, {}),
    "bil-sleep-one-side": (t_sleep_one_side, "large", 85, 8, "a", 50.0, 0, 28.0, 24.0, 0,
                           {"sleep_samples": 160, "scene_ms": 36.0}),
    # With the settle window the follower at hop 16 and 50 ppm locks only once its integral carries the
    # drift, which takes a few tens of ms from a zero integral. Both workloads therefore start 65 ms after
    # the release, past the 60 ms lock bound, so the whole measured program runs on a locked follower.
    "bil-latency": (lambda t: t_follower_workload(t, LATENCY_BODY, 65.0), "large", LATENCY_SEED, 16, "a", 50.0,
                    0, 4.0, 60.0, 0, {"sleep_samples": 24}),
    "bil-activity": (lambda t: t_follower_workload(t, ACTIVITY_BODY, 65.0), "large", ACTIVITY_SEED, 16, "a",
                     50.0, 0, 4.0, 60.0, 0, {"sleep_samples": 24}),
    # the new tests take the lock target of 300 ms as their bound, and their lengths leave room for the
    # acquisition and the holdover
    "bil-holdover-at-lock": (t_holdover_at_lock, "large", 87, 8, "a", 100.0, 0, 32.0, 300.0, 0,
                             {"scene_ms": 45.0}),
    "bil-holdover-long-hop32": (t_holdover_long, "large", 88, 32, "a", 100.0, 0, 100.0, 300.0, 0, {}),
    "bil-slew-loss-hop32": (lambda t: t_slew_loss(t, 1000, 35), "large", 89, 32, "a", 100.0, 0, 305.0, 300.0,
                            0, {}),
    "bil-overlap-lock": (lambda t: t_overlap_lock(t, -5), "large", 90, 8, "a", 0.0, 0, 12.0, 300.0, 0,
                         {"scene_ms": 20.0}),
    # a residual of -25 cycles is about the error at which the proportional term alone cancels 100 ppm
    "bil-overlap-lock-100ppm": (lambda t: t_overlap_lock(t, -25), "large", 91, 8, "a", 100.0, 0, 26.0, 300.0,
                                0, {"scene_ms": 35.0}),
    # Shorter scenes of the cases that wait for a lock at 30 to 100 ppm or after a wide step, which run in
    # make bil-full. At hop 16 and 32 a lock window of 8 cycles lets the proportional term carry 15.6 ppm,
    # so near that drift the lock comes soon after the acquisition, and a holdover from it drifts further
    # than one at 100 ppm, whose integral has learnt more of the drift by then. The workloads run at 25 ppm,
    # a fine correction in about every tenth sample, so that every frame of their windows has one.
    "bil-lock-hop32-10ppm": (lambda t: t_lock(t, 40020), "large", 92, 32, "a", -10.0, 0, 44.0, 40.0, 0, {}),
    "bil-hold-offset-20ppm": (lambda t: t_hold(t, -8), "small", 93, 16, "b", -20.0, 45, 22.0, 18.0, 0, {}),
    "bil-holdover-long-hop32-15ppm": (lambda t: t_holdover_long(t, CYCLES_PER_SAMPLE - 5), "large", 94, 32, "a",
                                      15.0, 0, 54.0, 300.0, 0, {}),
    "bil-hop-both-coarse-10ppm": (lambda t: t_hop_both(t, 16, True, 20), "large", 95, 8, "a", 10.0, 0, 28.0,
                                  24.0, 0, {}),
    # the relock takes about 30 ms after a step of 120 or 150 cycles and about 13 ms after 20 or 30
    "bil-reset-leader-near": (lambda t: t_reset_leader(t, 30), "large", 96, 8, "a", 40.0, 0, 44.0, 12.0, 24.0,
                              {"loss_count": 8}),
    "bil-reset-follower-near": (lambda t: t_reset_follower(t, 20), "large", 97, 8, "b", -40.0, 30, 36.0, 8.0,
                                20.0, {}),
    # the activity window is 40 ms, as in aco-activity, and both windows start past the lock bound
    "bil-latency-25ppm": (lambda t: t_follower_workload(t, LATENCY_BODY, 0.0), "large", LATENCY_SEED, 16, "a",
                          -25.0, 0, 4.0, 32.0, 0, {"sleep_samples": 24}),
    "bil-activity-25ppm": (lambda t: t_follower_workload(t, lambda program: ACTIVITY_BODY(program, window_ms=40),
                                                         25.0), "large", ACTIVITY_SEED, 16, "a", -25.0, 0, 4.0,
                           32.0, 0, {"sleep_samples": 24}),
}


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: gen_bil.py <test> <folder>")
    name, folder = sys.argv[1:3]
    if name not in TESTS:
        sys.exit("unknown test %s" % name)
    body, build, seed, hop, leader, ppm, offset, end_ms, lock_ms, relock_ms, options = TESTS[name]
    test = BilTest(name, build, folder, seed, hop, leader=leader, ppm=ppm, offset=offset, end_ms=end_ms,
                   **options)
    test.lock_ms = lock_ms
    test.relock_ms = relock_ms
    body(test)
    test.save()


if __name__ == "__main__":
    main()
