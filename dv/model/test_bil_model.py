#!/usr/bin/env python3
import argparse
import binascii
import bisect
import heapq
import json
import math
import os
import random
import re
import shutil
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import check_bil  # noqa: E402
import wci_bil_model as model  # noqa: E402

LEADER_CLOCK_PS = 15625.0
FOLLOWER_CLOCK_PS = 15626.5625
RADIO_LATENCY_PS = 150000
LATENCY_CYCLES = 13
LOCK_TARGET_MS = 300
ERROR_TARGET_CYCLES = 32

CFG_ORDER = ("role", "interval", "offset", "latency", "lock_window", "unlock_window", "kp_shift", "ki_shift",
             "lock_count", "loss_count", "settle_window", "hop")


def package_reset():
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "rtl", "pkg", "wci_bil_types.svh")
    with open(path) as handle:
        text = handle.read()
    body = re.search(r"BIL_CFG_RESET\s*=\s*'\{(.*?)\};", text, re.S).group(1)
    values = {}
    for field, literal in re.findall(r"(\w+)\s*:\s*([^,\s]+)", body):
        if field.startswith("reserved"):
            continue
        number = re.fullmatch(r"(?:\d+)?'s?d(\d+)|(\d+)", literal.strip())
        if number is None:
            raise ValueError("cannot read the reset value %s of %s" % (literal, field))
        values[field] = int(number.group(1) or number.group(2))
    missing = set(CFG_ORDER) - set(values) - {"hop"}
    if missing:
        raise ValueError("no reset value for %s" % ", ".join(sorted(missing)))
    values["hop"] = 8
    return values


RESET_CFG = package_reset()

# loop settings per hop range, which keep the loop gains per slot about equal
LOOP_SETTINGS = (
    (4, 5, {"kp_shift": 5, "ki_shift": 9}),
    (6, 11, {"kp_shift": 6, "ki_shift": 10}),
    (12, 32, {"kp_shift": 7, "ki_shift": 11}),
)
LOOP_COMMON = {"lock_window": 8, "settle_window": 2, "lock_count": 12, "loss_count": 8, "unlock_window": 64}


def loop_settings(hop):
    for low, high, values in LOOP_SETTINGS:
        if low <= hop <= high:
            return dict(LOOP_COMMON, **values)
    raise ValueError("no loop setting for hop %d" % hop)

# cycle numbers c of one sample period, indexed by the cycle within the period
PERIOD_TABLE = {
    0: list(range(4000)),
    1: list(range(2002)) + list(range(2001, 4000)),
    -1: list(range(2001)) + list(range(2002, 4000)),
}
FIRST_CYCLE_OF = {shift: {} for shift in PERIOD_TABLE}
for shift, table in PERIOD_TABLE.items():
    for index, number in enumerate(table):
        FIRST_CYCLE_OF[shift].setdefault(number, index)

SAMPLE, BOUNDARY, SLOT, TICK, BIT, CLOSE, COUNT, END, RADIO = range(9)

# cycles from the closing tick to the outputs of a decision
PEER_CYCLES = 1
PHASE_CYCLES = 11
WORD_CYCLES = 12
LOCK_CYCLES = 13
COARSE_CYCLES = 16


# reference coding, by polynomial division instead of a shift register

def crc_remainder(bits):
    value = (0xFFFF << len(bits)) ^ (int(bits, 2) << 16)
    for shift in range(value.bit_length() - 17, -1, -1):
        if (value >> (shift + 16)) & 1:
            value ^= 0x11021 << shift
    return value


def build_message(role_bit, hop, slot, status):
    payload = format(role_bit, "01b") + format(hop - 1, "05b") + format(slot & 255, "08b") + format(status, "04b")
    return "01001110" + payload + format(crc_remainder(payload), "016b")


def read_message(bits):
    if len(bits) != 42 or bits[:8] != "01001110" or crc_remainder(bits[8:26]) != int(bits[26:], 2):
        return None
    return int(bits[8]), int(bits[9:14], 2) + 1, int(bits[14:22], 2), int(bits[22:26], 2)


def floor_shift(value, shift):
    return math.floor(value / (1 << shift))


def limit(value):
    return min(65536, max(-65536, value))


class Simulation:
    def __init__(self, setup):
        self.setup = setup
        self.queue = []
        self.order = 0
        self.now = 0.0
        self.sides = {}
        self.random = random.Random(setup.get("seed", 1))

    def at(self, time, priority, action, *args):
        self.order += 1
        heapq.heappush(self.queue, (time, priority, self.order, action, args))

    def run(self, until, stop=None):
        while self.queue and self.queue[0][0] <= until:
            time, _, _, action, args = heapq.heappop(self.queue)
            self.now = time
            action(*args)
            if stop is not None and stop():
                break

    def disturbed(self, kind, side, time):
        for entry in self.setup.get("disturbances", []):
            if entry["kind"] == kind and entry.get("side", side) == side and entry["from_ps"] <= time <= entry["to_ps"]:
                return True
        return False


class Processor:
    def __init__(self, simulation, name, clock_ps, origin_ps, cfg, stim):
        self.simulation = simulation
        self.name = name
        self.clock = clock_ps
        self.origin = origin_ps
        self.program = dict(cfg)
        self.stim_plan = stim
        self.lines = []
        self.status_log = []
        self.peer_log = []
        self.epoch = 0
        self.tick_delays = {}
        self.in_reset = False
        self.active = False
        self.peer = None
        self.locks = []
        self.record = simulation.setup.get("record", True)
        self.slot_log = []
        self.steered = 0
        self.drop = 0
        self.dropped = 0

    # clock and log
    def time_of(self, cycle):
        return self.origin + cycle * self.clock

    def cycle_after(self, time):
        return math.floor((time - self.origin) / self.clock) + 1

    def log(self, cycle, kind, *fields):
        if not self.record:
            return
        self.lines.append((cycle, len(self.lines), "%d %d %s%s" % (
            cycle, round(self.time_of(cycle)), kind, "".join(" " + str(field) for field in fields))))

    # a bound method and its arguments, not a closure, so that a deep copy of the simulation runs on its own
    def at(self, cycle, priority, action, *args):
        self.simulation.at(self.time_of(cycle), priority, self.guarded, self.epoch, action, args)

    def guarded(self, epoch, action, args):
        if self.epoch == epoch:
            action(*args)

    # reset
    def hold_reset(self, time):
        self.epoch += 1
        if not self.in_reset:
            self.log(self.cycle_after(time), "reset", 1)
        self.in_reset = True
        self.active = False

    def release(self, time):
        start = self.cycle_after(time) + 2
        self.simulation.at(self.time_of(start), SAMPLE - 1, self.start, start)

    def start(self, cycle):
        self.epoch += 1
        self.in_reset = False
        self.log(cycle, "reset", 0)
        self.cfg = dict(RESET_CFG)
        self.commit_waiting = dict(self.program)
        self.log(cycle, "cfg", *[self.cfg[name] for name in CFG_ORDER])
        self.stim = None
        self.update_stim(cycle)
        self.next_boundary = 7
        self.coarse_waiting = False
        self.coarse_carry = {}
        self.logged_slot = False
        self.since_slot = 0
        self.fine_request = 0
        self.status_log.append((cycle, (0, 0, 0), True))
        self.peer_log.append((cycle, (0, 0, 0, 0, 0), True))
        self.bil_reset()
        self.begin_period(0, cycle)

    def update_stim(self, cycle):
        time = self.time_of(cycle)
        value = (1, 0, 0)
        for start, setting in self.stim_plan:
            if time >= start:
                value = setting
        if value != self.stim:
            self.stim = value
            self.log(cycle, "stim", *value)

    # timebase
    def begin_period(self, index, cycle):
        self.period = index
        self.period_start = cycle
        self.update_stim(cycle)
        self.log(cycle, "sample")
        if self.logged_slot:
            self.since_slot += 1
        self.shift = self.bil_sample(cycle)
        self.table = PERIOD_TABLE[self.shift]
        self.next_start = cycle + len(self.table)
        self.at(cycle + 512, BOUNDARY, self.boundary, index)
        self.at(self.next_start, SAMPLE, self.begin_period, index + 1, self.next_start)
        self.send_ticks()

    def cycle_of(self, number):
        return self.period_start + FIRST_CYCLE_OF[self.shift][number]

    def number_of(self, cycle):
        return self.table[cycle - self.period_start]

    def position_of(self, cycle):
        if not self.logged_slot:
            return -1
        return 4000 * self.since_slot + self.number_of(cycle) - 2912

    def boundary(self, index):
        if index != self.next_boundary:
            return
        cycle = self.period_start + 512
        if self.commit_waiting:
            before = dict(self.cfg)
            self.cfg.update(self.commit_waiting)
            self.commit_waiting = {}
            if self.cfg != before:
                self.log(cycle, "cfg", *[self.cfg[name] for name in CFG_ORDER])
                if self.cfg["role"] != before["role"]:
                    self.bil_role_change(cycle)
        self.next_boundary = index + self.cfg["hop"]
        self.at(self.cycle_of(2912), SLOT, self.slot, index)

    def commit(self, values):
        self.commit_waiting.update(values)

    def coarse_request(self, samples):
        if self.coarse_waiting:
            return
        self.coarse_waiting = True
        self.next_boundary += samples
        self.coarse_carry[self.next_boundary] = samples

    def slot(self, index):
        cycle = self.cycle_of(2912)
        carried = self.coarse_carry.pop(index, 0)
        if carried:
            self.coarse_waiting = False
        self.log(cycle, "slot", carried, self.cfg["hop"])
        self.logged_slot = True
        self.since_slot = 0
        self.bil_slot(cycle, carried)
        self.at(cycle, COUNT, self.slot_end, cycle)

    # after a burst that closes at the slot's tick, which replaces the count when it steers
    def slot_end(self, cycle):
        if self.role() is not None and self.steered_at != cycle:
            self.bil_count(cycle)
        self.slot_log.append((self.time_of(cycle), self.locked))

    # the bil unit
    def role(self):
        return {1: "leader", 2: "follower"}.get(self.cfg["role"])

    def bil_reset(self):
        self.locked = 0
        self.run_count = 0
        self.integral = 0
        self.word = 0
        self.accumulator = 0
        self.phase = 0
        self.missing = 0
        self.step_pending = False
        self.slots = 0
        self.countdown = 0
        self.sent_last = False
        self.own_slot = None
        self.burst = None
        self.burst_version = 0
        self.sending = None
        self.peer = (0, 0, 0, 0, 0)
        self.steered_at = None

    def bil_role_change(self, cycle):
        self.bil_reset()
        self.active = False
        self.publish(cycle + self.delay(0, 24, cycle))

    def publish(self, cycle):
        if not self.record:
            return
        self.status_log.append((cycle, (self.locked, self.phase, self.word), False))
        self.peer_log.append((cycle, self.peer, False))

    # the status fields of a steering message change one by one
    def publish_steering(self, cycle, locked, word):
        if not self.record:
            return
        self.status_log.append((cycle + PHASE_CYCLES, (locked, self.phase, word), False))
        self.status_log.append((cycle + WORD_CYCLES, (locked, self.phase, self.word), False))
        self.status_log.append((cycle + LOCK_CYCLES, (self.locked, self.phase, self.word), False))

    def setting(self, name):
        return self.cfg[name] or 1

    def bil_sample(self, cycle):
        if self.role() != "follower":
            return 0
        self.accumulator += self.word
        if self.accumulator >= 65536:
            self.accumulator -= 65536
            self.log(cycle + self.delay(1, 1200), "fine", "+1")
            return 1
        if self.accumulator <= -65536:
            self.accumulator += 65536
            self.log(cycle + self.delay(1, 1200), "fine", "-1")
            return -1
        return 0

    # outputs come a random number of cycles after their sample or tick, inside the windows allowed. The
    # outputs of one tick share one delay, so that a later snapshot never lands before an earlier one.
    def delay(self, low, high, tick=None):
        if tick is None:
            return self.simulation.random.randint(low, high)
        if tick not in self.tick_delays:
            self.tick_delays = {tick: self.simulation.random.randint(low, high)}
        return self.tick_delays[tick]

    def bil_slot(self, cycle, carried):
        role = self.role()
        if role is None:
            return
        self.own_slot = cycle
        self.slot_index = self.slots
        self.slots += 1
        if carried:
            self.step_pending = False
        if self.countdown:
            self.countdown -= 1
        else:
            self.countdown = self.setting("interval") - 1
            self.offer(cycle)

    def bil_count(self, cycle):
        self.missing = min(255, self.missing + 1)
        out = cycle + self.delay(0, 24, cycle)
        if self.role() == "follower":
            if self.missing >= self.setting("interval") + 1:
                self.word = self.integral
            if self.locked and self.missing >= self.setting("loss_count"):
                self.locked = 0
                self.run_count = 0
                self.log(out, "event", "unlock")
        self.publish(out)

    def offer(self, cycle):
        if self.sending is not None:
            self.sent_last = False
            return
        if self.role() == "follower" and not self.locked and self.sent_last:
            self.sent_last = False
            return
        self.sent_last = True
        hop = self.cfg["hop"]
        ticks = 125 * hop
        half = ticks // 2
        if self.role() == "leader":
            delay = 16
        else:
            delay = 16 + half - max(1 - half, min(half - 1, self.cfg["offset"]))
        stimulating, lockout, asleep = self.stim
        status = self.locked * 8 + lockout * 4 + stimulating * 2 + asleep
        bits = build_message(0 if self.role() == "leader" else 1, hop, self.slot_index, status)
        first = self.period * 125 + 91 + delay
        self.sending = {"bits": bits, "first": first, "last": first + 42, "lost": None, "position": None}
        self.send_ticks()

    def send_ticks(self):
        message = self.sending
        if message is None:
            return
        base = self.period * 125
        for tick in range(max(message["first"], base), min(message["last"], base + 124) + 1):
            cycle = self.cycle_of(32 * (tick - base))
            if tick == message["first"]:
                self.at(cycle, TICK, self.tx_start, message, cycle)
            if tick == message["last"]:
                self.at(cycle, END, self.tx_end, message, cycle)
            else:
                self.at(cycle, TICK, self.tx_bit, message, cycle, message["bits"][tick - message["first"]])

    def tx_start(self, message, cycle):
        if message is not self.sending:
            return
        message["position"] = self.position_of(cycle)
        message["lost"] = self.simulation.disturbed("loss", self.name, self.time_of(cycle)) or self.drop > 0
        if self.drop > 0:
            self.drop -= 1
            self.dropped += 1
        self.active = True

    def tx_bit(self, message, cycle, bit):
        if message is not self.sending or message["lost"]:
            return
        change = self.time_of(cycle + 1)
        other = self.simulation.sides[self.partner]
        self.simulation.at(change + self.simulation.setup["radio_latency_ps"], RADIO, other.strobe, bit)

    def tx_end(self, message, cycle):
        if message is not self.sending:
            return
        self.log(cycle + 1, "tx", message["position"], message["bits"])
        self.sending = None
        self.active = False

    # receiving, from the strobe edge through the two-flop synchronizer
    def strobe(self, bit):
        time = self.simulation.now
        if self.in_reset or self.active or self.simulation.disturbed("sleep", self.name, time):
            return
        if self.simulation.disturbed("bit_errors", self.name, time):
            bit = "1" if bit == "0" else "0"
        cycle = self.cycle_after(time) + 2
        self.simulation.at(self.time_of(cycle), BIT, self.guarded_bit, self.epoch, cycle, bit)

    def guarded_bit(self, epoch, cycle, bit):
        if epoch == self.epoch and not self.in_reset:
            self.receive(cycle, bit)

    def receive(self, cycle, bit):
        self.log(cycle, "bit", bit, self.position_of(cycle))
        if self.role() is None:
            return
        if self.burst is None:
            self.burst = {"bits": "", "stamp": None, "pending": False, "first": cycle}
        burst = self.burst
        burst["bits"] += bit
        if len(burst["bits"]) == 8:
            if self.own_slot is not None:
                burst["stamp"] = self.position_of(cycle)
            burst["pending"] = self.step_pending
        burst["last"] = cycle
        burst["last_time"] = self.time_of(cycle)
        tick = self.number_of(cycle) // 32 + 3
        if tick < 125:
            close = self.cycle_of(32 * tick)
        else:
            close = self.next_start + 32 * (tick - 125)
        self.burst_version += 1
        self.at(close, CLOSE, self.close, close, self.burst_version)

    def close(self, cycle, version):
        if version != self.burst_version or self.burst is None:
            return
        burst = self.burst
        self.burst = None
        out = cycle + PEER_CYCLES
        fields = read_message(burst["bits"])
        if fields is None:
            self.log(out, "event", "discard")
            return
        role_bit, hop, slot, status = fields
        self.peer = (1, role_bit, hop, slot, status)
        own_bit = 0 if self.role() == "leader" else 1
        if role_bit == own_bit:
            self.log(out, "event", "conflict")
        if hop != self.cfg["hop"]:
            self.log(out, "event", "mismatch")
        self.simulation.valid.setdefault(self.name, burst["last_time"])
        if self.record:
            self.peer_log.append((out, self.peer, False))
        if (self.role() == "follower" and role_bit == 0 and hop == self.cfg["hop"] and not burst["pending"]
                and burst["stamp"] is not None):
            self.steered_at = cycle
            locked, word = self.locked, self.word
            self.loop(burst, cycle)
            self.publish_steering(cycle, locked, word)

    def loop(self, burst, cycle):
        cycles = 4000 * self.cfg["hop"]
        expected = 32 * (23 - self.cfg["offset"]) + self.cfg["latency"]
        error = (burst["stamp"] - expected) % cycles
        if error >= cycles // 2:
            error -= cycles
        swing = abs(error - self.phase)
        self.phase = error
        self.missing = 0
        self.steered += 1
        self.simulation.steering.setdefault(self.name, (burst["last_time"], error))
        if not self.locked and abs(error) > 2000:
            whole = error if error >= 0 else error + cycles
            samples = (whole + 2000) // 4000
            self.log(cycle + COARSE_CYCLES, "coarse", samples)
            self.coarse_request(samples)
            self.step_pending = True
            self.run_count = 0
            return
        proportional = floor_shift(error * 65536, self.cfg["kp_shift"])
        wanted = self.integral + proportional
        self.word = limit(wanted)
        if -65536 <= wanted <= 65536:
            self.integral = limit(self.integral + floor_shift(error * 65536, self.cfg["ki_shift"]))
        inside = abs(error) <= self.cfg["lock_window"] and swing <= self.cfg["settle_window"]
        self.run_count = min(255, self.run_count + 1) if inside else 0
        if self.locked:
            if abs(error) > self.cfg["unlock_window"]:
                self.locked = 0
                self.run_count = 0
                self.log(cycle + LOCK_CYCLES, "event", "unlock")
        elif self.run_count >= self.setting("lock_count"):
            self.locked = 1
            self.locks.append(self.time_of(cycle + LOCK_CYCLES))
            self.log(cycle + LOCK_CYCLES, "event", "lock")

    # log file
    def write(self, path):
        rows = list(self.lines)
        rows += self.history_rows(self.status_log, "status", True)
        rows += self.history_rows(self.peer_log, "peer", False)
        resets = sorted(cycle for cycle, _, text in self.lines if text.split()[2] == "reset")
        rows = [row for row in rows if row[2].split()[2] == "reset" or not self.held(row[0], resets)]
        rows.sort(key=lambda row: (row[0], row[1]))
        with open(path, "w") as handle:
            for _, _, text in rows:
                handle.write(text + "\n")

    def history_rows(self, history, kind, show_release):
        final = {}
        for cycle, value, release in history:
            final[cycle] = (value, release or final.get(cycle, (None, False))[1])
        rows = []
        shown = None
        for cycle in sorted(final):
            value, release = final[cycle]
            if (release and show_release) or (not release and value != shown):
                rows.append((cycle, 1 << 30, "%d %d %s %s" % (
                    cycle, round(self.time_of(cycle)), kind, " ".join(str(field) for field in value))))
            shown = value
        return rows

    @staticmethod
    def held(cycle, resets):
        return bisect.bisect_right(resets, cycle) % 2 == 1


def simulate(setup, folder, stop_at_lock=False, stop=None, hook=None):
    simulation = build(setup)
    follower = simulation.sides[setup["follower"]] if setup.get("follower") else None
    if stop_at_lock and follower:
        stop = lambda: bool(follower.locks)  # noqa: E731
    if hook is not None:
        hook(simulation)
    simulation.run(setup["end_ps"], stop)
    os.makedirs(folder, exist_ok=True)
    for name, side in simulation.sides.items():
        side.write(os.path.join(folder, "%s.bil.log" % name))
    test = {key: setup[key] for key in ("name", "build", "leader", "roles", "clock_ps", "hop", "offset_ticks",
                                        "latency_cycles", "radio_latency_ps", "disturbances", "expect")}
    with open(os.path.join(folder, "test.json"), "w") as handle:
        json.dump(test, handle, indent=2)
    return simulation


def build(setup):
    simulation = Simulation(setup)
    simulation.valid = {}
    simulation.steering = {}
    hop = setup["hop"]
    leader_cfg = {"role": 1, "hop": hop, "interval": setup.get("interval", 1)}
    follower_cfg = {"role": 2, "hop": hop, "interval": setup.get("interval", 1),
                    "offset": setup["offset_ticks"], "latency": setup["latency_cycles"]}
    roles = setup["roles"]
    configs = {"leader": leader_cfg, "follower": follower_cfg}
    for name in ("a", "b"):
        cfg = dict(configs[roles[name]])
        cfg.update(setup.get("cfg", {}).get(name, {}))
        side = Processor(simulation, name, setup["clock_ps"][name], setup["origin_ps"][name], cfg,
                         setup.get("stim", {}).get(name, []))
        simulation.sides[name] = side
    simulation.sides["a"].partner = "b"
    simulation.sides["b"].partner = "a"
    for name, side in simulation.sides.items():
        simulation.at(0, 0, side.hold_reset, 0)
        simulation.at(setup["release_ps"][name], 0, side.release, setup["release_ps"][name])
    for entry in setup.get("disturbances", []):
        side = simulation.sides.get(entry.get("side"))
        if entry["kind"] == "reset":
            simulation.at(entry["at_ps"], 0, side.hold_reset, entry["at_ps"])
            simulation.at(entry["at_ps"] + entry["length_ps"], 0, side.release, entry["at_ps"] + entry["length_ps"])
        elif entry["kind"] == "hop":
            simulation.at(entry["at_ps"], 0, side.commit, {"hop": entry["hop"]})
    return simulation


def lock_setup(name, hop, delay_ps, end_ms, expect):
    return {
        "name": name, "build": "large", "leader": "a", "roles": {"a": "leader", "b": "follower"},
        "follower": "b", "clock_ps": {"a": LEADER_CLOCK_PS, "b": FOLLOWER_CLOCK_PS},
        "origin_ps": {"a": 0.0, "b": 3700.0}, "release_ps": {"a": 1000000, "b": 1000000 + delay_ps},
        "hop": hop, "offset_ticks": 0, "latency_cycles": LATENCY_CYCLES, "radio_latency_ps": RADIO_LATENCY_PS,
        "disturbances": [], "expect": expect, "end_ps": end_ms * 1e9,
        "stim": {"a": [(0, (1, 0, 0))], "b": [(0, (1, 0, 0)), (60e9, (1, 0, 1)), (70e9, (0, 1, 0))]},
    }


# test cases

class Outcome:
    def __init__(self):
        self.failures = []
        self.figures = []

    def check(self, condition, text, group="model"):
        print("%s [%s] %s" % ("PASS" if condition else "FAIL", group, text))
        if not condition:
            self.failures.append((group, text))

    def figure(self, text):
        self.figures.append(text)
        print("FIGURE %s" % text)


def coding(outcome):
    reference = int.from_bytes(b"123456789", "big")
    bits = format(reference, "072b")
    outcome.check(crc_remainder(bits) == 0x29B1 == binascii.crc_hqx(b"123456789", 0xFFFF),
                  "CRC-16-CCITT of 123456789 is 0x29B1 by division and by binascii")
    generator = random.Random(7)
    agree = True
    for _ in range(2000):
        role, hop, slot, status = generator.randint(0, 1), generator.randint(1, 32), generator.randint(0, 255), \
            generator.randint(0, 15)
        text = build_message(role, hop, slot, status)
        agree &= "".join(map(str, model.encode(role, hop, slot, status))) == text
        agree &= model.decode([int(bit) for bit in text]) == {"role": role, "hop": hop, "slot": slot,
                                                              "status": status}
        flipped = generator.randrange(42)
        broken = text[:flipped] + ("1" if text[flipped] == "0" else "0") + text[flipped + 1:]
        agree &= model.decode([int(bit) for bit in broken]) is None and read_message(broken) is None
    outcome.check(agree, "model coding equals the reference coding over 2,000 messages and rejects every single bit error")


def follower_errors(side, after):
    return [abs(value[1]) for cycle, value, _ in side.status_log if side.time_of(cycle) > after]


def sweep_run(hop, delay, root, gains):
    folder = os.path.join(root, "sweep")
    setup = lock_setup("bil-sweep-hop%d" % hop, hop, delay, 440, {})
    setup["cfg"] = {"b": gains}
    holder = {}

    def settled():
        side = holder["sim"].sides["b"]
        return side.locks and holder["sim"].now > side.locks[0] + 60e9

    simulation = simulate(setup, folder, stop=settled, hook=lambda sim: holder.update(sim=sim))
    side = simulation.sides["b"]
    first = simulation.valid.get("b")
    steering = simulation.steering.get("b")
    shutil.rmtree(folder)
    lock = (side.locks[0] - first) / 1e9 if side.locks and first is not None else None
    worst = max(follower_errors(side, side.locks[0]) or [0]) if side.locks else None
    return {"delay": delay, "lock": lock, "worst": worst, "error": steering[1] if steering else None}


def sweep(hop, root, gains, outcome):
    slot_ps = 4000 * hop * FOLLOWER_CLOCK_PS
    trials = [sweep_run(hop, slot_ps * index / 8, root, gains) for index in range(8)]
    base = trials[0]
    for target in (-2010, -1990, -1000, 1000, 1990, 2010):
        if base["error"] is None:
            break
        delay = (base["delay"] + (base["error"] - target) * FOLLOWER_CLOCK_PS) % slot_ps
        trials.append(sweep_run(hop, delay, root, gains))
    for trial in trials:
        print("  hop %d delay %9.1f ns first error %6s lock %s ms largest error after lock %s" % (
            hop, trial["delay"] / 1000, trial["error"],
            "%7.2f" % trial["lock"] if trial["lock"] is not None else "   none", trial["worst"]))
    locked = [trial for trial in trials if trial["lock"] is not None]
    outcome.check(len(locked) == len(trials), "hop %d: every initial phase of the sweep locks in the simulation" % hop,
                  "target")
    if not locked:
        return trials[:1]
    slowest = max(locked, key=lambda trial: trial["lock"])
    widest = max(locked, key=lambda trial: trial["worst"])
    return [slowest] if widest is slowest else [slowest, widest]


def lock_case(hop, trial, label, root, gains, outcome):
    name = "bil-lock-hop%d-%s" % (hop, label)
    folder = os.path.join(root, name)
    expect = {"lock_within_ms": LOCK_TARGET_MS, "locked_error_cycles": ERROR_TARGET_CYCLES, "stays_locked": True,
              "no_events": {"a": ["conflict", "mismatch", "discard"], "b": ["conflict", "mismatch"]}}
    setup = lock_setup(name, hop, trial["delay"], 440, expect)
    setup["cfg"] = {"b": gains}
    holder = {}

    def settled():
        side = holder["sim"].sides["b"]
        return side.locks and holder["sim"].now > side.locks[0] + 60e9

    simulate(setup, folder, stop=settled, hook=lambda sim: holder.update(sim=sim))
    pair = check_bil.check_pair(folder)
    replayed = len(pair.sides) == 2 and all(results.passed for results in pair.sides.values())
    outcome.check(replayed, "%s: the model replays both sides without a mismatch" % name, "model")
    follower = pair.sides.get("b")
    lock = None
    if follower is not None and follower.observations["valid"]:
        first = follower.observations["valid"][0][1]
        locks = [line.time for line in check_bil.events_of(follower, "lock")]
        lock = (locks[0] - first) / 1e9 if locks else None
    outcome.check(lock is not None and lock <= LOCK_TARGET_MS,
                  "%s: locked %s ms after the first valid message, target %d ms"
                  % (name, "%.2f" % lock if lock is not None else "never", LOCK_TARGET_MS), "target")
    outcome.check(not pair.failures, "%s: expectations of test.json (lock, slot error, stays locked)" % name, "target")

    # a leader message that straddles the commit of the follower role arrives cut and is rightly discarded
    if follower is not None:
        slots = [line.cycle for line in follower.lines if line.kind == "slot"]
        late = [line for line in check_bil.events_of(follower, "discard") if slots and line.cycle > slots[0]]
        outcome.check(bool(slots) and not late, "%s: no discard at the follower after its first slot (%d before it)"
                      % (name, len(check_bil.events_of(follower, "discard")) - len(late)), "target")
    if lock is not None:
        outcome.figure("hop %d, %s initial phase (follower released %.1f ns late): lock %.2f ms after the first "
                       "valid message" % (hop, label, trial["delay"] / 1000, lock))
    for text in pair.figures:
        outcome.figure("hop %d, %s initial phase: %s" % (hop, label, text))
    return folder


def probe_lock(setup, root):
    folder = os.path.join(root, "probe")
    simulation = simulate(dict(setup, disturbances=[], end_ps=440e9), folder, stop_at_lock=True)
    shutil.rmtree(folder)
    locks = simulation.sides[setup["follower"]].locks
    return locks[0] if locks else 0.0


def replay_case(setup, root, outcome, text):
    folder = os.path.join(root, setup["name"])
    simulate(setup, folder)
    pair = check_bil.check_pair(folder)
    replayed = len(pair.sides) == 2 and all(results.passed for results in pair.sides.values())
    outcome.check(replayed, "%s: the model replays both sides without a mismatch" % setup["name"], "model")
    outcome.check(not pair.failures, "%s: %s" % (setup["name"], text), "model")
    return folder


def scenario_disturbed(root, outcome):
    setup = lock_setup("bil-disturbed-hop8", 8, 4000 * 4 * FOLLOWER_CLOCK_PS + 9e6, 0, {})
    setup.update({"offset_ticks": 40, "interval": 2})
    setup["cfg"] = {"b": {"lock_count": 4, "loss_count": 12}}
    lock = probe_lock(setup, root)
    ms = 1e9
    setup["disturbances"] = [
        {"kind": "loss", "from_ps": lock + 20 * ms, "to_ps": lock + 60 * ms},
        {"kind": "bit_errors", "from_ps": lock + 110 * ms, "to_ps": lock + 122 * ms, "side": "a"},
        {"kind": "bit_errors", "from_ps": lock + 100 * ms, "to_ps": lock + 106 * ms, "side": "b"},
    ]
    setup["expect"] = {"relock": True, "coarse_min": 1,
                       "events": {"b": ["unlock", "discard", "lock"], "a": ["discard"]},
                       "no_events": {"a": ["conflict", "mismatch"], "b": ["conflict", "mismatch"]}}
    setup["end_ps"] = lock + 160 * ms
    return replay_case(setup, root, outcome, "loss, bit errors, offset 40 and interval 2")


def scenario_leader_reset(root, outcome):
    setup = lock_setup("bil-leader-reset-hop4", 4, 4000 * 2 * FOLLOWER_CLOCK_PS + 3e6, 0, {})
    lock = probe_lock(setup, root)
    ms = 1e9
    setup["disturbances"] = [{"kind": "reset", "side": "a", "at_ps": lock + 20 * ms, "length_ps": 3 * ms}]
    setup["expect"] = {"relock": True, "coarse_min": 1, "events": {"b": ["unlock", "lock"]},
                       "no_events": {"a": ["conflict", "mismatch"], "b": ["conflict", "mismatch"]}}
    setup["end_ps"] = lock + 370 * ms
    return replay_case(setup, root, outcome, "the follower holds over, unlocks and locks again")


def scenario_conflict(root, outcome):
    setup = lock_setup("bil-conflict-mismatch", 4, 8000 * FOLLOWER_CLOCK_PS + 3e5, 40, {
        "events": {"a": ["conflict", "mismatch"], "b": ["conflict", "mismatch"]},
        "no_events": {"a": ["lock", "unlock"], "b": ["lock", "unlock"]}})
    setup["roles"] = {"a": "leader", "b": "leader"}
    setup["follower"] = None
    setup["disturbances"] = [{"kind": "hop", "side": "b", "at_ps": 8e9, "hop": 8}]
    return replay_case(setup, root, outcome, "two leaders at different hops")


def scenario_hop_change(root, outcome):
    setup = lock_setup("bil-hop-change", 4, 4000 * 3 * FOLLOWER_CLOCK_PS + 5e6, 0, {})
    lock = probe_lock(setup, root)
    ms = 1e9
    setup["disturbances"] = [{"kind": "reset", "side": "b", "at_ps": 0.6 * ms, "length_ps": 0.2 * ms},
                             {"kind": "hop", "side": "a", "at_ps": lock + 10 * ms, "hop": 16},
                             {"kind": "hop", "side": "b", "at_ps": lock + 25 * ms, "hop": 16}]
    setup["expect"] = {"relock": True, "events": {"a": ["mismatch"], "b": ["mismatch", "unlock", "lock"]}}
    setup["end_ps"] = lock + 340 * ms
    return replay_case(setup, root, outcome, "hop 4 to 16 on the leader first, then on the follower")


# the checker must catch faults in a log that passes

def mutate(lines, kind):
    anchor = "sample" if kind == "extra discard" else kind.split()[0]
    indices = [index for index, line in enumerate(lines) if line.split()[2] == anchor
               and (len(kind.split()) == 1 or anchor == "sample" or line.split()[3] == kind.split()[1])]
    if not indices:
        return None
    index = indices[len(indices) // 2]
    parts = lines[index].split()
    out = list(lines)
    if kind == "fine":
        parts[3] = "-1" if parts[3] == "+1" else "+1"
    elif kind == "tx":
        parts[4] = parts[4][:20] + ("1" if parts[4][20] == "0" else "0") + parts[4][21:]
    elif kind == "coarse":
        parts[0] = str(int(parts[0]) + 40)
    elif kind == "peer":
        parts[6] = str((int(parts[6]) + 1) % 256)
    elif kind == "status":
        parts[5] = str(int(parts[5]) + 1)
    if kind in ("event lock", "event unlock", "bit"):
        del out[index]
    elif kind == "extra discard":
        out.insert(index + 1, "%s %s event discard" % (parts[0], parts[1]))
    else:
        out[index] = " ".join(parts)
    out.sort(key=lambda text: int(text.split()[0]))
    return out


def mutants(folders, root, outcome):
    caught = 0
    total = 0
    for kind, side in (("fine", "b"), ("event lock", "b"), ("tx", "a"), ("tx", "b"), ("coarse", "b"),
                       ("peer", "a"), ("status", "b"), ("extra discard", "a"), ("bit", "b"),
                       ("event unlock", "b")):
        total += 1
        changed = None
        for folder in folders:
            with open(os.path.join(folder, "%s.bil.log" % side)) as handle:
                lines = handle.read().splitlines()
            changed = mutate(lines, kind)
            if changed is not None:
                break
        if changed is None:
            outcome.check(False, "mutant %s on %s: nothing to change" % (kind, side))
            continue
        path = os.path.join(root, "mutant.bil.log")
        with open(path, "w") as handle:
            handle.write("\n".join(changed) + "\n")
        results = model.replay(path)
        first = results.failures[0][1] if results.failures else "no mismatch"
        print("  mutant %s on %s (%s): %s" % (kind, side, os.path.basename(folder), first[:160]))
        caught += not results.passed
        outcome.check(not results.passed, "mutant %s on side %s is caught" % (kind, side))
    outcome.figure("%d of %d log mutants caught" % (caught, total))

    # broken inputs
    path = os.path.join(root, "broken.bil.log")
    with open(path, "w") as handle:
        handle.write("")
    outcome.check(not model.replay(path).passed, "an empty log fails")
    with open(os.path.join(folders[0], "a.bil.log")) as handle:
        lines = handle.read().splitlines()
    with open(path, "w") as handle:
        handle.write("\n".join(lines[:50] + [lines[50] + " 7"] + lines[51:]) + "\n")
    outcome.check(not model.replay(path).passed, "a line with an extra field fails")
    only_outputs = [line for line in lines if line.split()[2] in model.OUTPUT_KINDS]
    with open(path, "w") as handle:
        handle.write("\n".join(only_outputs) + "\n")
    outcome.check(not model.replay(path).passed, "a log without inputs fails")

    pair_folder = os.path.join(root, "broken-pair")
    shutil.copytree(folders[0], pair_folder, dirs_exist_ok=True)
    with open(os.path.join(pair_folder, "test.json")) as handle:
        test = json.load(handle)
    test["expect"]["lock_within"] = 300
    with open(os.path.join(pair_folder, "test.json"), "w") as handle:
        json.dump(test, handle)
    outcome.check(check_bil.check_pair(pair_folder).failed, "an unknown expect key fails")
    del test["expect"]["lock_within"]
    test["expect"]["lock_within_ms"] = 1
    with open(os.path.join(pair_folder, "test.json"), "w") as handle:
        json.dump(test, handle)
    outcome.check(check_bil.check_pair(pair_folder).failed, "a lock time above lock_within_ms fails")
    test["expect"] = {"relock": True}
    with open(os.path.join(pair_folder, "test.json"), "w") as handle:
        json.dump(test, handle)
    outcome.check(check_bil.check_pair(pair_folder).failed, "relock without a loss of lock fails as undecided")
    test["expect"] = {}
    with open(os.path.join(pair_folder, "test.json"), "w") as handle:
        json.dump(test, handle)
    os.remove(os.path.join(pair_folder, "b.bil.log"))
    outcome.check(check_bil.check_pair(pair_folder).failed, "a missing log fails")
    shutil.rmtree(pair_folder)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--kp-shift", type=int)
    parser.add_argument("--ki-shift", type=int)
    args = parser.parse_args()
    if os.path.isdir(args.out):
        shutil.rmtree(args.out)
    os.makedirs(args.out)
    outcome = Outcome()
    coding(outcome)
    folders = []
    for hop in (4, 32):
        gains = loop_settings(hop)
        if args.kp_shift is not None:
            gains["kp_shift"] = args.kp_shift
        if args.ki_shift is not None:
            gains["ki_shift"] = args.ki_shift
        print("hop %d: %s" % (hop, " ".join("%s %d" % item for item in sorted(gains.items()))))
        chosen = sweep(hop, args.out, gains, outcome)
        for trial, label in zip(chosen, ("slowest", "widest")):
            folders.append(lock_case(hop, trial, label, args.out, gains, outcome))
    folders.append(scenario_disturbed(args.out, outcome))
    folders.append(scenario_leader_reset(args.out, outcome))
    folders.append(scenario_conflict(args.out, outcome))
    folders.append(scenario_hop_change(args.out, outcome))
    mutants(folders, args.out, outcome)
    for text in outcome.figures:
        print("FIGURE %s" % text)
    for group in ("model", "target"):
        failed = [text for kind, text in outcome.failures if kind == group]
        print("%s checks: %s" % (group, "all passed" if not failed else "%d failed" % len(failed)))
        for text in failed:
            print("  FAIL %s" % text)
    print("%s test-bil-model" % ("FAIL" if outcome.failures else "PASS"))
    sys.exit(1 if outcome.failures else 0)


if __name__ == "__main__":
    main()
