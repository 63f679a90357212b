#!/usr/bin/env python3
import bisect
import json
import math
import os
import re
import subprocess
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(__file__))
import wci_model as model  # noqa: E402
import wci_regs as regs  # noqa: E402
import wci_units as units  # noqa: E402

REPORT_LIMIT = 8
UNIT_OF_STAGE = {
    "commit": "wci_ctl", "timebase": "wci_ctl", "fft": "wci_fft", "env": "wci_env", "feat": "wci_feat",
    "tree": "wci_tree", "arb": "wci_arb", "sel": "wci_sel", "map": "wci_map", "stim": "wci_stim",
    "link": "wci_link", "frames": "wci_link", "accuracy": "wci_fft/wci_env", "latency": "frame path",
    "sleep": "wci_ctl", "activity": "all units", "testbench": "testbench", "resets": "wci_ctl",
    "telemetry": "wci_link", "implant": "forward link", "host": "wci_ctl or table owner", "aco": "wci_aco",
}


class Results:
    def __init__(self):
        self.failures = {}
        self.figures = []

    def fail(self, stage, message):
        entries = self.failures.setdefault(stage, [])
        entries.append(message)
        if len(entries) <= REPORT_LIMIT:
            owner = UNIT_OF_STAGE.get(stage, "wci_" + stage[7:] if stage.startswith("assert_") else stage)
            print("MISMATCH [%s, %s] %s" % (stage, owner, message))

    def expect(self, stage, condition, message):
        if not condition:
            self.fail(stage, message)
        return condition

    def figure(self, text):
        self.figures.append(text)
        print("FIGURE %s" % text)


def parse_monitor(path):
    events = []
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if len(parts) < 2:
                continue
            events.append((int(parts[0]), parts[1], parts[2:]))
    return events


def parse_apb(path):
    events = []
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if len(parts) < 7:
                continue
            events.append((int(parts[0]), parts[1], int(parts[2], 16), int(parts[3], 16), int(parts[4], 16),
                           int(parts[5]), int(parts[6])))
    return events


def parse_link(path):
    frames = {}
    answers = []
    dropped = {}
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if len(parts) < 3:
                continue
            cycle = int(parts[0])
            if parts[1] == "frame" and len(parts) >= 9:
                frames[cycle] = {"type": int(parts[2]), "restart": int(parts[3]), "seq": int(parts[4]),
                                 "hop": int(parts[5]), "telemetry": int(parts[6]), "count": int(parts[7]),
                                 "raw": parts[8], "records": []}
            elif parts[1] == "record" and cycle in frames and len(parts) >= 8:
                frames[cycle]["records"].append(tuple(int(x) for x in parts[2:7]))
            elif parts[1] == "answer":
                answers.append((cycle, [int(x) for x in parts[2:]]))
            elif parts[1] == "answer_end":
                answers.append((cycle, ["end"] + [int(x) for x in parts[2:]]))
            elif parts[1] == "cut":
                dropped[cycle] = int(parts[2])
    return frames, answers, dropped


def raw_bits(raw, count):
    bits = []
    for digit in raw:
        value = int(digit, 16)
        bits += [(value >> (3 - k)) & 1 for k in range(4)]
    return bits[:count]


def parse_trace_link(path):
    """Levels of link_active_o and link_data_o from the port trace, as (cycle, active, data) at every change."""
    changes = []
    active, data = 0, 0
    with open(path) as handle:
        for line in handle:
            if "link_" not in line:
                continue
            parts = line.split()
            for part in parts[1:]:
                if part.startswith("link_active="):
                    active = int(part[len("link_active="):])
                elif part.startswith("link_data="):
                    data = int(part[len("link_data="):])
            changes.append((int(parts[0]), active, data))
    return changes


# Back-telemetry timing of the testbench in picoseconds. The half period of 7.8125 ns is rounded to the
# 1 ps precision of the simulation. The implant starts an answer on the falling edge 40 ticks after the
# one at which it decoded the request, and raises the strobe in the middle of every bit.
CLOCK_HALF_PS = 7813
BT_BIT_PS = 1000370
ANSWER_DELAY_CYCLES = 40 * 32
ANSWER_BITS = 80

# A strobe that rises this few cycles after the release may or may not give a bit, because the
# specification asks for 100 ns of strobe low after reset.
BT_RELEASE_MARGIN = 7


def clock_edge_after(time_ps):
    """Number of the first rising edge after time_ps. Edge j ends cycle j - 1 and starts cycle j."""
    return (time_ps + CLOCK_HALF_PS) // (2 * CLOCK_HALF_PS) + 1


def answer_bits(answer_id, electrode, impedance, compliance, flipped):
    body = model.to_bits(answer_id, 2) + [0] + model.to_bits(electrode, 5) + model.to_bits(impedance, 16)
    body += model.to_bits(compliance, 32)
    bits = model.to_bits(0xE2, 8) + body + model.to_bits(model.crc16_ccitt(body), 16)
    if flipped:
        # the implant flips bit 20 of the body
        bits[28] ^= 1
    return bits


def receive_answers(answers, resets):
    """Back-telemetry frames as wci_link receives them from the answers of the implant.

    Every strobe edge is placed on the picosecond timeline of the testbench, and its bit reaches the
    receiver in the cycle that starts at the third rising edge after it. A reset asserted in cycle low
    (the first cycle logged with reset) keeps the bits of cycles up to low - 2 and clears the receiver.
    After the release in cycle high a bit needs its strobe to rise after edge high + 1, because the
    synchronizer resets to high. Returns the received frames, the number of answers cut by a reset, and
    notes on what the model cannot decide."""
    bits = []
    notes = []
    cut = 0
    start = None
    for cycle, fields in answers:
        if fields[0] != "end":
            start = (cycle, fields)
            continue
        if start is None or start[1][:4] != fields[1:5]:
            notes.append("answer ending at %d has no matching start" % cycle)
            start = None
            continue
        begin = 2 * CLOCK_HALF_PS * (start[0] + ANSWER_DELAY_CYCLES)
        finish = begin + ANSWER_BITS * BT_BIT_PS
        if (finish + CLOCK_HALF_PS) // (2 * CLOCK_HALF_PS) != cycle:
            notes.append("answer started at %d ends at %d, the timing model gives %d" % (
                start[0], cycle, (finish + CLOCK_HALF_PS) // (2 * CLOCK_HALF_PS)))
        answer_id, electrode, impedance, flipped, compliance = fields[1:6]
        for index, bit in enumerate(answer_bits(answer_id, electrode, impedance, compliance, flipped)):
            rise = begin + BT_BIT_PS // 2 + index * BT_BIT_PS
            if (rise + CLOCK_HALF_PS) % (2 * CLOCK_HALF_PS) == 0:
                notes.append("strobe edge at %d ps meets a clock edge" % rise)
            bits.append((clock_edge_after(rise) + 2, clock_edge_after(rise), bit))
        first, last = bits[-ANSWER_BITS][0], bits[-1][0]
        cut += any(first < low - 1 <= last for low, _ in resets)
        start = None
    bits.sort()

    kept, maybe = [], []
    for cycle, edge, bit in bits:
        window = next(((low, high) for low, high in resets
                       if cycle >= low - 1 and edge < high + 2 + BT_RELEASE_MARGIN), None)
        if window is None:
            kept.append((cycle, bit))
        elif edge >= window[1] + 2:
            maybe.append((cycle, bit))

    def run(stream):
        frames = []
        stream = sorted(stream)
        lows = sorted(low for low, _ in resets)
        shift, body = 0, None
        for cycle, bit in stream:
            while lows and cycle >= lows[0] - 1:
                lows.pop(0)
                shift, body = 0, None
            if body is None:
                shift = (shift << 1 | bit) & 0xFF
                if shift == 0xE2:
                    body = []
                continue
            body.append(bit)
            if len(body) == 72:
                crc_error = int(model.crc16_ccitt(body[:56]) != model.from_bits(body[56:]))
                frames.append((cycle, (model.from_bits(body[0:2]), model.from_bits(body[3:8]),
                                       model.from_bits(body[8:24]), crc_error, model.from_bits(body[24:56]))))
                shift, body = 0, None
        return frames

    frames = run(kept + maybe)
    if maybe and run(kept) != frames:
        notes.append("bits right after a release at %s change the received frames" % [c for c, _ in maybe])
    return frames, cut, notes


class LinkTelemetry(units.Telemetry):
    """Telemetry model with the requests that meet a slot or a commit.

    A time-out is known to the cycle, so a request that it makes pending again, or one that starts after
    it, is placed exactly against the slot. Requests placed by a host command, a judged answer or a
    commit of telemetry_enable keep the margin of 16 cycles of the base model."""

    def __init__(self, electrodes):
        super().__init__(electrodes)
        self.idle_exact = False
        self.meetings = {"slot_retry": 0, "slot_failure_host": 0, "commit_timeout": 0}

    def start(self, cfg):
        host_late = self.host is not None and self.host_since + 16 > self.idle_since
        host_waited = self.host is not None and not host_late
        super().start(cfg)
        request = self.active
        if request is not None:
            request["exact"] = self.idle_exact and not host_late
            request["host_waited"] = host_waited
            if request["exact"]:
                # started in the cycle after the last request finished, pending from the next
                request["since"] = self.idle_since + 1

    def finish(self, cycle):
        super().finish(cycle)
        self.idle_exact = False

    def attempt_failed(self, cycle, cfg, exact=False):
        super().attempt_failed(cycle, cfg)
        if self.active is not None:
            self.active["exact"] = exact
        else:
            self.idle_exact = exact

    def timed_out(self, request, cfg):
        if request.get("commit") == request["deadline"]:
            self.meetings["commit_timeout"] += 1
        self.attempt_failed(request["deadline"], cfg, exact=True)

    def commit(self, cycle, cfg):
        """The unit compares the new timeout_ticks from the commit cycle on. A value at or below the
        count reached ends the attempt in the commit cycle, unless an answer completes in it."""
        request = self.active
        if request is None or not request["waiting"]:
            return
        deadline = self.deadline(request, cfg)
        if deadline <= cycle:
            deadline = cycle
            request["commit"] = cycle
        request["deadline"] = deadline

    def check_slot(self, slot, request):
        if request.get("exact"):
            # an attempt or a request that ended in the slot cycle leaves this frame without a request
            if request["retries"] and request["since"] == slot + 1:
                self.meetings["slot_retry"] += 1
            elif not request["robin"] and request["host_waited"] and request["since"] == slot + 2:
                self.meetings["slot_failure_host"] += 1
        else:
            super().check_slot(slot, request)


class Config:
    """Shadow and committed registers and the double-buffered tables, replayed from the APB log."""

    def __init__(self, build, blocks):
        self.build = build
        self.blocks = blocks
        self.tree_ram = [[[None] * build.tree_nodes for _ in range(2)] for _ in range(build.tree_count)]
        self.reset()

    def reset(self):
        self.shadow = {name: block.reset for name, block in self.blocks.items()}
        self.committed = dict(self.shadow)
        self.commit_pending = False
        self.swap_pending = False
        self.active_image = 0
        e = self.build.electrode_count
        self.band_pending = [None] * 65
        self.band_active = [None] * 65
        self.map_pending = {"curves": [[0] * 17 for _ in range(8)], "t": [0] * 32, "c": [0] * 32,
                            "electrode": [0] * 32}
        self.map_active = json.loads(json.dumps(self.map_pending))
        self.limit_pending = [0] * e
        self.limit_active = [0] * e
        self.zc_pending = [0] * 32
        self.zc_active = [0] * 32

    def field(self, block, name, committed=True):
        source = self.committed if committed else self.shadow
        return self.blocks[block].get(source[block], name)

    def cfg(self, block):
        reg = self.blocks[block]
        return {name: reg.get(self.committed[block], name) for name, _ in reg.fields}

    def write(self, addr, data):
        """Returns a command name for live registers with side effects."""
        if 0x100 <= addr < 0x100 + 0x20 * 12:
            index = (addr - 0x100) // 0x20
            word = ((addr - 0x100) % 0x20) // 4
            name = regs.BLOCKS[index]
            reg = self.blocks[name]
            if word < reg.words:
                mask = 0xFFFFFFFF << (32 * word)
                self.shadow[name] = (self.shadow[name] & ~mask) | (data << (32 * word))
            return None
        region = addr >> 12
        word = (addr >> 2) & (0xFFF if region >= 0x8 else 0x3FF)
        if region == 0x2 and word < 32 and word % 8 < 5:
            self.zc_pending[word] = model.signed(data, 18)
        elif region == 0x1 and word < 65:
            self.band_pending[word] = (data >> 16 & 0x1F, data & 0x1FF, data >> 31 & 1)
        elif region == 0x3:
            if word < 0x100 and word % 32 <= 16 and word // 32 < self.build.strategy_count:
                self.map_pending["curves"][word // 32][word % 32] = data & 0xFFFF
            elif 0x100 <= word < 0x100 + self.build.electrode_count:
                self.map_pending["t"][word - 0x100] = data & 0xFF
                self.map_pending["c"][word - 0x100] = data >> 8 & 0xFF
            elif 0x140 <= word < 0x140 + self.build.channel_count:
                self.map_pending["electrode"][word - 0x140] = data & 0x1F
        elif region == 0x4 and word < self.build.electrode_count:
            self.limit_pending[word] = data & 0xFFFF
        elif 0x8 <= region <= 0xB:
            tree = (word >> 9) & 7
            image = (word >> 8) & 1
            node = word & 0xFF
            if tree < self.build.tree_count and node < self.build.tree_nodes and image != self.active_image:
                self.tree_ram[tree][image][node] = store_node(data, self.build)
        elif addr == regs.ADDR["CTRL"]:
            if data & regs.CTRL_COMMIT:
                self.commit_pending = True
            if data & regs.CTRL_SWAP:
                self.swap_pending = True
            if data & regs.CTRL_TELEMETRY:
                return "telemetry %d" % ((data >> 8) & 0x1F)
        elif addr == regs.ADDR["CLEAR"]:
            return "clear %d" % data
        return None

    def commit(self):
        self.committed = dict(self.shadow)
        hop = self.blocks["ctl"].get(self.committed["ctl"], "hop")
        self.committed["ctl"] = self.blocks["ctl"].set(self.committed["ctl"], "hop", min(max(hop, 4), 32))
        self.band_active = list(self.band_pending)
        self.map_active = json.loads(json.dumps(self.map_pending))
        self.limit_active = list(self.limit_pending)
        self.zc_active = list(self.zc_pending)
        self.commit_pending = False

    def image(self, tree):
        return self.tree_ram[tree][self.active_image]


def store_node(word, build):
    if (word >> 30) & 1:
        stored = (1 << 30) | (word & (0xF << 24)) | (word & ((1 << (3 * build.strategy_count)) - 1))
    else:
        left_mask = 0xFF if build.tree_nodes == 256 else 0x3F
        stored = word & ((0x1F << 24) | (0xFFF << 12) | left_mask)
    return model.with_parity(stored)


class Checker:
    def __init__(self, test, build_name, folder, results):
        self.test = test
        self.folder = folder
        self.results = results
        self.build = model.Build(build_name)
        self.blocks = regs.blocks(build_name)
        self.setup = json.load(open(os.path.join(folder, "setup.json")))
        self.events = parse_monitor(os.path.join(folder, "monitor.log"))
        self.apb = parse_apb(os.path.join(folder, "apb.log"))
        self.frames, self.answers, self.dropped = self.read_link()
        self.config = Config(self.build, self.blocks)
        self.stats = {}
        self.end_cycle = max((c for c, tag, _ in self.events if tag == "END"), default=0)

    def count(self, name, amount=1):
        self.stats[name] = self.stats.get(name, 0) + amount

    # the nominal timebase, which a steered processor replaces with its own
    def read_link(self):
        return parse_link(os.path.join(self.folder, "link.log"))

    def boundary_after(self, cycle, hop):
        return cycle + 4000 * hop

    def slot_after(self, boundary):
        return boundary + 2400

    def record_bit(self, slot):
        """Cycle in which the first bit of the first record of the frame sent at a slot goes out."""
        return slot + 1 + 32 * 31

    def ticks_before(self, cycle):
        """Link ticks from the reset release up to the cycle, which the hold-off counts."""
        return (cycle - self.release) // 32 if self.release is not None else 0

    def coarse_at(self, slot):
        """Coarse step in samples that the slot ends."""
        return 0

    # main replay
    def run(self):
        merged = []
        for cycle, tag, fields in self.events:
            if tag == "READ":
                # a register read returns the contents of its decode cycle, two cycles before the log
                merged.append((cycle - 2, 3, tag, fields + [cycle]))
            else:
                merged.append((cycle, 0, tag, fields))
        for cycle, kind, addr, data, strobe, error, _ in self.apb:
            if kind == "w" and not error:
                # a table write reaches the pending copy at the edge that ends its ack, two cycles before the log
                table = 0x1000 <= addr < 0x6000
                merged.append((cycle - 2 if table else cycle, 1, "APBW", (addr, data, strobe)))
                # every interrupt, enable and clear bit lies in byte 0
                if addr in (regs.ADDR["IRQ_STATUS"], regs.ADDR["IRQ_ENABLE"]) and strobe & 1:
                    merged.append((cycle, 1, "TELREG", (addr, data & 0xFF)))
                elif addr == regs.ADDR["CLEAR"] and strobe & 1:
                    # the clear command acts in the unit one cycle after the register write
                    merged.append((cycle + 1, 1, "TELREG", (addr, data & 0xFF)))
        self.lockout_clears = [a[0] for a in self.apb if a[1] == "w" and not a[5] and a[2] == regs.ADDR["CLEAR"]
                               and a[4] & 1 and a[3] & regs.CLEAR_LOCKOUT]
        if {"telemetry", "telemetry_model"} & set(self.setup["checks"]):
            for cycle, frame in self.frames.items():
                merged.append((cycle, 2, "LINKFRAME", frame))
        self.reset_windows = []
        for cycle, tag, fields in self.events:
            if tag == "RST" and fields[0] == "0":
                self.reset_windows.append([cycle, None])
            elif tag == "RST" and self.reset_windows and self.reset_windows[-1][1] is None:
                self.reset_windows[-1][1] = cycle
        self.reset_windows = [(low, high) for low, high in self.reset_windows if high is not None]
        self.reset_lows = {low for low, _ in self.reset_windows}
        self.link_trace = None
        self.cut_frames = {}
        self.receiver_notes = []
        self.exact_answers = "telemetry_model" in self.setup["checks"]
        if self.exact_answers:
            received, cut, self.receiver_notes = receive_answers(self.answers, self.reset_windows)
            self.count("answers_cut_by_reset", cut)
            for cycle, fields in received:
                merged.append((cycle, 2, "BTANSWER", list(fields)))
        elif "telemetry" in self.setup["checks"]:
            # the last strobe edge comes half a bit period before the task returns, plus the synchronizer
            for cycle, fields in self.answers:
                if fields[0] == "end":
                    merged.append((cycle - 29, 2, "BTANSWER", fields[1:]))
        merged.sort(key=lambda item: (item[0], item[1]))
        self.linkreq = {}
        for cycle, tag, fields in self.events:
            if tag == "LINKREQ":
                self.linkreq[cycle] = [int(x) for x in fields]
        self.reset_models(None)
        self.release = None
        self.pdm_history = []
        for cycle, _, tag, fields in merged:
            handler = getattr(self, "on_" + tag, None)
            if handler is not None:
                handler(cycle, fields)
        self.finish()

    def reset_models(self, cycle):
        b = self.build
        # events, interrupt and fault histories before a reset are kept for the comparison
        if hasattr(self, "telemetry"):
            self.telemetry.expire(cycle, self.config.cfg("link"))
            self.telemetry_segments.append(self.telemetry)
        else:
            self.telemetry_segments = []
        self.config.reset()
        self.floor = units.NoiseFloor(b.channel_count + 1)
        self.features = units.Features(b.channel_count)
        self.arb = units.Arbiter(b.strategy_count)
        # violations of the scheduler model before a reset still count against the events
        self.violations_before_reset = getattr(self, "violations_before_reset", 0)
        if hasattr(self, "stim"):
            # records still queued at the reset never reach the checker
            self.violations_before_reset += self.stim.violations - self.stim.pending_violations
        self.stim = units.Scheduler(b.channel_count, b.spacing_min)
        self.stim.rebuild(self.config.limit_active, self.config.field("stim", "width"))
        self.zc = units.ZeroCrossing()
        self.image_error = False
        self.asleep = True
        self.frame_id = 255
        self.frame = None
        self.late = None
        self.forgets = getattr(self, "forgets", [])
        self.ready_rises = getattr(self, "ready_rises", [])
        self.history = []
        self.history_count = 0
        self.sequence = 0
        self.restart = True
        self.keepalive_count = 0
        self.fault = 0
        self.expect_pulses = []
        self.expect_link = {}
        self.sel_expect = []
        self.map_expect = []
        self.plane_vector = []
        self.vote_expect = None
        self.strategy_expect = None
        self.next_boundary = None
        self.telemetry_requests = []
        self.telemetry = LinkTelemetry(b.electrode_count)
        # records still queued at the reset never reach the link, and a handoff before the next take must
        # not land in the frame taken before the reset
        self.pulse_expect = []
        self.take_records = None
        self.tree_history = getattr(self, "tree_history", [])
        self.sel_history = getattr(self, "sel_history", [])
        self.link_history = getattr(self, "link_history", [])
        self.stim_frames = getattr(self, "stim_frames", [])
        self.map_history = getattr(self, "map_history", {})

    # events
    def on_RST(self, cycle, fields):
        if fields[0] == "0":
            # reset falls in the cycle before, so a time-out of that cycle never takes effect and the
            # request is lost
            self.telemetry.expire(cycle - 1, self.config.cfg("link"))
            if self.telemetry.active is not None and self.telemetry.active["waiting"]:
                self.count("answers_awaited_at_reset")
            self.telemetry.active = None
            self.telemetry.cut(cycle)
        if fields[0] == "1":
            self.reset_models(cycle)
            self.pdm_history.append((cycle, self.config.committed["pdm"]))
            self.release = cycle
            self.next_boundary = cycle + 7 * 4000 + 512
            self.count("resets")

    def on_APBW(self, cycle, fields):
        addr, data, strobe = fields
        if strobe != 0xF:
            if addr >= 0x1000:
                return
            full = 0
            for byte in range(4):
                if strobe >> byte & 1:
                    full |= data & (0xFF << (8 * byte))
            data = full
        command = self.config.write(addr, data)
        if command is None:
            return
        name, value = command.split()
        value = int(value)
        if name == "clear":
            if value & regs.CLEAR_LOCKOUT:
                self.stim.clear_lockout()
            if value & regs.CLEAR_IMAGE_ERROR:
                self.image_error = False
        elif name == "telemetry":
            self.telemetry_requests.append((cycle, value))
            self.telemetry_catch_up(cycle)
            self.telemetry.host = value
            self.telemetry.host_since = cycle + 1

    def telemetry_catch_up(self, cycle):
        """A request starts as soon as none is active, under the link registers of that time."""
        link = self.config.cfg("link")
        self.telemetry.expire(cycle, link)
        if self.telemetry.active is None and self.telemetry.idle_since <= cycle:
            self.telemetry.start(link)

    def on_ASLEEP(self, cycle, fields):
        self.asleep = fields[0] == "1"

    def on_TICK(self, cycle, fields):
        kind = fields[0]
        if kind == "boundary":
            frame_start, commit, hop, frame_id, asleep = [int(x) for x in fields[1:6]]
            self.on_boundary(cycle, frame_start, commit, hop, frame_id, asleep)
        elif kind == "slot":
            slot_frame, hop, frame_id = [int(x) for x in fields[1:4]]
            self.on_slot(cycle, slot_frame, hop, frame_id)
        elif kind == "wake":
            self.zc.wake()
            self.history_count = 0
            self.count("wakes")

    def on_boundary(self, cycle, frame_start, commit, hop, frame_id, asleep):
        r = self.results
        if self.release is not None and self.next_boundary is not None:
            r.expect("timebase", cycle == self.next_boundary,
                     "boundary at %d, expected %d" % (cycle, self.next_boundary))
        r.expect("commit", bool(commit) == self.config.commit_pending,
                 "commit flag %d at boundary %d, model pending %d" % (commit, cycle, self.config.commit_pending))
        if self.config.commit_pending:
            enabled = self.config.field("link", "telemetry_enable")
            self.telemetry_catch_up(cycle)
            self.config.commit()
            self.pdm_history.append((cycle, self.config.committed["pdm"]))
            self.telemetry.commit(cycle, self.config.cfg("link"))
            if self.config.field("link", "telemetry_enable") and not enabled:
                self.telemetry.idle_since = max(self.telemetry.idle_since, cycle + 1)
                self.telemetry.idle_exact = False
            self.stim.rebuild(self.config.limit_active, self.config.field("stim", "width"))
        model_hop = self.config.field("ctl", "hop")
        r.expect("commit", hop == model_hop, "tick hop %d at %d, model %d" % (hop, cycle, model_hop))
        self.next_boundary = self.boundary_after(cycle, hop)
        crossings = self.zc.boundary(commit)
        if self.config.swap_pending and (self.frame is None or self.frame.get("voted", True)):
            self.config.active_image ^= 1
            self.config.swap_pending = False
            self.count("swaps")
        r.expect("timebase", bool(frame_start) == (not asleep), "frame_start %d with asleep %d" % (frame_start, asleep))
        # only a test that delays a frame past the next boundary keeps it open for its later records
        self.late = None
        if "late_begin" in self.setup["checks"] and self.frame is not None and not self.frame["voted"]:
            self.late = self.frame
        self.frame = None
        if frame_start:
            self.frame_id = (self.frame_id + 1) % 256
            r.expect("timebase", frame_id == self.frame_id, "frame id %d, model %d" % (frame_id, self.frame_id))
            self.arb.frame_start(self.cfg_arb())
            self.strategy_expect = self.arb.state()
            self.start_frame(cycle, hop)
            self.frame["zc"] = crossings
            self.count("frames")

    def cfg_arb(self):
        return self.config.cfg("arb")

    def start_frame(self, cycle, hop):
        window = self.history[-128:]
        valid = min(self.history_count, 128)
        samples = [0] * (128 - len(window)) + window
        samples = [0 if n < 128 - valid else samples[n] for n in range(128)]
        if units.fft_fixed(samples, self.config.field("fft", "scale"))[2]:
            self.telemetry.unit_event(cycle + units.OVERFLOW_EVENT_CYCLE, "overflow")
        self.frame = {"cycle": cycle, "hop": hop, "samples": samples, "bins": [], "chan": [], "planes": [],
                      "voted": False, "id": self.frame_id}

    def on_SAMPLE(self, cycle, fields):
        zc_enable = self.config.field("sel", "zc_enable")
        if not self.asleep and zc_enable:
            self.zc.sample(int(fields[0]), self.config.zc_active, zc_enable)
        if not self.asleep:
            self.history.append(int(fields[0]))
            if len(self.history) > 256:
                self.history = self.history[-128:]
            self.history_count = min(self.history_count + 1, 128)

    def on_STRATEGY(self, cycle, fields):
        seen = tuple(int(x) for x in fields)
        if self.strategy_expect is not None:
            self.results.expect("arb", seen == self.strategy_expect,
                                "strategy after frame start at %d is %s, model %s" % (cycle, seen, self.strategy_expect))
            self.count("strategy_checked")
        self.current_strategy = seen

    def stage_frame(self, done):
        """The frame that a record of a stage belongs to: the late frame until that stage of it is done."""
        if self.late is not None and done not in self.late:
            return self.late
        return self.frame

    def on_BIN(self, cycle, fields):
        frame = self.stage_frame("shift")
        if frame is None:
            self.results.fail("fft", "bin outside a frame at %d" % cycle)
            return
        frame["bins"].append(tuple(int(x) for x in fields))
        if fields[4] == "1":
            self.check_fft(frame)

    def check_fft(self, frame):
        r = self.results
        bins = frame["bins"]
        scale = self.config.field("fft", "scale")
        expected, shift, _ = units.fft_fixed(frame["samples"], scale)
        r.expect("fft", len(bins) == 65 and [b[0] for b in bins] == list(range(65)),
                 "frame at %d has %d bins" % (frame["cycle"], len(bins)))
        mismatches = 0
        for index, re, im, bin_shift, _ in bins:
            if index < 65 and ((re, im) != expected[index] or bin_shift != shift):
                mismatches += 1
                if mismatches <= 2:
                    r.fail("fft", "frame at %d bin %d = (%d, %d) shift %d, model (%d, %d) shift %d" % (
                        frame["cycle"], index, re, im, bin_shift, expected[index][0], expected[index][1], shift))
        exact = units.fft_float(frame["samples"]) / (2 ** shift)
        error = max(abs(complex(re, im) - exact[index]) for index, re, im, _, _ in bins if index < 65)
        self.stats["fft_error_max"] = max(self.stats.get("fft_error_max", 0.0), error)
        self.count("fft_frames")
        frame["shift"] = bins[0][3] if bins else shift
        frame["exact"] = exact * (2 ** shift)

    def on_CHAN(self, cycle, fields):
        channel, broadband, last, level, snr, gained = [int(x) for x in fields]
        frame = self.stage_frame("selected")
        if frame is None:
            self.results.fail("env", "channel record outside a frame at %d" % cycle)
            return
        frame["chan"].append((cycle, channel, broadband, last, level, snr, gained))
        mask = self.channel_mask()
        frame.setdefault("mask", []).append(mask)
        if last:
            self.check_env(frame)
            self.compute_features(frame)
            self.compute_selection(frame)

    def channel_mask(self):
        mask = 0
        electrode_mask = self.config.field("map", "electrode_mask")
        for c in range(self.build.channel_count):
            e = self.config.map_active["electrode"][c]
            if e >= self.build.electrode_count or (self.fault >> e) & 1 or (electrode_mask >> e) & 1:
                mask |= 1 << c
        return mask

    def check_env(self, frame):
        r = self.results
        b = self.build
        records = frame["chan"]
        expected_channels = list(range(b.channel_count)) + [b.channel_count]
        r.expect("env", [rec[1] for rec in records] == expected_channels,
                 "frame at %d has channels %s" % (frame["cycle"], [rec[1] for rec in records]))
        env = self.config.cfg("env")
        table = [None if entry is None else entry for entry in self.config.band_active]
        bins = [(i, re, im) for i, re, im, _, _ in frame["bins"]]
        sums, broadband = units.band_sums(bins, table, b.channel_count, env["broadband_low"], env["broadband_high"])
        shift = frame.get("shift", 0)
        strategy = getattr(self, "current_strategy", (0, 0, 0, 256))
        depth = (env["nr_depth"] >> (2 * (strategy[0] % b.strategy_count))) & 3
        for cycle, channel, bb, last, level, snr, gained in records:
            if channel > b.channel_count:
                continue
            total = broadband if bb else sums[channel]
            model_level = units.level_of(total, shift)
            if frame["bins"]:
                r.expect("env", level == model_level, "frame at %d channel %d level %d, model %d" % (
                    frame["cycle"], channel, level, model_level))
            model_snr, model_gained = self.floor.update(channel, level, env["floor_rise_shift"],
                                                        env["floor_fall_shift"], depth)
            r.expect("env", (snr, gained) == (model_snr, model_gained),
                     "frame at %d channel %d snr/gained %d/%d, model %d/%d" % (
                         frame["cycle"], channel, snr, gained, model_snr, model_gained))
            r.expect("env", bb == (channel == b.channel_count) and last == bb,
                     "broadband or last flag wrong on channel %d" % channel)
            if "exact" in frame and frame["bins"]:
                self.accuracy_point(frame, channel, bb, level, table, env)
        self.count("env_frames")

    def accuracy_point(self, frame, channel, broadband, level, table, env):
        power = np.abs(frame["exact"]) ** 2
        if broadband:
            total = 256 * sum(power[i] for i in range(65) if env["broadband_low"] <= i <= env["broadband_high"])
        else:
            total = 0.0
            top = -1
            for index in range(65):
                entry = table[index]
                if entry is None or not entry[2] or entry[0] >= self.build.channel_count:
                    continue
                top = max(top, entry[0])
                weight = min(entry[1], 256)
                if top == channel:
                    total += weight * power[index]
                elif top + 1 == channel:
                    total += (256 - weight) * power[index]
        if total <= 0:
            return
        exact_level = 64 * math.log2(total) - 512
        if exact_level >= 1796 - 0.5:
            error_db = (level - exact_level) / 64 * 10 * math.log10(2)
            self.stats.setdefault("accuracy", []).append((exact_level, error_db, channel))

    def compute_features(self, frame):
        feat = self.config.cfg("feat")
        b = self.build
        levels = [0] * 22
        snrs = [0] * 22
        broadband = 0
        for _, channel, bb, _, level, snr, _ in frame["chan"]:
            if bb:
                broadband = level
            elif channel < b.channel_count:
                levels[channel] = level
                snrs[channel] = snr
        frame["features"] = self.features.frame(levels, snrs, broadband, feat["smooth_shift"],
                                                feat["modulation_shift"], feat["percentile_shift"])

    def on_PLANE(self, cycle, fields):
        plane, last, bits = int(fields[0]), int(fields[1]), int(fields[2], 16)
        frame = self.stage_frame("vector")
        if frame is None:
            self.results.fail("feat", "plane outside a frame at %d" % cycle)
            return
        frame["planes"].append((plane, bits))
        if last:
            self.check_planes(frame)

    def check_planes(self, frame):
        r = self.results
        planes = frame["planes"]
        r.expect("feat", [p for p, _ in planes] == list(range(11, -1, -1)),
                 "frame at %d plane order %s" % (frame["cycle"], [p for p, _ in planes]))
        vector = [0] * 32
        for _, bits in planes:
            for i in range(32):
                vector[i] = (vector[i] << 1) | ((bits >> i) & 1)
        vector = [v & 0xFFF for v in vector]
        frame["vector"] = vector
        if "features" in frame:
            expected = [f & 0xFFF for f in frame["features"]]
            for i in range(32):
                if vector[i] != expected[i]:
                    r.fail("feat", "frame at %d feature %d = %d, model %d" % (
                        frame["cycle"], i, model.signed(vector[i], 12), model.signed(expected[i], 12)))
            self.count("feat_frames")
        tree_cfg = self.config.cfg("tree")
        images = [self.config.image(t) for t in range(self.build.tree_count)]
        enabled = tree_cfg["tree_enable"]
        frame["vote_model"] = self.partial_vote(images, vector, enabled)
        if frame["vote_model"] is not None:
            frame["compare_cycles"] = self.path_cycles(images, vector, enabled)
            frame["all_equal"] = self.all_equal
            self.tree_history.append((frame["cycle"], frame["compare_cycles"], self.all_equal))

    def path_cycles(self, images, vector, enabled):
        worst = 0
        self.all_equal = True
        for tree in range(self.build.tree_count):
            if not (enabled >> tree) & 1:
                continue
            filled = [w if w is not None else model.with_parity(1 << 30) for w in images[tree]]
            _, path, _ = model.traverse(filled, vector, self.build.tree_nodes)
            cycles = 2
            for node in path:
                word = filled[node]
                if not (word >> 30) & 1:
                    feature = vector[(word >> 24) & 0x1F]
                    compare = model.compare_cycles(feature, (word >> 12) & 0xFFF)
                    self.all_equal &= compare == 12 and feature == (word >> 12) & 0xFFF
                    cycles += 2 + compare
            worst = max(worst, cycles)
        return worst

    def partial_vote(self, images, vector, enabled):
        # an image with unwritten nodes is only usable when the path never reaches them
        try:
            for tree in range(self.build.tree_count):
                if (enabled >> tree) & 1:
                    node = 0
                    for _ in range(16):
                        word = images[tree][node]
                        if word is None:
                            return None
                        if (word >> 30) & 1 or bin(word).count("1") & 1:
                            break
                        feature = model.signed(vector[(word >> 24) & 0x1F], 12)
                        left = word & 0xFF
                        node = (left if feature <= model.signed(word >> 12, 12) else left + 1) % self.build.tree_nodes
            filled = [[w if w is not None else model.with_parity(1 << 30) for w in image] for image in images]
            return model.tree_vote(filled, vector, self.build, enabled)
        except TypeError:
            return None

    def on_VOTE(self, cycle, fields):
        error, winner, bucket = int(fields[0]), int(fields[1]), int(fields[2])
        sums_word = int(fields[3], 16)
        sums = [(sums_word >> (6 * s)) & 0x3F for s in range(self.build.strategy_count)]
        vote = {"error": error, "winner": winner, "bucket": bucket, "sums": sums}
        frame = self.late if self.late is not None else self.frame
        if frame is None:
            self.results.fail("tree", "vote outside a frame at %d" % cycle)
            return
        expected = frame.get("vote_model")
        if expected is not None:
            seen = (error, winner, bucket, sums)
            want = (int(expected["error"]), expected["winner"], expected["bucket"], expected["sums"])
            self.results.expect("tree", seen == want, "frame at %d vote %s, model %s" % (frame["cycle"], seen, want))
            self.count("tree_frames")
        else:
            self.count("tree_unknown_images")
        if error:
            self.image_error = True
        if expected["error"] if expected is not None else error:
            self.telemetry.unit_event(cycle, "image_error")
        self.arb.vote(vote, self.cfg_arb(), self.image_error)
        frame["voted"] = True
        frame["vote_cycle"] = cycle
        if frame is self.late:
            self.late = None

    def compute_selection(self, frame):
        sel = self.config.cfg("sel")
        strategy = getattr(self, "current_strategy", (0, 0, 0, 256))
        candidates = []
        for (cycle, channel, bb, last, level, snr, gained), mask in zip(frame["chan"], frame["mask"]):
            if bb or (mask >> channel) & 1:
                continue
            candidates.append((channel, gained))
        count = (sel["select_count"] >> (4 * (strategy[0] % 8))) & 0xF
        chosen = units.select(candidates, count, sel["all_channel"])
        gained_of = dict(candidates)
        expected = []
        crossings = frame.get("zc", [(0, 0)] * 4)
        for index, channel in enumerate(chosen):
            zc_valid, zc_offset = crossings[channel] if channel < 4 else (0, 0)
            expected.append((int(index == len(chosen) - 1), 1, channel, gained_of[channel], zc_valid, zc_offset))
            if zc_valid:
                self.count("zc_records")
                self.count("zc_channel%d" % channel)
        if not expected:
            expected.append((1, 0, 0, 0, 0, 0))
        self.sel_expect += expected
        frame["selected"] = chosen
        self.sel_history.append((frame["cycle"], chosen))

    def on_SEL(self, cycle, fields):
        seen = tuple(int(x) for x in fields)
        if not self.sel_expect:
            self.results.fail("sel", "unexpected record %s at %d" % (seen, cycle))
        else:
            want = self.sel_expect.pop(0)
            self.results.expect("sel", seen == want, "record at %d is %s, model %s" % (cycle, seen, want))
            self.count("sel_records")
        last, present, channel, level, zc_valid, zc_offset = [int(x) for x in fields]
        strategy = getattr(self, "current_strategy", (0, 0, 0, 256))
        if present:
            result = units.map_code((channel, level), self.config.cfg("map"), self.config.map_active, strategy,
                                    self.build.electrode_count, self.build.strategy_count)
            if result[0]:
                self.map_expect.append((last, 1, channel, result[1], result[2], zc_valid, zc_offset))
            else:
                self.map_expect.append((last, 0, channel, 0, 0, 0, 0))
        else:
            self.map_expect.append((last, 0, channel, 0, 0, 0, 0))

    def on_MAP(self, cycle, fields):
        seen = tuple(int(x) for x in fields)
        if not self.map_expect:
            self.results.fail("map", "unexpected record %s at %d" % (seen, cycle))
        else:
            want = self.map_expect.pop(0)
            self.results.expect("map", seen == want, "record at %d is %s, model %s" % (cycle, seen, want))
            self.count("map_records")
        held = self.stim.dropped_id
        begins = not self.stim.collecting
        was_ready = self.stim.ready
        self.stim.map_record(seen, self.frame_id)
        if held is not None and begins and self.frame_id != held:
            self.forgets.append((cycle, "other_id", held))
        elif held is not None and self.stim.dropped_id is None:
            self.forgets.append((cycle, "discard", held))
        # the record with last = 1 transfers at the edge that ends its cycle
        if self.stim.ready and not was_ready:
            self.ready_rises.append((cycle + 1, self.stim.ready_id))
        if seen[1]:
            self.map_history.setdefault(self.frame_id_cycle(), set()).add(seen[2])
        else:
            self.map_history.setdefault(self.frame_id_cycle(), set())

    def frame_id_cycle(self):
        return self.frame["cycle"] if self.frame is not None else -1

    def on_slot(self, cycle, slot_frame, hop, frame_id):
        r = self.results
        window = 125 * hop
        if cycle + 1 in self.reset_lows:
            # reset falls in the slot cycle, so the decision never takes effect
            self.count("slots_cut_by_reset")
            return
        request = self.linkreq.get(cycle + 1, [0, 0, 0, 0])
        take, drop = request[0], request[1]
        if slot_frame:
            expect_take = self.stim.ready and self.stim.ready_id == frame_id
            r.expect("frames", take + drop == 1, "slot at %d with frame: take %d drop %d" % (cycle, take, drop))
            r.expect("frames", bool(take) == expect_take, "slot at %d take %d, model ready %d for frame %d (ready id %s)" % (
                cycle, take, self.stim.ready, frame_id, self.stim.ready_id))
            if drop:
                self.count("drops")
        else:
            r.expect("frames", take == 0 and drop == 0, "slot at %d without frame: take %d drop %d" % (cycle, take, drop))
        stim = self.config.cfg("stim")
        strategy = getattr(self, "current_strategy", (0, 0, 0, 256))
        period = (stim["period"] >> (16 * (strategy[0] % 8))) & 0xFFFF
        n_ticks = self.ticks_before(cycle)
        if self.stim.pending_violations:
            r.fail("stim", "%d violations of the frame before the slot at %d never raised violation_event" % (
                self.stim.pending_violations, cycle))
            while self.stim.pending_violations:
                self.stim.violation()
        # The APB log names the cycle after the edge that ends the write, which is the cycle in which
        # clear_lockout is high, and the slot is logged in its own cycle. A clear before the slot cycle has
        # already acted.
        clear = min((c - (cycle + 1) for c in self.lockout_clears if c >= cycle), default=None)
        if take and self.stim.dropped_id is not None:
            self.forgets.append((cycle + 1, "take", self.stim.dropped_id))
        before = (self.stim.state, self.stim.j)
        records = self.stim.slot(window, take, drop and slot_frame, frame_id, stim, period, n_ticks,
                                 self.config.limit_active, stim["ramp_frames"], clear, self.coarse_at(cycle))
        if records is not None:
            due = {entry[0]: entry[3] for entry in self.stim.selection.values() if entry[2]}
            for record in records:
                if record[1] and record[2] in due:
                    self.count("zc_pulses")
                    self.count("zc_on_time", int(record[6] == due[record[2]]))
            self.pulse_expect = list(records)
            self.stim_frames.append({"slot": cycle, "take": cycle + 1, "hop": hop, "records": records[:-1],
                                     "ceiling": self.stim.frame_ceiling, "slot_ceiling": self.stim.ceiling,
                                     "sample": self.stim.sample, "skips": self.stim.skips,
                                     "carried": self.stim.carried_in, "active": self.stim.active,
                                     "steps": list(self.stim.steps), "ramp": self.stim.ramp_step,
                                     "fault": self.fault, "before": before, "handoffs": []})
            self.take_records = []
            self.take_frame = {"cycle": cycle, "hop": hop}
        # frame sent in this slot
        sent = self.frames.get(cycle + 1)
        keepalive = False
        if not slot_frame:
            interval = self.config.field("link", "keepalive_interval")
            if interval > 0:
                self.keepalive_count += 1
                if self.keepalive_count >= interval:
                    keepalive = True
                    self.keepalive_count = 0
        else:
            self.keepalive_count = 0
        cut = min((low for low in self.reset_lows if cycle + 1 < low < cycle + 32 * window), default=None)
        if (take or keepalive) and sent is None and cut is not None:
            self.check_cut_frame(cycle, cut, int(bool(take)), hop)
            self.pending_link = (None, None)
        elif (take or keepalive) and sent is None and cycle + 1 + 32 * 4096 > self.end_cycle:
            self.count("frames_cut_by_end")
        elif take or keepalive:
            if not r.expect("frames", sent is not None, "no frame at slot %d (take %d, keepalive %d)" % (cycle, take, keepalive)):
                return
            r.expect("frames", sent["type"] == int(bool(take)), "frame at %d has type %d" % (cycle + 1, sent["type"]))
            r.expect("frames", sent["seq"] == self.sequence and sent["restart"] == int(self.restart),
                     "frame at %d seq %d restart %d, model %d %d" % (cycle + 1, sent["seq"], sent["restart"],
                                                                     self.sequence, self.restart))
            r.expect("frames", sent["hop"] == hop, "frame at %d hop %d, tick hop %d" % (cycle + 1, sent["hop"], hop))
            self.check_raw(cycle + 1, sent)
            self.sequence = (self.sequence + 1) % 256
            self.restart = False
            if keepalive:
                self.count("keepalives")
            else:
                self.pending_link = (cycle + 1, sent)
                self.count("stim_frames")
                self.count("records_sent", len(sent["records"]))
        else:
            r.expect("frames", sent is None, "unexpected frame at %d" % (cycle + 1))

    def check_cut_frame(self, slot, low, kind, hop):
        """A frame cut by a reset that falls in cycle low - 1, checked on the port trace.

        The frame must be on the bit grid of its slot up to the reset, with the header the model expects,
        and both link outputs must be low at the first clock edge after the reset falls. The frame is not
        counted, and the implant discards it."""
        r = self.results
        if self.link_trace is None:
            path = os.path.join(self.folder, "trace.txt")
            if not r.expect("testbench", os.path.exists(path), "no port trace for the frame cut at %d" % low):
                return
            self.link_trace = parse_trace_link(path)
            self.link_trace_cycles = [change[0] for change in self.link_trace]

        # the trace shows at edge t the level driven in cycle t - 1
        def level(edge):
            index = bisect.bisect_right(self.link_trace_cycles, edge) - 1
            return self.link_trace[index][1:] if index >= 0 else (0, 0)

        first = slot + 2
        inside = [c for c in self.link_trace if first <= c[0] < low]
        header = model.to_bits(0xA7, 8) + [kind, int(self.restart)] + model.to_bits(self.sequence, 8)
        header += model.to_bits(hop - 1, 5)
        ok = r.expect("link", level(first - 1)[0] == 0, "link active before the slot at %d" % slot)
        if low > first:
            ok &= r.expect("link", inside and inside[0][0] == first and all(c[1] == 1 for c in inside),
                           "frame at slot %d is not active from cycle %d up to the reset at %d: %s" % (
                               slot, slot + 1, low, inside[:3]))
        ok &= r.expect("link", level(low) == (0, 0),
                       "link outputs %s at the first edge after the reset at %d, expected low" % (level(low), low))
        sent = [level(first + 32 * k)[1] for k in range(len(header)) if first + 32 * k < low]
        ok &= r.expect("link", sent == header[:len(sent)],
                       "frame cut by the reset at %d sends %s, model header %s" % (low, sent, header[:len(sent)]))
        if ok:
            self.cut_frames[low] = slot + 1
        self.count("frames_cut_by_reset")

    def check_raw(self, cycle, sent):
        bits = raw_bits(sent["raw"], 48 + 40 * sent["count"])
        try:
            frame = model.decode_frame(bits)
            self.results.expect("link", frame.seq == sent["seq"] and len(frame.records) == sent["count"],
                                "independent decode of the frame at %d disagrees" % cycle)
            self.results.expect("link", model.encode_frame(frame) == bits,
                                "frame at %d differs from its re-encoding" % cycle)
        except model.FrameError as error:
            self.results.fail("link", "frame at %d: %s" % (cycle, error))

    def on_PULSE(self, cycle, fields):
        seen = tuple(int(x) for x in fields)
        expect = self.pulse_expect
        if not expect:
            self.results.fail("stim", "unexpected pulse record %s at %d" % (seen, cycle))
            return
        want = expect.pop(0)
        kept = bool(seen[1]) and not (self.fault >> seen[2]) & 1
        self.stim_frames[-1]["handoffs"].append((cycle, seen, kept))
        self.results.expect("stim", seen == want, "pulse record at %d is %s, model %s" % (cycle, seen, want))
        self.count("pulse_records")
        if seen[0] == 0 and seen[1] == 0:
            self.count("suppressed")
        last, present, electrode, width, gap, code, offset = seen
        if present and not (self.fault >> electrode) & 1:
            self.take_records.append((electrode, width, gap, code, offset))
        elif present:
            self.count("skipped_faulted")
        if last:
            start, sent = getattr(self, "pending_link", (None, None))
            if sent is not None:
                self.results.expect("link", sent["records"] and [rec for rec in sent["records"]] == self.take_records
                                    or (not sent["records"] and not self.take_records),
                                    "frame at %d records %s, pulled %s" % (start, sent["records"][:3], self.take_records[:3]))
                self.pending_link = (None, None)
                self.link_history.append((start, sent["hop"], [rec[0] for rec in sent["records"]]))

    def on_FAULT(self, cycle, fields):
        self.fault = int(fields[0], 16)
        self.count("fault_changes")

    # back telemetry
    def on_TELREG(self, cycle, fields):
        addr, data = fields
        self.telemetry.expire(cycle, self.config.cfg("link"))
        if addr == regs.ADDR["IRQ_STATUS"]:
            self.telemetry.write_status(cycle, clear=data)
        elif addr == regs.ADDR["IRQ_ENABLE"]:
            self.telemetry.write_status(cycle, enable=data & 0x7F)
        else:
            self.telemetry.clear(cycle, data)

    def on_LINKFRAME(self, cycle, frame):
        link = self.config.cfg("link")
        self.telemetry.expire(cycle, link)
        expected = self.telemetry.frame(cycle - 1, 48 + 40 * frame["count"], link)
        self.results.expect("telemetry", frame["telemetry"] == expected,
                            "frame at %d carries telemetry field 0x%02x, model 0x%02x" % (
                                cycle, frame["telemetry"], expected))
        if expected:
            self.count("telemetry_requests")

    def on_BTANSWER(self, cycle, fields):
        link = self.config.cfg("link")
        self.telemetry.expire(cycle, link)
        answer_id, electrode, impedance, corrupted, compliance = fields
        notes = len(self.telemetry.ambiguous)
        self.telemetry.answer(cycle, answer_id, electrode, impedance, corrupted, compliance, link)
        if self.exact_answers:
            # the receiver model gives the exact cycle, and an answer completing in the time-out cycle is taken
            self.telemetry.ambiguous[notes:] = [text for text in self.telemetry.ambiguous[notes:]
                                                if not text.startswith("answer ")]
        self.count("telemetry_answers")

    def on_LSTAT(self, cycle, fields):
        names = [name for name, flag in zip(("fault", "compliance", "telemetry"), fields[:3]) if flag == "1"]
        self.stats.setdefault("lstat", []).extend((cycle, name) for name in names)

    def on_IRQ(self, cycle, fields):
        self.stats.setdefault("irq", []).append((cycle, int(fields[0])))

    def on_READ(self, cycle, fields):
        if not {"telemetry", "telemetry_model"} & set(self.setup["checks"]):
            return
        addr, data = int(fields[0], 16), int(fields[1], 16)
        model_state = self.telemetry
        self.telemetry.expire(cycle, self.config.cfg("link"))
        # the read shows the events that take effect up to its decode cycle
        model_state.settle(cycle + 1)
        status = model_state.image_error << 11 | model_state.overflow << 12 | model_state.failure << 13
        expected = {
            regs.ADDR["FAULT"]: (model_state.fault, 0xFFFFFFFF),
            regs.ADDR["COMPLIANCE"]: (model_state.compliance, 0xFFFFFFFF),
            regs.ADDR["STATUS"]: (status, 0x7 << 11),
            regs.ADDR["TELEMETRY"]: (model_state.failure << 16 | model_state.failures & 0xFFFF, 0xFFFFFFFF),
            regs.ADDR["IRQ_STATUS"]: (model_state.irq_status, 0xFFFFFFFF),
        }
        if 0x5000 <= addr < 0x5000 + 4 * self.build.electrode_count:
            expected[addr] = (model_state.table[(addr - 0x5000) // 4], 0xFFFFFFFF)
        if addr not in expected:
            return
        value, mask = expected[addr]
        self.results.expect("telemetry", data & mask == value & mask, "read 0x%04x at %d = 0x%08x, model 0x%08x under "
                            "mask 0x%08x" % (addr, fields[2], data, value, mask))
        self.count("telemetry_reads")

    def on_READY(self, cycle, fields):
        self.stats.setdefault("ready", []).append(cycle)

    def on_DROP(self, cycle, fields):
        self.telemetry.event(cycle, "drop")
        self.count("drop_events")

    def on_VIOLATION(self, cycle, fields):
        self.telemetry.event(cycle, "checker")
        self.count("violation_events")
        if not self.stim.pending_violations:
            self.results.fail("stim", "violation_event at %d, the model refuses no queued record" % cycle)
            return
        # The event is logged in the cycle in which it is high, so the state moved at the edge that starts
        # that cycle. A clear logged in the cycle before acted at the same edge and wins, and a later one has
        # not acted yet.
        self.stim.violation(cleared=cycle - 1 in self.lockout_clears)

    def finish(self):
        r = self.results
        for name in ("sel_expect", "map_expect"):
            if len(getattr(self, name)) > 1:
                r.fail(name[:3], "%d records never seen" % len(getattr(self, name)))
        violations = self.violations_before_reset + self.stim.violations
        r.expect("stim", self.stats.get("violation_events", 0) == violations,
                 "violation events %d, model %d" % (self.stats.get("violation_events", 0), violations))


# test-specific checks

def check_accuracy(checker, results):
    points = checker.stats.get("accuracy", [])
    if not results.expect("accuracy", len(points) > 0, "no channel level within 60 dB of full scale"):
        return
    errors = np.array([abs(p[1]) for p in points])
    levels = np.array([p[0] for p in points])
    results.figure("accuracy: %d levels within 60 dB of full scale (exact %.0f to %.0f), max error %.3f dB, rms %.3f dB" % (
        len(points), levels.min(), levels.max(), errors.max(), math.sqrt(np.mean(errors ** 2))))
    low = errors[levels < 1796 + 128]
    if len(low):
        results.figure("accuracy: max error %.3f dB for levels within 6 dB of the -60 dB limit" % low.max())
    # level 3072 is a full-scale sine in one bin, and a level step is 64 per octave of power
    step_db = 10 * math.log10(2) / 64
    lowest_db = (levels.min() - 3072) * step_db
    results.expect("accuracy", lowest_db < -55, "sweep did not reach -55 dB (lowest level %.0f, %.1f dB)" % (
        levels.min(), lowest_db))
    results.expect("accuracy", errors.max() <= 0.2, "level error %.3f dB above 0.2 dB" % errors.max())
    results.figure("fft: largest bin error %.2f LSB against numpy (bound 26.6)" % checker.stats.get("fft_error_max", -1))
    results.expect("fft", checker.stats.get("fft_error_max", 0) <= 26.6, "bin error above the bound")


def measured_boundaries(checker, start):
    """Frame boundaries from start on, each with its slot, the cycle in which the first record bit goes
    out and the last sample handed over before the boundary."""
    if start is None:
        return
    samples = [cycle for cycle, tag, _ in checker.events if tag == "SAMPLE"]
    for cycle, tag, fields in checker.events:
        if tag != "TICK" or fields[0] != "boundary" or fields[1] != "1" or cycle < start:
            continue
        slot = checker.slot_after(cycle)
        yield cycle, fields, slot, checker.record_bit(slot), max((s for s in samples if s < cycle), default=None)


def check_latency(checker, results):
    start = marks_of(checker).get("measure")
    latencies = []
    compute = []
    for cycle, _, slot, first_record, last_sample in measured_boundaries(checker, start):
        frame = checker.frames.get(slot + 1)
        if frame is None or not frame["records"]:
            continue
        latencies.append((first_record - last_sample, first_record - cycle))
        ready = [c for c in checker.stats.get("ready", []) if cycle < c < slot + 4000]
        if ready:
            compute.append(ready[0] - cycle)
    thresholds = [(c, fields) for c, tag, fields in checker.events if tag == "FEATURES"]
    results.expect("latency", len(thresholds) > 0, "tree thresholds never written")
    measured = [h for h in checker.tree_history if start is not None and h[0] > start]
    equal = sum(1 for h in measured if h[2])
    checker.stats["tree_cycles"] = sorted(set(h[1] for h in measured))
    if not results.expect("latency", len(latencies) >= 3, "only %d measured frames with records" % len(latencies)):
        return
    worst = max(l[0] for l in latencies)
    results.figure("latency: last sample to first record bit %d cycles (from boundary %d), target 4096, %d frames" % (
        worst, max(l[1] for l in latencies), len(latencies)))
    if compute:
        results.figure("latency: frame ready %d to %d cycles after its boundary, slot at 2400" % (min(compute), max(compute)))
    results.expect("latency", worst <= 4096, "latency %d above 4096" % worst)
    results.expect("latency", checker.stats.get("drop_events", 0) == 0, "drops at the latency condition")
    results.expect("latency", equal >= 3, "features equal to thresholds in only %d measured frames" % equal)
    results.figure("latency: %d frames with every compare on the path running 12 bits, tree path cycles %s" % (
        equal, checker.stats.get("tree_cycles", "n/a")))


def check_crossfade_latency(checker, results):
    start = marks_of(checker).get("measure")
    if not results.expect("latency", start is not None, "no measure mark"):
        return
    strategy = {cycle: fields for cycle, tag, fields in checker.events if tag == "STRATEGY"}
    ready = [(cycle, int(fields[0])) for cycle, tag, fields in checker.events if tag == "READY"]
    handoffs = [(cycle, tag) for cycle, tag, _ in checker.events if tag in ("SEL", "MAP")]
    equal = {h[0]: h[2] for h in checker.tree_history}
    channels = checker.build.channel_count
    rows = []
    for cycle, fields, slot, first_record, last_sample in measured_boundaries(checker, start):
        if slot + 1 + 32 * (48 + 40 * channels) > checker.end_cycle:
            continue
        frame_id = int(fields[4])
        seen = strategy.get(cycle + 1)
        if not results.expect("latency", seen is not None, "no strategy logged after the frame start at %d" % cycle):
            continue
        frame = checker.frames.get(slot + 1)
        if not results.expect("latency", frame is not None and frame["type"] == 1,
                              "frame of the boundary at %d missing at its slot" % cycle):
            continue
        results.expect("latency", len(frame["records"]) == channels, "frame at %d has %d records, the condition needs %d" % (
            slot + 1, len(frame["records"]), channels))
        done = [c for c, ident in ready if cycle < c <= slot and ident == frame_id]
        path = [c for c, _ in handoffs if cycle < c <= slot]
        rows.append({"boundary": cycle, "fading": seen[2] == "1", "latency": first_record - last_sample,
                     "ready": done[0] - cycle if done else None, "map": path[-1] - path[0] if path else None,
                     "equal": equal.get(cycle, False)})
        results.expect("latency", done, "frame of the boundary at %d not ready by its slot" % cycle)
    if not results.expect("latency", len(rows) >= 6, "only %d measured frames" % len(rows)):
        return
    fading = [r for r in rows if r["fading"]]
    steady = [r for r in rows if not r["fading"]]
    for name, group in (("with", fading), ("without", steady)):
        if not results.expect("latency", len(group) >= 3, "only %d measured frames %s a crossfade" % (len(group), name)):
            continue
        spans = [r["map"] for r in group if r["map"] is not None]
        results.figure("latency %s crossfade: %d frames, worst %d cycles, frame ready at most %d cycles after its "
                       "boundary, selection to last mapped record %s to %s cycles, %d with every compare equal" % (
                           name, len(group), max(r["latency"] for r in group),
                           max(r["ready"] or 0 for r in group), min(spans, default="n/a"), max(spans, default="n/a"),
                           sum(r["equal"] for r in group)))
    worst = max(r["latency"] for r in rows)
    results.figure("latency: %d records per frame, worst %d cycles, worst frame ready %d cycles after its boundary "
                   "(slot at 2400)" % (channels, worst, max(r["ready"] or 0 for r in rows)))
    results.expect("latency", worst <= 4096, "latency %d above 4096" % worst)
    results.expect("latency", any(r["fading"] and r["equal"] for r in rows),
                   "no crossfade frame with every compare equal in all 12 bits")


def check_sleep(checker, results):
    loud = [cycle for cycle, tag, fields in checker.events if tag == "SAMPLE" and fields[1] == "1"]
    if not results.expect("sleep", len(loud) > 0, "no loud sample"):
        return
    quiet_from = loud[-1]
    point = quiet_from + 100 * 64000
    edges = [(cycle, [int(x) for x in fields]) for cycle, tag, fields in checker.events if tag == "EDGES"]
    after = [e for e in edges if e[0] >= point]
    if not results.expect("sleep", len(after) >= 2, "run ends before 100 ms of silence plus margin"):
        return
    first, final = after[0][1], after[-1][1]
    names = {2: "fft", 4: "feat", 5: "tree", 3: "env", 6: "arb", 7: "sel", 8: "map"}
    counts = {names[u]: final[u] - first[u] for u in names}
    results.figure("sleep: clock edges from 100 ms after the last loud sample to the end (%.1f ms): %s" % (
        (after[-1][0] - after[0][0]) / 64000, counts))
    for unit in ("fft", "feat", "tree"):
        results.expect("sleep", counts[unit] == 0, "%s clocked %d times after 100 ms of silence" % (unit, counts[unit]))
    starts = [cycle for cycle, tag, fields in checker.events if tag == "TICK" and fields[0] == "boundary" and fields[1] == "1"]
    late = [c for c in starts if c > point]
    results.expect("sleep", not late, "frame start at %s after the 100 ms point" % late[:1])
    results.expect("sleep", checker.stats.get("keepalives", 0) > 0, "no keepalive frame while asleep")


def pdm_fields(value):
    """Mixer fields of a PDM block value, at the bit positions of the register specification."""
    words = [(value >> (32 * k)) & 0xFFFFFFFF for k in range(2)]
    return {"mic": [model.signed(words[0] & 0xFFFF, 16), model.signed(words[0] >> 16, 16)],
            "accessory_gain": model.signed(words[1] & 0xFFFF, 16),
            "accessory_enable": words[1] >> 16 & 1, "tdm_slot": words[1] >> 17 & 1}


def pdm_in_force(checker):
    """The committed PDM block at any cycle, from the releases and commits of the replay."""
    history = checker.pdm_history
    starts = [cycle for cycle, _ in history]

    def at(cycle):
        index = bisect.bisect_right(starts, cycle) - 1
        return pdm_fields(history[max(index, 0)][1])
    return at


def pdm_segments(checker):
    """PDM periods and microphone sets between one release of the reset and the next."""
    releases = [c for c, tag, f in checker.events if tag == "RST" and f[0] == "1"]
    segments = []
    for index, start in enumerate(releases):
        end = releases[index + 1] if index + 1 < len(releases) else None
        inside = [(c, tag, f) for c, tag, f in checker.events if c > start and (end is None or c < end)]
        bits = [f for c, tag, f in inside if tag == "PDM"]
        mics = [(c, [int(x) for x in f]) for c, tag, f in inside if tag == "MIC"]
        segments.append((start, bits, mics))
    return segments


def decimator_chain(bits, mic):
    """Unscaled 16 kHz output of the CIC and the two half-bands, in floating point."""
    from scipy import signal
    stream = []
    for fields in bits:
        word = int(fields[mic], 16)
        stream += [1.0 if (word >> (79 - k)) & 1 else -1.0 for k in range(80)]
    x = np.concatenate([np.zeros(4), np.array(stream)])
    cic = signal.lfilter(np.ones(20), [1.0], x)
    for _ in range(4):
        cic = signal.lfilter(np.ones(20), [1.0], cic)
    cic = cic[19::20]
    hb1 = np.zeros(11)
    hb1[[5 - 1, 5 + 1]] = 51481
    hb1[[5 - 3, 5 + 3]] = -10323
    hb1[[5 - 5, 5 + 5]] = 1848
    hb1[5] = 85899
    hb2 = np.zeros(23)
    for j, c in enumerate([40990, -11837, 5274, -2335, 886, -243]):
        hb2[[11 - (2 * j + 1), 11 + (2 * j + 1)]] = c
    hb2[11] = 65536
    stage1 = signal.lfilter(hb1 / 2 ** 18, [1.0], cic)[1::2]
    return signal.lfilter(hb2 / 2 ** 19, [1.0], stage1)[1::2]


def check_decimator(checker, results):
    """PDM bits through a CIC and the two half-bands with scipy.signal, scaled by the gain in force when
    each set is emitted, against the microphone samples of every reset segment."""
    segments = pdm_segments(checker)
    if not results.expect("pdm", segments and len(segments[0][1]) > 200 and len(segments[0][2]) > 200,
                          "too few PDM periods logged"):
        return
    in_force = pdm_in_force(checker)
    # the first sets of a segment cover the filter start, past the reach of the alignments below
    skip = 20
    compared = [s for s in segments if len(s[2]) > skip and len(s[1]) > skip]
    worst = []
    changes, timed = 0, 0
    for mic in range(checker.build.mic_count):
        runs = []
        for start, bits, mics in compared:
            chain = decimator_chain(bits, mic)
            seen = np.array([m[1][mic] for m in mics[skip:]], dtype=float)
            gains = np.array([in_force(m[0])["mic"][mic] for m in mics[skip:]], dtype=float)
            runs.append((chain, seen, gains))
        # one alignment for every segment, because each starts from the reset state
        best = None
        for lag in range(-3, 4):
            error, count, power = 0.0, 0, 0.0
            for chain, seen, gains in runs:
                unscaled = chain[skip - 1 + lag:skip - 1 + lag + len(seen)]
                n = min(len(seen), len(unscaled))
                # the mixer saturates the scaled sample to 20 bits
                expected = np.clip(unscaled[:n] * gains[:n] / 16384.0, -2 ** 19, 2 ** 19 - 1)
                if n:
                    error = max(error, float(np.max(np.abs(seen[:n] - expected))))
                    power += float(np.sum(expected ** 2))
                count += n
            if count >= 100 and (best is None or error < best[0]):
                best = (error, lag, math.sqrt(power / count), count)
        worst.append(best)
        if not results.expect("pdm", best is not None and best[0] <= 8, "microphone %d differs from the scipy chain by %s LSB" % (
                mic, None if best is None else "%.1f" % best[0])):
            continue
        # a change is timed when the gain of the set before it, or after it, would miss by over 16 LSB
        for chain, seen, gains in runs:
            unscaled = chain[skip - 1 + best[1]:skip - 1 + best[1] + len(seen)]
            for k in range(1, min(len(seen), len(unscaled))):
                if gains[k] != gains[k - 1]:
                    changes += 1
                    step = abs(gains[k] - gains[k - 1]) / 16384.0
                    timed += min(abs(unscaled[k]), abs(unscaled[k - 1])) * step > 16
    results.figure("decimator: largest difference to the scipy.signal chain %s LSB (signal rms %s) over %d of %d "
                   "reset segments, %d of %d gain changes timed to the set" % (
                       ", ".join("%.2f" % w[0] for w in worst if w), ", ".join("%.0f" % w[2] for w in worst if w),
                       len(compared), len(segments), timed, changes))


def check_accessory(checker, results):
    """Accessory samples against the TDM words of the stimulus, through the mixer formula."""
    start = marks_of(checker).get("audio")
    path = os.path.join(checker.folder, "stimulus.txt")
    if not results.expect("pdm", start is not None and os.path.exists(path), "no audio mark or stimulus file"):
        return
    slots = []
    for line in open(path):
        words = line.split()
        slots.append([model.signed(int(float(words[2 + k])) & 0xFFFF, 16) for k in range(2)])
    in_force = pdm_in_force(checker)

    def mixed(cycle, gain_at, slot_at):
        fields = in_force(gain_at)
        if not fields["accessory_enable"]:
            return 0
        # the testbench sends the word of the stimulus sample that it has reached at the frame sync
        index = (cycle - 4042 - start) // 4000
        word = slots[index][in_force(slot_at)["tdm_slot"]] if 0 <= index < len(slots) else 0
        value = (word * 16 * fields["accessory_gain"] + 2 ** 13) >> 14
        return min(max(value, -2 ** 19), 2 ** 19 - 1)

    sets = []
    for _, _, mics in pdm_segments(checker):
        # The testbench reloads its TDM word only at a rising bit clock with the frame sync, and the bit
        # clock is held high in reset, so the word of the first period after a release is not known.
        sets += [(cycle, values[2]) for cycle, values in mics[1:]]
    if not checker.build.has_accessory:
        wrong = [s for s in sets if s[1] != 0]
        results.figure("mixer: %d accessory samples, %d of them not zero" % (len(sets), len(wrong)))
        results.expect("pdm", not wrong, "accessory %d at %d in a build without accessory input" % (
            wrong[0][1], wrong[0][0]) if wrong else "")
        return
    if not results.expect("pdm", len(sets) > 200, "too few accessory samples logged"):
        return

    # gains and enable of the emission, slot read at bit 0 of the period before
    wrong, late_gain, late_slot = [], 0, 0
    for cycle, seen in sets:
        value = mixed(cycle, cycle, cycle - 4000 + 21)
        if seen != value:
            wrong.append((cycle, seen, value))
        late_gain += mixed(cycle, cycle - 4000, cycle - 4000 + 21) != value
        late_slot += mixed(cycle, cycle, cycle) != value
    loud = sum(1 for cycle, seen in sets if seen != 0)
    results.figure("mixer: %d accessory samples, %d of them not zero, %d differ from the mixer formula, %d would "
                   "differ with the gains of the set before, %d with the slot of the emission period" % (
                       len(sets), loud, len(wrong), late_gain, late_slot))
    if wrong:
        cycle, seen, value = wrong[0]
        results.fail("pdm", "accessory %d at %d, model %d (%d samples differ)" % (seen, cycle, value, len(wrong)))


def marks_of(checker):
    return {fields[0]: cycle for cycle, tag, fields in checker.events if tag == "MARK"}


def check_full_windows(checker, results):
    counts = [(hop, len(records)) for _, hop, records in checker.link_history]
    if not results.expect("stim", counts, "no stimulation frame"):
        return
    spacing = max(checker.config.field("stim", "spacing"), checker.build.spacing_min)
    full = [n for hop, n in counts if n == model.max_records(hop, spacing)]
    results.figure("in-phase hop 4: %d frames, %d with the full %d records, largest %d, no drop" % (
        len(counts), len(full), model.max_records(4, spacing), max(n for _, n in counts)))
    results.expect("stim", max(n for hop, n in counts) <= model.max_records(4, spacing), "too many records")
    results.expect("stim", len(full) > 0, "no frame filled its window, the in-phase case was not reached")


def check_lockout(checker, results):
    marks = marks_of(checker)
    violations = [c for c, tag, _ in checker.events if tag == "VIOLATION"]
    results.expect("stim", violations and violations[0] > marks["violation"], "no checker violation after the width of 1")
    disabled = [(c, n) for c, _, n in [(c, h, len(r)) for c, h, r in checker.link_history]
                if marks["disable"] + 2 * 64000 < c < marks["enable"]]
    results.expect("stim", disabled and all(n == 0 for _, n in disabled),
                   "frames while disabled: %s" % disabled[:4])
    locked = [len(r) for c, _, r in checker.link_history if violations and violations[0] + 8 * 64000 < c < marks["clear"]]
    results.expect("stim", locked and all(n == 0 for n in locked), "records during the lockout: %s" % locked[:6])
    after = [len(r) for c, _, r in checker.link_history if c > marks["clear"] + 4 * 64000]
    results.expect("stim", sum(after) > 0, "no records after the lockout was cleared")
    results.figure("stimulation disable and lockout: %d empty frames disabled, %d empty frames locked, %d violations, "
                   "%d records after the clear" % (len(disabled), len(locked), len(violations), sum(after)))


def check_refire(checker, results):
    marks = marks_of(checker)
    # a hop decrease leaves due times up to one old window plus a period ahead of the new window
    events = [("hop 32", marks["hop32"], 500), ("hop 4", marks["hop4"], 4000)]
    wakes = [c for c, tag, f in checker.events if tag == "TICK" and f[0] == "wake"]
    # after a wake the levels are only complete once 128 samples are in the history
    events += [("wake", c + 128 * 4000, 500) for c in wakes[1:]]
    results.expect("stim", len(wakes) >= 2, "the path did not sleep and wake again")
    electrode = checker.config.map_active["electrode"]
    boundaries = sorted(checker.map_history)
    for name, cycle, old_window in events:
        frames = [h for h in checker.link_history if h[0] > cycle + 2 * 4000][:16]
        if not results.expect("stim", frames, "no frames after the %s event" % name):
            continue
        hop = frames[0][1]
        needed = -(-(max(old_window, 125 * hop) + 2223) // (125 * hop)) + 1
        horizon = frames[:needed]
        mapped = None
        for start, _, _ in horizon:
            boundary = max((b for b in boundaries if b < start), default=None)
            channels = checker.map_history.get(boundary, set())
            mapped = channels if mapped is None else mapped & channels
        seen = set()
        for _, _, records in horizon:
            seen.update(records)
        missing = sorted(c for c in (mapped or set()) if electrode[c] not in seen)
        results.expect("stim", mapped and not missing, "after the %s event channels %s, mapped in every one of %d "
                       "frames, never pulse (mapped %s)" % (name, missing, needed, sorted(mapped or [])))
        results.figure("refire after %s: %d channels mapped in each of the next %d frames, %d of them pulse" % (
            name, len(mapped or []), needed, len(mapped or []) - len(missing)))


def check_fault_skip(checker, results):
    electrode = checker.setup["open_electrode"]
    faults = [(c, int(f[0], 16)) for c, tag, f in checker.events if tag == "FAULT"]
    set_at = next((c for c, value in faults if (value >> electrode) & 1), None)
    if not results.expect("telemetry", set_at is not None, "electrode %d never faulted" % electrode):
        return
    channel = checker.config.map_active["electrode"].index(electrode)
    after = [s for s in checker.sel_history if s[0] > set_at]
    results.expect("sel", after and all(channel not in chosen for _, chosen in after),
                   "channel %d of the open electrode still selected" % channel)
    results.expect("sel", any(electrode in chosen for _, chosen in after),
                   "channel %d (electrode %d) was removed instead" % (electrode, checker.config.map_active["electrode"][electrode]))
    late = [h for h in checker.link_history if h[0] > set_at and electrode in h[2]]
    results.expect("link", not late, "records for the open electrode after the fault: %d frames" % len(late))
    skipped = checker.stats.get("skipped_faulted", 0)
    results.figure("open electrode %d (channel %d): %d queued records skipped at the link" % (electrode, channel, skipped))
    results.expect("link", skipped > 0, "the fault never met a queued record, the case was not reached")
    marks = marks_of(checker)
    requests = [(c, f["telemetry"]) for c, f in sorted(checker.frames.items())
                if c > marks.get("retry", 0) and f["telemetry"] & 0x80 and f["telemetry"] & 0x1F == 4]
    ids = [(t >> 5) & 3 for _, t in requests]
    results.figure("telemetry: electrode 4 requested %d times after a corrupted answer, ids %s" % (len(requests), ids))
    results.expect("telemetry", len(requests) == 2 and ids[0] != ids[1],
                   "expected one re-request with a new id after the corrupted answer, saw %s" % ids)


def check_zc(checker, results):
    stats = checker.stats
    selected = [c for _, chosen in checker.sel_history for c in chosen if c < 4]
    results.figure("zero crossings: %d selected records with a crossing of %d apical records, %d pulses of "
                   "crossing channels, %d of them at the crossing time" % (
                       stats.get("zc_records", 0), len(selected), stats.get("zc_pulses", 0),
                       stats.get("zc_on_time", 0)))
    results.expect("sel", stats.get("zc_records", 0) > 0, "no selected record carried a crossing")
    results.expect("sel", stats.get("zc_records", 0) < len(selected), "every apical record carried a crossing")
    results.expect("stim", stats.get("zc_on_time", 0) > 0, "no pulse started at its crossing time")
    if "zc_commit" in marks_of(checker):
        results.expect("sel", stats.get("zc_channel2", 0) > 0, "no crossing on channel 2 after its filter was enabled")


# A frame counts as backlogged when a step that places a pulse catches a channel up by this many periods.
# In stim-backlog such a step moves the earliest start on by 2 x 255 + 63 + 255 = 828 ticks against a
# period of 63 ticks, so every channel falls 13 periods behind between two records.
BACKLOG_PERIODS = 13

# stim-backlog takes 14 frames at hop 32 and must reach the case in at least this many of them
BACKLOG_FRAMES = 10


def kept_handoffs(frame):
    """Indices of the handoffs of a frame that wci_link kept."""
    return [index for index, handoff in enumerate(frame["handoffs"]) if handoff[2]]


def placing_steps(frame):
    """Catch-up periods of the steps that placed a pulse.

    Step i is followed by handoff i. The step that ends the frame catches up as well and is followed by
    the terminator, so it is left out."""
    return [step for step, handoff in zip(frame["steps"], frame["handoffs"]) if not handoff[1][0]]


def check_backlog(checker, results):
    # The presence bit of record i is loaded at the end of cycle slot + 32 (31 + 40 i), and the link
    # must already hold the record in that cycle.
    late, lost, backlogged = [], [], []
    for frame in checker.stim_frames:
        slot = frame["slot"]
        expected = sum(1 for r in frame["records"] if r[1] and not (frame["fault"] >> r[2]) & 1)
        if expected and max(placing_steps(frame) or [0]) >= BACKLOG_PERIODS:
            backlogged.append((slot, frame["skips"]))
        for order, index in enumerate(kept_handoffs(frame)):
            cycle = frame["handoffs"][index][0]
            if cycle >= slot + 32 * (31 + 40 * order):
                late.append((slot, order, cycle - slot))
                break
        sent = checker.frames.get(slot + 1)
        if sent is not None and len(sent["records"]) < expected:
            lost.append((slot, expected - len(sent["records"])))

    most = max((frame["skips"] for frame in checker.stim_frames), default=0)
    periods = max((max(placing_steps(frame) or [0]) for frame in checker.stim_frames), default=0)
    results.figure("scheduler backlog: %d taken frames, %d with a step that places a pulse after at least %d "
                   "catch-up periods (largest %d), at most %d pulses skipped between the previous record and the "
                   "first record of a frame, %d with a record handed over after its presence bit was due, %d "
                   "frames lost %d records" % (
                       len(checker.stim_frames), len(backlogged), BACKLOG_PERIODS, periods, most, len(late),
                       len(lost), sum(n for _, n in lost)))
    results.expect("stim", len(backlogged) >= BACKLOG_FRAMES, "%d frames with records had a step that placed a "
                   "pulse after %d or more catch-up periods, fewer than %d, the case was not reached" % (
                       len(backlogged), BACKLOG_PERIODS, BACKLOG_FRAMES))
    results.expect("sel", checker.stats.get("zc_records", 0) > 0, "no selected record carried a crossing")
    for slot, index, offset in late[:REPORT_LIMIT]:
        results.fail("stim", "frame of the slot at %d: record %d handed over at slot + %d, its presence bit is "
                     "loaded at slot + %d" % (slot, index, offset, 32 * (31 + 40 * index)))
    for slot, missing in lost[:REPORT_LIMIT]:
        results.fail("link", "frame of the slot at %d carries %d records fewer than the model" % (slot, missing))


# Record timing of the interface specification (section Record timing), in cycles: take to the first
# record, take to every record up to the first that wci_link keeps, and presence bit of a kept record to
# the next kept record or the terminator.
RECORD_TIMING_BOUND = {"large": (145, 464, 329), "small": (85, 245, 170)}

# The first presence bit is loaded in the cycle 991 cycles after the take, and every later one 1,280
# cycles after the one before.
PRESENCE_LOAD = 991
RECORD_CYCLES = 1280


def record_timing(frame):
    """Intervals of one frame handed over whole, or None: first record and terminator from the take,
    every record up to the first kept one from the take, and the presence bit loads to the next kept
    record or the terminator."""
    handoffs = frame["handoffs"]
    if not handoffs or not handoffs[-1][1][0]:
        return None
    take = frame["take"]
    kept = kept_handoffs(frame)
    early = handoffs[:kept[0] + 1] if kept else handoffs
    paced = []
    for order, index in enumerate(kept):
        following = kept[order + 1] if order + 1 < len(kept) else len(handoffs) - 1
        paced.append(handoffs[following][0] - (take + PRESENCE_LOAD + RECORD_CYCLES * order))
    return {"first": handoffs[0][0] - take, "terminator": handoffs[-1][0] - take,
            "early": [cycle - take for cycle, _, _ in early], "paced": paced}


def expected_handoffs(frame):
    """Handoff cycles after the take while wci_link takes every record on offer, None where not given."""
    if not frame["active"]:
        return [6]
    if not frame["steps"]:
        return None
    start = 9 + (16 if frame["ramp"] else 0)
    return [start + 3 * index + sum(frame["steps"][:index + 1]) for index in range(len(frame["steps"]))]


# The worst frame must catch up at least three quarters of the periods that the largest backlog costs
# in its first step (120 large, 60 small).
LARGEST_BACKLOG_PERIODS = {"large": 120, "small": 60}
WORST_FIRST_STEP = {build: 3 * periods // 4 for build, periods in LARGEST_BACKLOG_PERIODS.items()}


def timing_case(checker, frame):
    """The frame a record timing test is built for."""
    checks = checker.setup["checks"]
    if frame["hop"] != 32:
        return False
    if "hop_backlog" in checks:
        return frame["carried"] == checker.build.channel_count and frame["skips"] > 0
    if "worst_frame" in checks:
        full = model.max_records(32, checker.build.spacing_min)
        return (frame["ramp"] and frame["steps"] and frame["steps"][0] >= WORST_FIRST_STEP[checker.build_name]
                and len(frame["records"]) == full and not any(record[1] for record in frame["records"]))
    return False


def check_record_timing(checker, results):
    measured = [(frame, record_timing(frame)) for frame in checker.stim_frames]
    measured = [(frame, timing) for frame, timing in measured if timing is not None]
    if not results.expect("stim", measured, "no taken frame was handed over whole"):
        return
    case = [entry for entry in measured if timing_case(checker, entry[0])]
    if "hop_backlog" in checker.setup["checks"]:
        results.expect("stim", case, "no frame at hop 32 started with all %d channels carried and behind, the "
                       "backlog was not reached" % checker.build.channel_count)
    elif "worst_frame" in checker.setup["checks"]:
        results.expect("stim", case, "no frame at hop 32 in a ramp step with %d refused records and %d or more "
                       "periods caught up in its first step, the worst frame was not reached" % (
                           model.max_records(32, checker.build.spacing_min), WORST_FIRST_STEP[checker.build_name]))

    for name, group in (("every frame", measured), ("the case", case)):
        if not group:
            continue
        first = max(group, key=lambda entry: entry[1]["first"])
        last = max(group, key=lambda entry: entry[1]["terminator"])
        early = max(group, key=lambda entry: max(entry[1]["early"]))
        paced = [interval for entry in group for interval in entry[1]["paced"]]
        paced_text = "%d cycles after a presence bit" % max(paced) if paced else "none, no record was kept"
        results.figure("record timing, %s: %d frames, first record %d cycles after the take (slot %d, first step "
                       "%d catch-up cycles, %d pulses caught up), terminator %d cycles after the take (slot %d, %d "
                       "records), up to the first kept record %d cycles after the take, next kept record or "
                       "terminator %s" % (
                           name, len(group), first[1]["first"], first[0]["slot"], (first[0]["steps"] or [0])[0],
                           first[0]["skips"], last[1]["terminator"], last[0]["slot"], len(last[0]["records"]),
                           max(early[1]["early"]), paced_text))

    first_bound, early_bound, paced_bound = RECORD_TIMING_BOUND[checker.build_name]
    late = []
    for frame, timing in measured:
        slot = frame["slot"]
        if timing["first"] > first_bound:
            late.append((slot, "first record %d cycles after the take, bound %d" % (timing["first"], first_bound)))
        if max(timing["early"]) > early_bound:
            late.append((slot, "a record up to the first kept one %d cycles after the take, bound %d" % (
                max(timing["early"]), early_bound)))
        if max(timing["paced"], default=0) > paced_bound:
            late.append((slot, "a kept record or the terminator %d cycles after the presence bit before it, "
                         "bound %d" % (max(timing["paced"]), paced_bound)))
        expected = expected_handoffs(frame)
        seen = timing["early"]
        if expected is not None and seen != expected[:len(seen)]:
            late.append((slot, "handoffs %s cycles after the take, the record path of the specification gives "
                         "%s" % (seen[:6], expected[:min(len(seen), 6)])))
    for slot, text in late[:REPORT_LIMIT]:
        results.fail("stim", "frame of the slot at %d: %s" % (slot, text))
    results.expect("stim", len(late) <= REPORT_LIMIT, "%d more record timing failures" % (len(late) - REPORT_LIMIT))


# The kept-interval test must reach this share of the bound from a presence bit to the next kept record.
KEPT_INTERVAL_SHARE = 0.75


def check_kept_interval(checker, results):
    bound = RECORD_TIMING_BOUND[checker.build_name][2]
    needed = math.ceil(KEPT_INTERVAL_SHARE * bound)
    best = None
    for frame in checker.stim_frames:
        timing = record_timing(frame)
        if timing is None or not timing["paced"]:
            continue
        if best is None or max(timing["paced"]) > max(best[1]["paced"]):
            best = (frame, timing)
    if not results.expect("stim", best is not None, "no frame with a kept record was handed over whole"):
        return
    frame, timing = best
    kept = kept_handoffs(frame)
    skipped = sum(1 for _, seen, keep in frame["handoffs"][kept[0] + 1:] if seen[1] and not keep)
    longest = max(timing["paced"])
    results.figure("kept interval: %d cycles from a presence bit to the next kept record or the terminator, "
                   "%.0f %% of the bound of %d (slot %d, %d records, kept %s, %d skipped after the first kept "
                   "one, %d catch-up periods in the frame)" % (
                       longest, 100.0 * longest / bound, bound, frame["slot"], len(frame["records"]), kept,
                       skipped, sum(frame["steps"])))
    results.expect("stim", longest >= needed, "no kept record was followed by %d or more cycles to the next kept "
                   "record or the terminator, the case was not reached" % needed)


def parse_trace_port(path, name):
    """Levels of one traced port as (edge, value) at every change."""
    changes = []
    key = name + "="
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            for part in parts[1:]:
                if part.startswith(key):
                    changes.append((int(parts[0]), int(part[len(key):], 16)))
    return changes


def lockout_trace(checker, results):
    """Changes of status_lockout_o as (cycle driven, level), or None without a port trace."""
    path = os.path.join(checker.folder, "trace.txt")
    if not results.expect("testbench", os.path.exists(path), "no port trace"):
        return None
    # the trace shows at edge t the level driven in cycle t - 1
    return [(edge - 1, value) for edge, value in parse_trace_port(path, "lockout")]


def check_clear_ramp(checker, results):
    marks = marks_of(checker)
    clear = marks["clear"]
    violations = [c for c, tag, _ in checker.events if tag == "VIOLATION"]
    results.expect("stim", violations and violations[0] > marks["violation"],
                   "no checker violation after the width of 1")
    results.expect("stim", violations and violations[-1] < marks["clear"], "checker violation after the clear")
    frames = [f for f in checker.stim_frames if f["take"] < clear]
    if not results.expect("stim", frames, "no frame taken before the clear"):
        return
    inside = frames[-1]
    ceiling = inside["ceiling"]
    handed = [(handoff[0], record) for handoff, record in zip(inside["handoffs"], inside["records"])]
    after = [cycle for cycle, record in handed if cycle > clear and record[1]]
    clamped = [cycle for cycle, record in handed if cycle > clear and record[1] and record[5] == ceiling]
    results.figure("clear in a ramp: clear at slot + %d under a ceiling of %d, %d records handed over after it, "
                   "%d of them at the ceiling" % (clear - inside["slot"], ceiling, len(after), len(clamped)))
    results.expect("stim", ceiling < 255, "the clear fell in a frame taken with a ceiling of %d, not in a ramp" %
                   ceiling)
    results.expect("stim", clamped, "no record handed over after the clear is clamped to the ceiling of its frame")
    later = [f for f in checker.stim_frames if f["take"] > clear]
    if results.expect("stim", later, "no frame taken after the clear"):
        results.expect("stim", later[0]["ceiling"] == 255 and any(r[5] > ceiling for r in later[0]["records"]),
                       "the frame after the clear has no code above the old ceiling of %d" % ceiling)

    lockout = lockout_trace(checker, results)
    if lockout is None:
        return
    before = [value for driven, value in lockout if driven < clear]
    falls = [driven for driven, value in lockout if driven >= clear and value == 0]
    results.expect("stim", before and before[-1] == 1, "status_lockout_o low at the clear")
    if results.expect("stim", falls, "status_lockout_o never falls after the clear"):
        results.figure("clear in a ramp: status_lockout_o low from %d cycles after the clear write" % (
            falls[0] - clear))
        results.expect("stim", not after or falls[0] <= after[0], "status_lockout_o falls at %d, after the record "
                       "handed over at %d" % (falls[0], after[0]))


def check_clear_take(checker, results):
    """A clear of the lockout between the take of a ramp step and its ceiling sample, whose frame must carry
    the codes of the normal state, and one in the sample cycle, whose frame must stay clamped."""
    marks = marks_of(checker)
    frames = checker.stim_frames
    for name, before_sample in (("clear", True), ("clear_late", False)):
        writes = [c for c in checker.lockout_clears if c > marks[name]]
        index = max((i for i, frame in enumerate(frames) if writes and frame["take"] <= writes[0]), default=None)
        if not results.expect("stim", index is not None and 0 < index < len(frames) - 1,
                              "no frames taken around the clear written after the mark %s" % name):
            continue
        previous, frame, following = frames[index - 1:index + 2]
        place = writes[0] - frame["take"]
        ceiling = frame["ceiling"]
        codes = [[record[5] for record in f["records"] if record[1]] for f in (previous, frame, following)]
        results.figure("clear at the ceiling sample: clear written %d cycles after the take of the slot at %d, "
                       "ceiling sampled %d cycles after the take, ramp ceiling %d, frame ceiling %d, codes up to %d" % (
                           place, frame["slot"], frame["sample"], frame["slot_ceiling"], ceiling,
                           max(codes[1], default=0)))
        results.expect("stim", frame["ramp"], "the frame of the slot at %d is not a ramp step" % frame["slot"])
        for f in (previous, frame, following):
            results.expect("stim", len(f["handoffs"]) == len(f["records"]) + 1,
                           "the frame of the slot at %d was not handed over whole" % f["slot"])
        if before_sample:
            results.expect("stim", 0 <= place < frame["sample"], "the clear lands %d cycles after the take, outside "
                           "the %d cycles up to the ceiling sample" % (place, frame["sample"]))
            results.expect("stim", ceiling == 255 and any(code > frame["slot_ceiling"] for code in codes[1]),
                           "the frame of the slot at %d has no code above the ramp ceiling of %d" % (
                               frame["slot"], frame["slot_ceiling"]))
            results.expect("stim", previous["ceiling"] < 255 and previous["ceiling"] in codes[0],
                           "the frame before the clear has no code clamped to its ceiling of %d" % previous["ceiling"])
        else:
            results.expect("stim", place == frame["sample"], "the clear lands %d cycles after the take, not in "
                           "the cycle of the ceiling sample at %d" % (place, frame["sample"]))
            results.expect("stim", frame["slot_ceiling"] == ceiling < 255 and ceiling in codes[1],
                           "the frame of the slot at %d has no code clamped to its ceiling of %d" % (
                               frame["slot"], ceiling))
            results.expect("stim", following["ceiling"] == 255 and any(code > ceiling for code in codes[2]),
                           "the frame after the clear has no code above the old ceiling of %d" % ceiling)


def level_at(changes, cycle):
    return max(((c, value) for c, value in changes if c <= cycle), default=(0, 0))[1]


def check_clear_order(checker, results):
    """Clears of the lockout in the cycle before a violation and in the slot cycle of a ramp step and of
    a slot that locks the checker. The clear must win over the violation and over the step of the slot."""
    marks = marks_of(checker)
    frames = checker.stim_frames
    lockout = lockout_trace(checker, results)
    violations = [c for c, tag, _ in checker.events if tag == "VIOLATION"]
    ramp_frames = checker.config.field("stim", "ramp_frames")

    writes = [c for c in checker.lockout_clears if c > marks["clear_violation"]]
    taken = [i for i, f in enumerate(frames) if writes and f["take"] <= writes[0]]
    if results.expect("stim", taken and taken[-1] + 1 < len(frames), "no frames taken around the clear written "
                      "after the mark clear_violation"):
        clear = writes[0]
        frame, following = frames[taken[-1]], frames[taken[-1] + 1]
        inside = [v for v in violations if frame["take"] < v < following["slot"]]
        results.figure("clear before a violation: clear written %d cycles after the take of the slot at %d, "
                       "violations %s cycles after the take" % (
                           clear - frame["take"], frame["slot"], [v - frame["take"] for v in inside]))
        results.expect("stim", len(inside) == 1 and inside[0] == clear + 1,
                       "the clear at %d is not in the cycle before the one violation of its frame (%s)" % (
                           clear, inside))
        results.expect("stim", frame["before"][0] == "normal" and following["before"][0] == "normal"
                       and not following["ramp"] and following["ceiling"] == 255,
                       "the model leaves the checker in %s after the clear before the violation" % (
                           following["before"],))
        if lockout is not None:
            raised = [c for c, value in lockout if clear - 1 <= c <= following["take"] + 64 and value]
            results.expect("stim", not level_at(lockout, clear - 1) and not raised,
                           "status_lockout_o high at %s, although the clear came in the cycle before the "
                           "violation" % (raised[:2] or [clear - 1]))

    for name, locks in (("clear_step", False), ("clear_lock", True)):
        writes = [c for c in checker.lockout_clears if c > marks[name]]
        slot = [f for f in frames if writes and f["slot"] == writes[0]]
        if not results.expect("stim", slot, "the clear written after the mark %s is not in a slot cycle" % name):
            continue
        clear, frame = writes[0], slot[0]
        state, j = frame["before"]
        results.figure("clear in the slot cycle (%s): slot at %d finds the checker in %s with j = %d of %d, "
                       "ceiling sampled %d cycles after the take, frame ceiling %d, %d records" % (
                           name, frame["slot"], state, j, ramp_frames, frame["sample"], frame["ceiling"],
                           len(frame["records"])))
        results.expect("stim", state == "ramp" and (j + 1 >= ramp_frames) == locks,
                       "the slot at %d finds the checker in %s with j = %d, so its step does not %s" % (
                           frame["slot"], state, j, "lock it" if locks else "stay in the ramp"))
        results.expect("stim", frame["active"] and frame["records"] and frame["ceiling"] == 255,
                       "the frame of the slot at %d carries no pulse under the ceiling of the normal state"
                       % frame["slot"])
        results.expect("stim", frame["ramp"] != locks and frame["sample"] == (1 if locks else 17),
                       "the slot at %d %s a ceiling computation" % (frame["slot"], "starts" if locks else
                                                                     "does not start"))
        results.expect("stim", len(frame["handoffs"]) == len(frame["records"]) + 1,
                       "the frame of the slot at %d was not handed over whole" % frame["slot"])
        if lockout is not None and frame["handoffs"]:
            first = frame["handoffs"][0][0]
            falls = [c for c, value in lockout if clear - 1 <= c and not value]
            results.expect("stim", level_at(lockout, clear - 1) and falls and falls[0] < first,
                           "status_lockout_o is not high in the cycle before the slot at %d and low by the first handoff "
                           "at %d" % (clear, first))


LATE_BEGIN_WINDOW = 15


def dropped_slot(checker):
    """Slot cycle and frame id of the one drop, or None."""
    slots = {c: int(fields[3]) for c, tag, fields in checker.events if tag == "TICK" and fields[0] == "slot"}
    drops = [cycle - 1 for cycle, request in sorted(checker.linkreq.items()) if request[1]]
    if len(drops) != 1 or drops[0] not in slots:
        return None
    return drops[0], slots[drops[0]]


def dropped_forgets(checker, results):
    """Slot and id of the one drop with the events that forgot the id after it, or None."""
    drop = dropped_slot(checker)
    if not results.expect("frames", drop is not None, "no single drop at a slot with a frame"):
        return None
    slot, dropped = drop
    kinds = [(cycle, kind) for cycle, kind, held in checker.forgets if held == dropped and cycle > slot]
    results.figure("dropped id %d at the slot at %d, forgotten by %s" % (
        dropped, slot, ", ".join("%s at slot + %d" % (kind, cycle - slot) for cycle, kind in kinds) or "nothing"))
    return slot, dropped, kinds


def check_ready(checker, results):
    """Every rise of frame_o.ready, with its id, where the model has one."""
    seen = [(c, int(fields[0])) for c, tag, fields in checker.events if tag == "READY"]
    model_rises = checker.ready_rises
    results.expect("testbench", seen, "no rise of frame_o.ready was logged")
    results.expect("stim", seen == model_rises, "frame_o.ready rises at %s, the model at %s" % (
        [x for x in seen if x not in model_rises][:3], [x for x in model_rises if x not in seen][:3]))


def check_discard(checker, results):
    """The frame dropped at its slot completes under its own id and is discarded."""
    drop = dropped_forgets(checker, results)
    if drop is None:
        return
    slot, dropped, kinds = drop
    results.expect("stim", kinds and kinds[0][1] == "discard",
                   "the dropped frame was not discarded under its own id, so the case was not reached (%s)" % kinds)


def check_late_begin(checker, results):
    """A frame dropped at its slot and begun in wci_stim after the next boundary, so under another id, which
    forgets the dropped id. The frame must become ready and the next slot must take the next frame."""
    drop = dropped_forgets(checker, results)
    if drop is None:
        return
    slot, dropped, kinds = drop
    results.expect("stim", kinds and kinds[0][1] == "other_id",
                   "the dropped frame did not begin under another id, so the case was not reached (%s)" % kinds)
    begin = kinds[0][0] if kinds and kinds[0][1] == "other_id" else None
    boundaries = [c for c, tag, fields in checker.events if tag == "TICK" and fields[0] == "boundary" and c > slot]
    if begin is not None and boundaries:
        results.figure("the dropped frame began %d cycles after the next boundary" % (begin - boundaries[0]))
    # a regular frame begins about 1,200 cycles after its boundary, the delayed one within the 15 cycles
    # between its last channel record and its first map record
    results.expect("testbench", begin is not None and boundaries and 0 < begin - boundaries[0] <= LATE_BEGIN_WINDOW,
                   "the frame under another id did not begin within %d cycles after the next boundary, so it is "
                   "not the delayed frame" % LATE_BEGIN_WINDOW)

    late = [(c, i) for c, i in checker.ready_rises if begin is not None and c > begin][:1]
    in_time = late and boundaries and late[0][0] < checker.slot_after(boundaries[0])
    results.expect("stim", in_time and late[0][1] == (dropped + 1) % 256,
                   "the frame begun under id %d is not ready before its slot (%s)" % ((dropped + 1) % 256, late))

    frames_after = checker.setup.get("frames_after", 0)
    later = sorted((c, int(fields[3])) for c, tag, fields in checker.events
                   if tag == "TICK" and fields[0] == "slot" and fields[1] == "1" and c > slot)
    if frames_after >= 256:
        # the 256th slot after the drop has the dropped id again
        if results.expect("frames", len(later) >= 256, "the run ends %d slots after the drop, before the id %d "
                          "comes back" % (len(later), dropped)):
            cycle, frame_id = later[255]
            take = checker.linkreq.get(cycle + 1, [0, 0])[0]
            results.figure("id %d again at the slot at %d, %d slots after the drop, take %d" % (
                frame_id, cycle, 256, take))
            results.expect("frames", frame_id == dropped and take == 1,
                           "the frame with the dropped id %d at the slot at %d was not taken" % (dropped, cycle))


def check_irq(checker, results):
    """The test's interrupt source was raised while masked, enabled, cleared in IRQ_STATUS and in its unit."""
    name = checker.setup["irq_source"]
    bit = units.Telemetry.IRQ_BITS[name]
    flag = {"image_error": 11, "overflow": 12}[name]
    marks = marks_of(checker)
    events = [c for segment in checker.telemetry_segments + [checker.telemetry]
              for c, source in segment.unit_events if source == name]
    reads = [(c, int(f[0], 16), int(f[1], 16)) for c, tag, f in checker.events if tag == "READ"]
    irq_seen = checker.stats.get("irq", [])

    # a read is logged after its transfer, so the mark of the next step can share its cycle
    def seen(first, last, addr, position, value):
        return any(marks[first] < c <= marks[last] and a == addr and (d >> position) & 1 == value
                   for c, a, d in reads)

    def irq_at(cycle):
        return ([level for c, level in irq_seen if c <= cycle] or [0])[-1]

    irq_status, status = regs.ADDR["IRQ_STATUS"], regs.ADDR["STATUS"]
    results.expect("testbench", any(c < marks["raised"] for c in events), "no %s event before the reads" % name)
    raised = seen("raised", "enabled", irq_status, bit, 1) and seen("raised", "enabled", status, flag, 1)
    results.expect("testbench", raised, "IRQ_STATUS bit %d and STATUS bit %d not read as set" % (bit, flag))
    results.expect("testbench", irq_at(marks["enabled"]) == 0, "irq_o high while the source was masked")
    rises = [c for c, level in irq_seen if level and marks["enabled"] < c < marks["repaired"]]
    results.expect("testbench", rises, "irq_o never rose after the enable")
    # only this source is enabled between the two marks, so irq_o must follow the model to the cycle
    window = [entry for segment in checker.telemetry_segments + [checker.telemetry] for entry in segment.irq_history
              if marks["enabled"] < entry[0] <= marks["repaired"]]
    seen_window = [entry for entry in irq_seen if marks["enabled"] < entry[0] <= marks["repaired"]]
    results.expect("irq", seen_window == window, "irq_o %s, model %s" % (seen_window[:6], window[:6]))
    cleared = seen("repaired", "unit_clear", irq_status, bit, 0) and seen("repaired", "unit_clear", status, flag, 1)
    results.expect("testbench", cleared, "no read with the interrupt cleared and the unit flag still set")
    results.expect("testbench", irq_at(marks["unit_clear"]) == 0, "irq_o high after the clear")
    results.expect("testbench", any(c > marks["unit_clear"] and a == status and not (d >> flag) & 1
                                    for c, a, d in reads), "STATUS bit %d never read as cleared" % flag)
    results.figure("irq %s: %d events, irq_o rose %d times after the enable, %d STATUS and IRQ_STATUS reads" % (
        name, len(events), len(rises), sum(1 for _, a, _ in reads if a in (status, irq_status))))


def close_in_time(seen, model_events, tolerance=64):
    if len(seen) != len(model_events):
        return False
    return all(a[1] == b[1] and abs(a[0] - b[0]) <= tolerance for a, b in zip(seen, model_events))


def check_telemetry_model(checker, results):
    """Telemetry fields, link status events, fault bits and irq_o against the model, across resets."""
    checker.telemetry.expire(checker.end_cycle, checker.config.cfg("link"))
    events, irq_model, fault_model = [], [], []
    failures = 0
    for text in checker.receiver_notes:
        results.fail("testbench", "back telemetry: %s" % text)
    for segment in checker.telemetry_segments + [checker.telemetry]:
        for text in segment.ambiguous:
            results.fail("testbench", "telemetry timing too close to call: %s" % text)
        events += segment.events
        irq_model += [entry for index, entry in enumerate(segment.irq_history) if index or entry[1]]
        fault_model += [entry for index, entry in enumerate(segment.fault_history) if index or entry[1]]
        failures += segment.failures
    seen = checker.stats.get("lstat", [])
    results.expect("telemetry", close_in_time(seen, events), "status events %s, model %s" % (seen[:8], events[:8]))
    irq_seen = checker.stats.get("irq", [])
    results.expect("telemetry", close_in_time(irq_seen, irq_model), "irq_o %s, model %s" % (irq_seen[:8], irq_model[:8]))
    fault_seen = [(c, int(f[0], 16)) for c, tag, f in checker.events if tag == "FAULT"]
    results.expect("telemetry", close_in_time(fault_seen, fault_model),
                   "fault bits %s, model %s" % ([(c, "%x" % v) for c, v in fault_seen[:6]],
                                                [(c, "%x" % v) for c, v in fault_model[:6]]))
    names = [name for _, name in events]
    results.figure("telemetry: %d requests, %d answers, events %s, %d failures, %d irq_o changes, %d fault changes, "
                   "%d register reads checked" % (
                       checker.stats.get("telemetry_requests", 0), checker.stats.get("telemetry_answers", 0),
                       {name: names.count(name) for name in sorted(set(names))}, failures, len(irq_seen),
                       len(fault_seen), checker.stats.get("telemetry_reads", 0)))


def check_random_events(checker, results):
    """Every event that a random run schedules must have taken effect."""
    events = checker.setup["random"]["events"]
    stats = checker.stats
    setups = 1 + events.count("reset")
    commits = sum(1 for _, tag, f in checker.events if tag == "TICK" and f[0] == "boundary" and f[2] == "1")
    meetings = {}
    for segment in checker.telemetry_segments + [checker.telemetry]:
        for name, count in segment.meetings.items():
            meetings[name] = meetings.get(name, 0) + count
    random = checker.setup["random"]
    wanted = {
        "resets": (stats.get("resets", 0), setups, setups),
        "commits": (commits, setups + events.count("commit") + 2 * events.count("violation"), None),
        "image swaps": (stats.get("swaps", 0), setups + events.count("swap"), None),
        "checker violations": (stats.get("violation_events", 0), int("violation" in events), None),
        "telemetry requests on the link": (stats.get("telemetry_requests", 0), 1, None),
        "link status reads": (stats.get("telemetry_reads", 0), 8 * events.count("status"), None),
        "frames cut by a reset": (len(checker.cut_frames), checker.setup["random"].get("resets in a frame", 0), None),
        "answers cut by a reset": (stats.get("answers_cut_by_reset", 0), checker.setup["random"].get("answers_cut", 0),
                                   None),
        "re-requests after a time-out in a slot cycle": (meetings["slot_retry"], random.get("slot_retries", 0), None),
        "host requests after a failure in a slot cycle": (meetings["slot_failure_host"],
                                                          random.get("slot_failures", 0), None),
        "time-outs in a commit cycle": (meetings["commit_timeout"], random.get("commit_timeouts", 0), None),
    }
    for name, (seen, low, high) in wanted.items():
        results.expect("testbench", seen >= low and (high is None or seen <= high),
                       "%d %s, the schedule needs %s%d" % (seen, name, "" if high == low else "at least ", low))
    results.figure("random configuration: events %s, %d commits, %d swaps, %d violations, %d records sent" % (
        events, commits, stats.get("swaps", 0), stats.get("violation_events", 0), stats.get("records_sent", 0)))
    results.figure("telemetry meetings: %d re-requests and %d host requests after a slot time-out, %d time-outs in "
                   "a commit cycle" % (meetings["slot_retry"], meetings["slot_failure_host"],
                                       meetings["commit_timeout"]))
    results.figure("resets: frames cut at %s, %d slots cut, %d with an answer awaited, %d answers cut, time-out %d "
                   "ticks at the end" % (sorted(checker.cut_frames), stats.get("slots_cut_by_reset", 0),
                                         stats.get("answers_awaited_at_reset", 0),
                                         stats.get("answers_cut_by_reset", 0),
                                         checker.config.field("link", "timeout_ticks")))


def check_telemetry(checker, results):
    telemetry = checker.telemetry
    telemetry.expire(checker.end_cycle, checker.config.cfg("link"))
    setup = checker.setup
    for text in telemetry.ambiguous:
        results.fail("testbench", "telemetry timing too close to call: %s" % text)
    seen = checker.stats.get("lstat", [])
    results.expect("telemetry", close_in_time(seen, telemetry.events),
                   "status events %s, model %s" % (seen[:8], telemetry.events[:8]))
    irq_seen = checker.stats.get("irq", [])
    irq_model = [entry for index, entry in enumerate(telemetry.irq_history) if index or entry[1]]
    results.expect("telemetry", close_in_time(irq_seen, irq_model), "irq_o %s, model %s" % (irq_seen[:8], irq_model[:8]))
    fault_seen = [(c, int(f[0], 16)) for c, tag, f in checker.events if tag == "FAULT"]
    fault_model = [entry for index, entry in enumerate(telemetry.fault_history) if index or entry[1]]
    results.expect("telemetry", close_in_time(fault_seen, fault_model),
                   "fault bits %s, model %s" % ([(c, "%x" % v) for c, v in fault_seen[:6]],
                                                [(c, "%x" % v) for c, v in fault_model[:6]]))
    names = [name for _, name in telemetry.events]
    faulted = 0
    for _, value in telemetry.fault_history:
        faulted |= value
    wanted = (1 << setup["open_electrode"]) | (1 << setup["short_electrode"])
    results.expect("telemetry", faulted == wanted, "model faults 0x%x, the case needs 0x%x" % (faulted, wanted))
    results.expect("telemetry", "compliance" in names and names.count("telemetry") >= 1,
                   "no compliance event or no telemetry failure in the model: %s" % names)
    results.expect("telemetry", checker.stats.get("telemetry_reads", 0) >= 2 * (5 + checker.build.electrode_count),
                   "only %d register reads checked" % checker.stats.get("telemetry_reads", 0))
    marks = marks_of(checker)
    electrode = checker.config.map_active["electrode"]
    hop_cycles = 4000 * checker.config.field("ctl", "hop")
    for e in (setup["open_electrode"], setup["short_electrode"]):
        channel = electrode.index(e)
        set_at = next((c for c, value in fault_seen if (value >> e) & 1), None)
        if not results.expect("telemetry", set_at is not None, "electrode %d never faulted" % e):
            continue
        during = [chosen for c, chosen in checker.sel_history if set_at + 2 * hop_cycles < c < marks["clear"]]
        after = [chosen for c, chosen in checker.sel_history if c > marks["clear"] + 2 * hop_cycles]
        results.expect("sel", during and all(channel not in chosen for chosen in during),
                       "channel %d of faulted electrode %d selected in %d of %d frames" % (
                           channel, e, sum(channel in chosen for chosen in during), len(during)))
        results.expect("sel", after and all(channel in chosen for chosen in after),
                       "channel %d not back in every frame after the clear" % channel)
    results.expect("telemetry", not irq_seen or irq_seen[-1][1] == 0, "irq_o still high at the end")
    results.figure("telemetry: %d requests, %d answers, events %s, %d failures, %d register reads checked" % (
        checker.stats.get("telemetry_requests", 0), checker.stats.get("telemetry_answers", 0),
        {name: names.count(name) for name in sorted(set(names))}, telemetry.failures,
        checker.stats.get("telemetry_reads", 0)))


# corner cases

def full_width_vote(checker, images, vector, enabled, compares=None):
    """Vote of the model, which steers by the whole two's complement words, with the compares of its paths."""
    vote = checker.partial_vote(images, vector, enabled)
    if vote is None:
        return None
    if compares is not None:
        build = checker.build
        for tree in range(build.tree_count):
            if not (enabled >> tree) & 1:
                continue
            _, path, _ = model.traverse(images[tree], vector, build.tree_nodes)
            for node in path:
                word = images[tree][node]
                if bin(word).count("1") & 1 or (word >> 30) & 1:
                    break
                index = (word >> 24) & 0x1F
                compares.append((tree, index, model.signed(vector[index], 12), model.signed(word >> 12, 12)))
    return (int(vote["error"]), vote["winner"], vote["bucket"], vote["sums"])


def tree_replay(checker):
    """Images, active image and swap flag replayed from the host log, with one entry per traversal."""
    build = checker.build
    images = [[[None] * build.tree_nodes for _ in range(2)] for _ in range(build.tree_count)]
    enabled = checker.config.field("tree", "tree_enable")
    # a register read shows the state of its decode cycle, before the edge that ends it
    stream = [(c - 2, 0, "READ", f) for c, tag, f in checker.events if tag == "READ"]
    stream += [(c, 1, tag, f) for c, tag, f in checker.events if tag in ("RST", "TICK", "PLANE", "VOTE")]
    stream += [(a[0], 2, "APBW", a) for a in checker.apb if a[1] == "w" and not a[5]]
    stream.sort(key=lambda item: (item[0], item[1]))
    active, pending, traversing = 0, False, False
    planes = []
    frames, swaps, reads = [], [], []
    for cycle, _, tag, fields in stream:
        if tag == "RST":
            active, pending, traversing, planes = 0, False, False, []
        elif tag == "APBW":
            addr, data, strobe = fields[2], fields[3], fields[4]
            if addr == regs.ADDR["CTRL"] and strobe & 1 and data & regs.CTRL_SWAP:
                pending = True
                swaps.append(cycle)
            elif 0x8000 <= addr < 0xC000 and strobe == 0xF:
                word = (addr >> 2) & 0xFFF
                tree, image, node = (word >> 9) & 7, (word >> 8) & 1, word & 0xFF
                if tree < build.tree_count and node < build.tree_nodes:
                    images[tree][image][node] = store_node(data, build)
        elif tag == "TICK" and fields[0] == "boundary":
            if pending and not traversing:
                active ^= 1
                pending = False
        elif tag == "PLANE":
            planes.append(int(fields[2], 16))
            if fields[1] == "1":
                vector = [sum(((bits >> i) & 1) << (len(planes) - 1 - k) for k, bits in enumerate(planes))
                          for i in range(32)]
                compares = []
                votes = [full_width_vote(checker, [images[t][image] for t in range(build.tree_count)], vector,
                                         enabled, compares if image == active else None) for image in (0, 1)]
                frames.append({"plane": cycle, "image": active, "votes": votes, "compares": compares})
                traversing = True
                planes = []
        elif tag == "VOTE":
            traversing = False
            sums_word = int(fields[3], 16)
            seen = (int(fields[0]), int(fields[1]), int(fields[2]),
                    [(sums_word >> (6 * s)) & 0x3F for s in range(build.strategy_count)])
            if frames and "vote" not in frames[-1]:
                frames[-1]["vote"] = seen
                frames[-1]["vote_cycle"] = cycle
        elif tag == "READ" and int(fields[0], 16) == regs.ADDR["STATUS"]:
            reads.append((cycle, int(fields[1], 16), active, pending))
    return {"frames": [f for f in frames if "vote" in f], "swaps": swaps, "reads": reads}


def check_swap_traversal(checker, results):
    replay = tree_replay(checker)
    marks = marks_of(checker)
    frames = [f for f in replay["frames"] if f["plane"] > marks["trees"]]
    for frame in frames:
        own, other = frame["votes"][frame["image"]], frame["votes"][1 - frame["image"]]
        if not results.expect("tree", own is not None and other is not None and own != other,
                              "frame at %d: images do not give two distinct votes (%s, %s)" % (
                                  frame["plane"], frame["votes"][0], frame["votes"][1])):
            continue
        results.expect("tree", frame["vote"] == own, "frame at %d votes %s, its image %d gives %s, image %d gives %s" % (
            frame["plane"], frame["vote"], frame["image"], own, 1 - frame["image"], other))
    timed = [s for s in replay["swaps"] if s > marks["swap_0"]]
    results.expect("testbench", len(timed) == len([m for m in marks if m.startswith("swap_")]),
                   "%d timed swap requests logged" % len(timed))
    offsets = []
    for swap in timed:
        inside = [i for i, f in enumerate(frames) if f["plane"] < swap <= f["vote_cycle"]]
        if not results.expect("testbench", inside, "swap request at %d falls outside every traversal" % swap):
            continue
        index = inside[0]
        frame = frames[index]
        offsets.append((swap - frame["plane"], frame["vote_cycle"] - frame["plane"]))
        old = frame["image"]
        results.expect("tree", frame["vote"] == frame["votes"][old],
                       "frame traversing at the swap request %d votes %s, the old image gives %s" % (
                           swap, frame["vote"], frame["votes"][old]))
        if not results.expect("testbench", index + 1 < len(frames), "no frame after the swap request at %d" % swap):
            continue
        following = frames[index + 1]
        results.expect("tree", following["image"] == 1 - old and following["vote"] == following["votes"][1 - old],
                       "first frame after the swap request at %d votes %s, the new image gives %s" % (
                           swap, following["vote"], following["votes"][1 - old]))
    reads = [r for r in replay["reads"] if r[0] > marks["trees"]]
    for cycle, data, active, pending in reads:
        results.expect("tree", ((data >> 10) & 1, (data >> 9) & 1) == (active, int(pending)),
                       "STATUS decoded at %d shows active image %d, swap pending %d, model %d %d" % (
                           cycle, (data >> 10) & 1, (data >> 9) & 1, active, pending))
    results.expect("testbench", any(pending for _, _, _, pending in reads), "no STATUS read saw the swap pending")
    results.figure("swap mid-traversal: %d frames, each voting from one whole image, requests at cycles %s of "
                   "traversals %s cycles long, %d STATUS reads" % (
                       len(frames), [o for o, _ in offsets], [w for _, w in offsets], len(reads)))


def check_threshold_equal(checker, results):
    replay = tree_replay(checker)
    marks = marks_of(checker)
    frames = [f for f in replay["frames"] if f["plane"] > marks["trees"]]
    equal_frames = 0
    negative, positive = set(), set()
    compares = 0
    for frame in frames:
        own = frame["votes"][frame["image"]]
        if not results.expect("tree", own is not None, "frame at %d reaches an unwritten node" % frame["plane"]):
            continue
        results.expect("tree", frame["vote"] == own, "frame at %d votes %s, full-width compare gives %s" % (
            frame["plane"], frame["vote"], own))
        for _, _, feature, threshold in frame["compares"]:
            serial = model.bit_serial_le(feature & 0xFFF, threshold & 0xFFF)
            results.expect("tree", serial == (feature <= threshold),
                           "bit-serial model %d <= %d gives %s" % (feature, threshold, serial))
        compares += len(frame["compares"])
        if frame["compares"] and all(f == t for _, _, f, t in frame["compares"]):
            equal_frames += 1
            negative.update((i, f) for _, i, f, _ in frame["compares"] if f < 0)
            positive.update((i, f) for _, i, f, _ in frame["compares"] if f > 0)
    results.figure("threshold equal: %d of %d frames with every compare equal in all 12 bits, %d compares, "
                   "negative features %s, positive features %s" % (
                       equal_frames, len(frames), compares, sorted(negative), sorted(positive)))
    results.expect("testbench", equal_frames >= 3, "only %d frames with every feature equal to its threshold" % equal_frames)
    results.expect("testbench", negative and positive, "equal compares did not cover both signs")


def check_dwell_flip(checker, results):
    cfg = checker.config.cfg("arb")
    dwell = max(cfg["dwell_frames"], cfg["crossfade_frames"])
    boundaries = [(c, f) for c, tag, f in checker.events if tag == "TICK" and f[0] == "boundary"]
    commits = [c for c, f in boundaries if f[2] == "1"]
    starts = [c for c, f in boundaries if f[1] == "1"]
    if not results.expect("testbench", starts and commits and commits[-1] <= starts[0],
                          "the arbiter registers were not fixed before the first frame"):
        return
    arb = units.Arbiter(checker.build.strategy_count)
    rows = []
    seen = {}
    frame = -1
    for cycle, tag, fields in checker.events:
        if tag == "TICK" and fields[0] == "boundary" and fields[1] == "1":
            arb.frame_start(cfg)
            frame += 1
        elif tag == "VOTE":
            error, winner, bucket = int(fields[0]), int(fields[1]), int(fields[2])
            sums = [(int(fields[3], 16) >> (6 * s)) & 0x3F for s in range(checker.build.strategy_count)]
            results.expect("tree", error == 0, "error vote at %d" % cycle)
            tree_request = winner != arb.active and sums[winner] >= sums[arb.active] + cfg["margin"]
            row = {"cycle": cycle, "frame": frame, "request": winner if tree_request else None, "held": arb.held,
                   "tokens": arb.tokens[bucket]}
            arb.vote({"error": error, "winner": winner, "bucket": bucket, "sums": sums}, cfg, False)
            row["switch"] = arb.pending is not None
            rows.append(row)
        elif tag == "STRATEGY":
            seen[frame] = int(fields[0])
    # the swaps stop at the mark, so later votes no longer flip
    flipping = [r for r in rows if r["cycle"] < marks_of(checker)["flip_end"]]
    window = [r for r in flipping if r["held"] >= dwell or r["switch"]]
    window = flipping[flipping.index(window[0]):] if window else []
    for before, after in zip(window, window[1:]):
        results.expect("testbench", before["request"] != after["request"],
                       "request %s in frames %d and %d, not flipping" % (after["request"], before["frame"], after["frame"]))
    empty = [r for r in window if r["request"] is not None and r["held"] >= dwell and r["tokens"] == 0]
    at_dwell = [r for r in empty if r["held"] == dwell]
    model_switches = {r["frame"] + 1: r["request"] for r in rows if r["switch"]}
    for r in empty:
        results.expect("arb", not r["switch"], "model switches without a token in frame %d" % r["frame"])
    for r in window:
        if r["request"] is not None and r["held"] >= dwell and r["tokens"] >= 1:
            results.expect("arb", r["switch"], "model keeps the strategy with a token in frame %d" % r["frame"])
    frames = sorted(seen)
    seen_switches = {f: seen[f] for prev, f in zip(frames, frames[1:]) if seen[f] != seen[prev]}
    results.expect("arb", seen_switches == model_switches, "strategy switches at frames %s, model %s" % (
        seen_switches, model_switches))
    results.figure("dwell flip: %d votes past the dwell of %d frames with a request and an empty bucket (%d at the "
                   "dwell boundary), switches at frames %s on the first token" % (
                       len(empty), dwell, len(at_dwell), model_switches))
    results.expect("testbench", len(empty) >= 10 and at_dwell, "too few flipping requests at the dwell with an empty "
                   "bucket (%d, %d at the boundary)" % (len(empty), len(at_dwell)))
    results.expect("testbench", len(model_switches) >= 2, "the token phase switched %d times" % len(model_switches))


# Washoe-CI interface specification, section Frames, drops and keepalives
RESET_GAP_TICKS = 232
RESET_GAP_MARGIN_TICKS = 1


def reset_edges(checker):
    lows = [c for c, tag, f in checker.events if tag == "RST" and f[0] == "0"]
    releases = [c for c, tag, f in checker.events if tag == "RST" and f[0] == "1"]
    return lows, releases


def frame_pulses(start, hop, records):
    """Frame end, pulse start and pulse end in cycles for the records (electrode, width, gap, code, offset)
    of a frame whose first bit is in cycle start."""
    end = start + 32 * (48 + 40 * len(records))
    epoch = start + 32 * 125 * hop
    return [(start, end, epoch + 32 * offset, epoch + 32 * (offset + 2 * width + gap))
            for _, width, gap, _, offset in records]


def link_pulses(checker):
    pulses = []
    for start, frame in sorted(checker.frames.items()):
        pulses += frame_pulses(start, frame["hop"], frame["records"])
    return pulses


def model_pulses(checker):
    """Pulses of the frames that the scheduler model gives for every take, sent whole from the cycle after
    the slot. Records skipped for a fault are not taken out."""
    pulses = []
    for frame in checker.stim_frames:
        records = [record[2:] for record in frame["records"] if record[1]]
        pulses += frame_pulses(frame["take"], frame["hop"], records)
    return pulses


def reset_gaps(pulses, lows, releases):
    """For every reset with pulses received on both sides: the reset, the latest end of a pulse whose frame
    ended before the reset fell and the first start of a pulse received after the release, up to the next
    reset. The reset falls in the cycle before the one logged."""
    gaps = []
    for low in lows:
        release = min((c for c in releases if c > low), default=None)
        following = min((c for c in lows if c > low), default=None)
        if release is None:
            continue
        before = [p[3] for p in pulses if p[1] < low]
        after = [p[2] for p in pulses if p[0] > release and (following is None or p[1] < following)]
        if before and after:
            gaps.append((low, max(before), min(after)))
    return gaps


def check_reset_holdoff(checker, results):
    """The first pulse after a reset must start within the margin above the bound, at the model's time."""
    lows, releases = reset_edges(checker)
    seen = {gap[0]: gap for gap in reset_gaps(link_pulses(checker), lows, releases)}
    expected = {gap[0]: gap for gap in reset_gaps(model_pulses(checker), lows, releases)}
    bound = 32 * RESET_GAP_TICKS
    limit = bound + 32 * RESET_GAP_MARGIN_TICKS
    results.expect("testbench", seen, "no reset with received pulses on both sides")

    # the model frames start at the logged slots, so each slot must lie 75 ticks after its boundary
    boundaries = [c for c, tag, f in checker.events if tag == "TICK" and f[0] == "boundary"]
    for frame in checker.stim_frames:
        boundary = max((c for c in boundaries if c < frame["slot"]), default=None)
        results.expect("timebase", boundary is not None and frame["slot"] == checker.slot_after(boundary),
                       "slot at %d, boundary at %s" % (frame["slot"], boundary))
    for low in sorted(set(seen) | set(expected)):
        results.expect("stim", seen.get(low) == expected.get(low),
                       "reset at %d: last pulse end and first pulse start %s, model %s" % (
                           low, seen.get(low, (None,) * 3)[1:], expected.get(low, (None,) * 3)[1:]))
        if low not in seen:
            continue
        _, end, start = seen[low]
        results.expect("implant", start - end >= bound, "reset at %d: first pulse %d cycles after the last "
                       "one before it, below %d" % (low, start - end, bound))
        results.expect("testbench", start - end < limit, "reset at %d: first pulse %d cycles after the last "
                       "one before it, not below %d, so the test no longer reaches its case" % (
                           low, start - end, limit))
        results.figure("reset at %d: the first pulse after it starts %d cycles (%.2f ticks) after the end of the "
                       "last pulse before it, bound %d ticks, margin %d tick" % (
                           low, start - end, (start - end) / 32, RESET_GAP_TICKS, RESET_GAP_MARGIN_TICKS))


def check_reset_corner(checker, results):
    lows, releases = reset_edges(checker)
    pulses = link_pulses(checker)
    cases = []
    for low in lows:
        release = min((c for c in releases if c > low), default=None)
        if not results.expect("resets", release is not None, "reset at %d never released" % low):
            continue
        first = min((a for a in checker.apb if a[0] > release), default=None)
        results.expect("resets", first is not None and first[0] == release + 2 and not first[5],
                       "first transfer after the release at %d: %s, expected a register access completing at %d" % (
                           release, first, release + 2))
        due = [pulse for sent, _, pulse, _ in pulses if sent < low < pulse]
        results.expect("resets", due, "reset at %d falls while no received pulse is due" % low)
        cases.append((low, len(due)))
    results.figure("reset during stimulation: resets at %s with pulses still due at the implant, each followed by a "
                   "transfer decoded in the first cycle after the release" % cases)
    gaps = [(low, round((start - end) / 32, 2)) for low, end, start in reset_gaps(pulses, lows, releases)]
    results.figure("first pulse after each reset, in ticks after the end of the last pulse before it: %s" % gaps)


UNIT_ORDER = ["u_pdm", "u_fe", "u_fft", "u_env", "u_feat", "u_tree", "u_arb", "u_sel", "u_map", "u_stim", "u_link",
              "u_bil", "u_aco"]
HISTORY_ROW = re.compile(r"u_fft\.u_history\.u_ram\.g_flops\.g_row\[\d+\]\.u_row_gate")
LINE_PUSHES = {re.compile(r"u_pdm\.g_mic\[\d+\]\.u_hb1\.u_line_gate"): 4,
               re.compile(r"u_pdm\.g_mic\[\d+\]\.u_hb2\.u_line_gate"): 2}


def gate_snapshots(checker, results):
    """Edge counts of every clock gate of the processor, at each mark and at the end of the log."""
    snapshots = []
    for cycle, tag, fields in checker.events:
        if tag != "GATES":
            continue
        counts = {}
        for field in fields:
            name, _, value = field.partition("=")
            if not results.expect("activity", name.endswith(".u_edge_probe") and value.isdigit(),
                                  "unparsed GATES field %r at %d" % (field[:80], cycle)):
                continue
            counts[name[:-len(".u_edge_probe")]] = int(value)
        snapshots.append((cycle, counts))
    return snapshots


def gate_window(checker, results, first, last):
    """Edges of every gate between the GATES lines logged at two marks."""
    marks = marks_of(checker)
    start, end = marks.get(first), marks.get(last)
    snapshots = [s for s in gate_snapshots(checker, results)
                 if start is not None and end is not None and start <= s[0] <= end]
    if not results.expect("activity", len(snapshots) >= 2, "no GATES lines at the marks %s and %s" % (first, last)):
        return None
    (begin, before), (finish, after) = snapshots[0], snapshots[-1]
    results.expect("activity", set(before) == set(after), "the gates of the GATES lines at %d and %d differ" % (
        begin, finish))
    return begin, finish, {name: after[name] - before[name] for name in after if name in before}


def match_gates(edges, gate_bits, results):
    """Every gate of the netlist has a counter and every counter a gate of the netlist."""
    for name in sorted(set(gate_bits) - set(edges)):
        results.fail("activity", "gate %s of the netlist has no edge counter" % name)
    for name in sorted(set(edges) - set(gate_bits)):
        results.fail("activity", "edge counter %s has no gate in the netlist" % name)


def quiet_gate_faults(edges, samples):
    """Gates off the unit clocks that a window without writes or commits must not clock, by name."""
    faults = []
    history = {name: count for name, count in edges.items() if HISTORY_ROW.fullmatch(name)}
    if history:
        if sum(history.values()) != samples:
            faults.append("the history rows took %d edges for %d samples" % (sum(history.values()), samples))
        if max(history.values()) - min(history.values()) > 1:
            faults.append("history rows between %d and %d edges, the ring writes them in turn" % (
                min(history.values()), max(history.values())))
    for name, count in sorted(edges.items()):
        if name.startswith("g_unit_gate[") or name in history:
            continue
        pushes = [ratio for pattern, ratio in LINE_PUSHES.items() if pattern.fullmatch(name)]
        if pushes:
            if abs(count - pushes[0] * samples) > pushes[0]:
                faults.append("%s took %d edges for %d samples, %d per sample expected" % (
                    name, count, samples, pushes[0]))
        elif count:
            faults.append("%s took %d edges" % (name, count))
    return faults


def probed_activity(checker, results, begin, finish, edges):
    """Enabled flop-cycles over all flop-cycles, each flop at the edges of the gate that clocks it."""
    ungated, gate_bits = yosys_gate_flops(checker.build_name, checker.folder)
    match_gates(edges, gate_bits, results)
    cycles = finish - begin
    total = ungated + sum(gate_bits.values())
    enabled = ungated * cycles + sum(bits * edges.get(name, 0) for name, bits in gate_bits.items())
    behind_rows = sum(bits for name, bits in gate_bits.items() if not name.startswith("g_unit_gate["))
    return enabled / (total * cycles), total, behind_rows, len(gate_bits)


def samples_between(checker, begin, finish):
    return sum(1 for c, tag, f in checker.events if tag == "SAMPLE" and begin <= c < finish)


def check_activity(checker, results):
    marks = marks_of(checker)
    edges = [(cycle, [int(x) for x in fields]) for cycle, tag, fields in checker.events if tag == "EDGES"]
    start, end = marks.get("activity_start"), marks.get("activity_end")
    window = [e for e in edges if start is not None and end is not None and start <= e[0] <= end]
    if not results.expect("activity", len(window) >= 2, "no activity window"):
        return
    writes = [a for a in checker.apb if a[1] == "w" and start <= a[0] <= end]
    results.expect("activity", not writes, "host writes inside the activity window")
    commits = [c for c, tag, f in checker.events if tag == "TICK" and f[0] == "boundary" and f[2] == "1"
               and start <= c <= end]
    results.expect("activity", not commits, "commits inside the activity window")
    cycles = window[-1][0] - window[0][0]
    order = UNIT_ORDER
    widths = {len(fields) for _, fields in window}
    if not results.expect("activity", widths == {len(order)}, "edge lines with %s unit counts, the check needs %d" % (
            sorted(widths), len(order))):
        return
    counts = [window[-1][1][u] - window[0][1][u] for u in range(len(order))]

    # role word of the BIL block, off from reset until written
    role_address = regs.REG_BLOCK_BASE + 12 * regs.REG_BLOCK_STRIDE
    bil_edges = counts[order.index("u_bil")]
    if not any(a[1] == "w" and a[2] == role_address for a in checker.apb):
        results.expect("activity", bil_edges == 0, "wci_bil clocked %d times in the window with its role off" % bil_edges)

    # the acoustic output gets no clock edge unless it is enabled
    aco_edges = counts[order.index("u_aco")]
    if "aco" not in checker.setup["checks"]:
        results.expect("activity", aco_edges == 0, "wci_aco clocked %d times in the window, never enabled" % aco_edges)

    # every gate at its own edges
    probed = gate_window(checker, results, "activity_start", "activity_end")
    if probed is None:
        return
    begin, finish, gate_edges = probed
    samples = samples_between(checker, begin, finish)
    for fault in quiet_gate_faults(gate_edges, samples):
        results.fail("activity", "%s in the activity window, which has no write or commit" % fault)
    low, total, behind_rows, gate_count = probed_activity(checker, results, begin, finish, gate_edges)
    results.figure("activity: %.2f %% of %d flops over %.1f ms, probed at the edges of %d clock gates (%d flops "
                   "behind row or table gates, %d samples in the window)" % (
                       100 * low, total, (finish - begin) / 64000, gate_count, behind_rows, samples))
    results.figure("activity: unit clock edges per 1000 cycles %s" % {
        order[u][2:]: round(1000.0 * counts[u] / cycles, 1) for u in range(len(order))})
    results.expect("activity", low <= 0.08, "activity %.2f %% above 8 %%" % (100 * low))

    # workload
    periods = {(checker.config.cfg("stim")["period"] >> (16 * s)) & 0xFFFF for s in range(8)}
    sent = {c: f for c, f in checker.frames.items() if window[0][0] <= c <= window[-1][0] and f["type"] == 1}
    select = checker.setup["select"]
    rate = sum(len(f["records"]) for f in sent.values()) * 64e6 / cycles / select
    programmed = ", ".join("%.0f" % (32e6 / p) for p in sorted(periods))

    # a channel that enters the selection restarts at its stagger, so short stays raise the rate per selected channel
    boundaries = sorted(checker.map_history)
    chosen = [checker.map_history[max(b for b in boundaries if b < c)] for c in sorted(sent)]
    entries = sum(len(now - before) for before, now in zip(chosen, chosen[1:]))
    results.figure("activity: %d of %d channels selected, %.0f pulses per second per selected channel against %s "
                   "programmed (period %s), %d entries into the selection over %d frames" % (
                       select, checker.build.channel_count, rate, programmed, ", ".join(map(str, sorted(periods))),
                       entries, len(sent)))
    results.expect("activity", periods == {35556}, "pulse periods %s, the workload needs 35556 (900 pps)" % periods)


ELECTRODE_MAP_BASE = 0x3000 + 4 * 0x140


def check_gate_writes(checker, results):
    """Each electrode map write between the marks clocks its own row gate once and no other table gate."""
    written = {}
    inside = False
    for words in (line.split() for line in open(os.path.join(checker.folder, "program.txt"))):
        if words[:1] == ["mark"]:
            inside = words[1:2] == ["gates_start"] or (inside and words[1:2] != ["gates_end"])
        elif inside and words[:1] == ["write"]:
            written[int(words[1], 16)] = written.get(int(words[1], 16), 0) + 1
    if not results.expect("activity", written, "the program writes nothing between gates_start and gates_end"):
        return
    expected = {}
    for address, count in sorted(written.items()):
        row = (address - ELECTRODE_MAP_BASE) // 4
        if results.expect("activity", address % 4 == 0 and 0 <= row < checker.build.channel_count,
                          "write to %04x, which the check maps to no row gate" % address):
            expected["u_map.u_table.g_electrode[%d].u_row_gate" % row] = count
    probed = gate_window(checker, results, "gates_start", "gates_end")
    if probed is None:
        return
    begin, finish, edges = probed
    commits = [c for c, tag, f in checker.events if tag == "TICK" and f[0] == "boundary" and f[2] == "1"
               and begin <= c <= finish]
    results.expect("activity", not commits, "commits between gates_start and gates_end")
    _, gate_bits = yosys_gate_flops(checker.build_name, checker.folder)
    match_gates(edges, gate_bits, results)
    for name, count in sorted(expected.items()):
        results.expect("activity", edges.get(name) == count, "%s took %s edges for %d writes" % (
            name, edges.get(name), count))
    others = {name: count for name, count in edges.items() if name not in expected}
    for fault in quiet_gate_faults(others, samples_between(checker, begin, finish)):
        results.fail("activity", "%s in a window whose only writes go to %s" % (fault, sorted(expected)))
    results.figure("row write: %s edges at the written rows for %s writes, %d other electrode map rows at %s edges" % (
        [edges.get(name) for name in sorted(expected)], [expected[name] for name in sorted(expected)],
        sum(1 for name in others if ".g_electrode[" in name),
        sorted({count for name, count in others.items() if ".g_electrode[" in name})))


def yosys_gate_flops(build, folder):
    """Flop bits on the ungated clock and behind each clock gate instance, after proc and flatten."""
    dump = os.path.abspath(os.path.join(folder, "flops.txt"))
    if os.path.exists(dump):
        os.remove(dump)
    script = ("read_slang -D SYNTHESIS -f rtl/wci_%s.f dv/lib/RM_IHPSG13_1P_256x16_c2_bm_bist.sv "
              "dv/lib/RM_IHPSG13_1P_256x48_c2_bm_bist.sv dv/lib/RM_IHPSG13_1P_512x32_c2_bm_bist.sv "
              "--top wci_top; hierarchy -top wci_top; proc; flatten; "
              "opt_clean; tee -q -o %s dump t:$*dff* t:$dlatch t:$and" % (build, dump))
    run = subprocess.run(["yosys", "-q", "-p", script], cwd=regs.ROOT, capture_output=True, text=True,
                         env=dict(os.environ, TMPDIR="/tmp"))
    if run.returncode != 0 or not os.path.exists(dump):
        raise RuntimeError("yosys flop count failed: %s" % (run.stderr.strip()[-300:] or run.returncode))
    cells = []
    cell = None
    for line in open(dump):
        words = line.split()
        if words[:1] == ["cell"]:
            cell = {"type": words[1], "name": words[2], "width": 1, "ports": {}}
        elif cell is not None and words[:2] == ["parameter", "\\WIDTH"]:
            cell["width"] = int(words[2])
        elif cell is not None and words[:1] == ["connect"]:
            cell["ports"][words[1].lstrip("\\")] = " ".join(words[2:]).lstrip("\\")
        elif cell is not None and words == ["end"]:
            cells.append(cell)
            cell = None

    # The wrapper flattens to a latch named enable_latched and an AND with the clock, whose output is the
    # gated net. The slang frontend flattens while reading, so no gate cell is left to look for.
    latched = {}
    for cell in cells:
        if cell["type"] == "$dlatch":
            net = cell["ports"].get("Q", "")
            if not net.endswith(".enable_latched"):
                raise RuntimeError("latch %s outside a clock gate wrapper drives %s" % (cell["name"], net))
            latched[net] = net[:-len(".enable_latched")]
    clock_of = {}
    for cell in cells:
        if cell["type"] == "$and":
            inputs = [cell["ports"].get("A"), cell["ports"].get("B")]
            gate = [latched[net] for net in inputs if net in latched]
            if gate:
                clock_of[cell["ports"]["Y"]] = gate[0]
    if set(clock_of.values()) != set(latched.values()):
        raise RuntimeError("clock gates without an output net: %s" % sorted(set(latched.values()) - set(clock_of.values())))

    ungated = 0
    gate_bits = {gate: 0 for gate in latched.values()}
    for cell in cells:
        if "dff" not in cell["type"]:
            continue
        clock = cell["ports"].get("CLK")
        if clock == "clk_i":
            ungated += cell["width"]
        elif clock in clock_of:
            gate_bits[clock_of[clock]] += cell["width"]
        else:
            raise RuntimeError("flop %s on clock %s, which is neither clk_i nor a gate output" % (cell["name"], clock))
    if not ungated or not gate_bits:
        raise RuntimeError("yosys gave no flop counts")
    return ungated, gate_bits


UNIT_NAMES = ["pdm", "fe", "fft", "env", "feat", "tree", "arb", "sel", "map", "stim", "link", "bil", "aco"]


def attribute_host_errors(checker, results):
    """Names the unit behind every APB error the program did not expect."""
    program = [line.split() for line in open(os.path.join(checker.folder, "program.txt"))]
    expected = {}
    for words in program:
        if words and words[0] in ("write", "read"):
            expected.setdefault(int(words[1], 16), []).append(int(words[-1]) if len(words) > 4 else 0)
    acks = [(c, int(f[0]), int(f[3])) for c, tag, f in checker.events if tag == "CFG"]
    summary = {}
    for cycle, kind, addr, data, strobe, error, _ in checker.apb:
        if not error or 1 in expected.get(addr, [0]):
            continue
        owner = "wci_ctl"
        for ack_cycle, unit, unit_error in acks:
            if cycle - 8 <= ack_cycle <= cycle and unit_error:
                owner = "wci_" + UNIT_NAMES[unit]
        key = (owner, "%x000" % (addr >> 12), kind)
        summary[key] = summary.get(key, 0) + 1
    for (owner, region, kind), count in sorted(summary.items()):
        results.fail("host", "%d unexpected PSLVERR on %s to region 0x%s, answered by %s" % (count, "writes" if kind == "w" else "reads", region, owner))


# wait states of an access to region 0x6 that reaches the bus in the small build, which has no owner for it
SMALL_ACO_REGION_WAITS = 1


def check_aco_region(checker, results):
    """Every access to region 0x6 of the small build that reaches the bus ends with PSLVERR after one
    wait state. A write with a partial strobe never reaches the bus and is left out."""
    accesses = [a for a in checker.apb if a[2] >> 12 == regs.ACO_TABLE >> 12 and (a[1] == "r" or a[4] == 0xF)]
    if not results.expect("testbench", checker.build_name == "small" and accesses,
                          "no access to region 0x6 in a small build to check"):
        return
    for cycle, kind, addr, data, strobe, error, waits in accesses:
        results.expect("host", error == 1 and waits == SMALL_ACO_REGION_WAITS,
                       "%s 0x%04x ending at %d: pslverr %d after %d wait states, expected pslverr 1 after %d" % (
                           "write" if kind == "w" else "read", addr, cycle, error, waits, SMALL_ACO_REGION_WAITS))
    results.figure("region 0x6: %d accesses, wait states %s" % (len(accesses), sorted({a[6] for a in accesses})))


def scan_simulation_log(path, results):
    """RTL assertions and testbench errors in the simulation log are failures of their owners."""
    if not os.path.exists(path):
        results.fail("testbench", "no simulation log")
        return
    finished = False
    for line in open(path, errors="replace"):
        if "Assertion failed in" in line and "in wci_tb.u_dut" in line:
            where = line.split("Assertion failed in")[1].split(":")[0].strip()
            unit = next((part[2:] for part in where.split(".") if part.startswith("u_") and part != "u_dut"), "top")
            results.fail("assert_" + unit, line.strip()[:200])
        elif line.startswith("ERROR"):
            stage = "implant" if "implant:" in line else "aco" if "rcv:" in line else "host"
            results.fail(stage, line.strip()[:200])
        elif line.startswith("PASS simulation") or line.startswith("FAIL simulation"):
            finished = True
    if not finished:
        results.fail("testbench", "simulation did not reach its end")


def check_dropped_frames(checker, results):
    """The implant drops exactly the frames that the trace check found cut by a reset."""
    confirmed = set(checker.cut_frames.values())
    for start in sorted(set(checker.dropped) - confirmed):
        results.fail("link", "the implant dropped a frame starting at %d that the model does not expect cut" % start)
    for start in sorted(confirmed - set(checker.dropped)):
        results.fail("testbench", "the frame starting at %d was cut by a reset but not dropped by the implant" % start)
    if checker.dropped:
        results.figure("frames cut by reset: %d dropped by the implant, after %s bits" % (
            len(checker.dropped), sorted(checker.dropped.values())))


def check_receiver_idle(checker, results):
    """A test that never enables the acoustic output sees both receiver pins low at every PDM tick."""
    path = os.path.join(checker.folder, "rcv.log")
    if not results.expect("testbench", os.path.exists(path), "no receiver log"):
        return
    ticks, high = 0, []
    for line in open(path):
        parts = line.split()
        if len(parts) >= 5 and parts[1] == "T":
            ticks += int(parts[2])
            if int(parts[3], 16) or int(parts[4], 16):
                high.append(int(parts[0]))
    results.expect("aco", ticks > 0 and not high, "%d PDM ticks, receiver pins high in the group at %s, but the test "
                   "never enables the acoustic output" % (ticks, high[:3]))


def main():
    test, build, folder, status = sys.argv[1], sys.argv[2], sys.argv[3], int(sys.argv[4])
    results = Results()
    scan_simulation_log(os.path.join(folder, "sim.log"), results)
    checker = None
    try:
        checker = Checker(test, build, folder, results)
        checker.build_name = build
        checker.run()
        check_dropped_frames(checker, results)
        attribute_host_errors(checker, results)
        checks = checker.setup["checks"]
        stats = checker.stats
        print("STATS %s" % {k: v for k, v in stats.items() if not isinstance(v, list)})
        results.expect("frames", stats.get("frames", 0) > 0, "no analysis frame")
        if "chain" in checks:
            for name in ("fft_frames", "env_frames", "feat_frames", "tree_frames", "strategy_checked", "sel_records",
                         "map_records", "pulse_records"):
                results.expect("testbench", stats.get(name, 0) > 0, "no %s checked" % name)
        if "no_drop" in checks:
            results.expect("frames", stats.get("drops", 0) == 0, "%d drops" % stats.get("drops", 0))
        if "records" in checks:
            results.expect("stim", stats.get("records_sent", 0) > 0, "no pulse record reached the link")
        if "accuracy" in checks:
            check_accuracy(checker, results)
        if "latency" in checks:
            check_latency(checker, results)
        if "crossfade_latency" in checks:
            check_crossfade_latency(checker, results)
        if "sleep" in checks:
            check_sleep(checker, results)
        if "activity" in checks:
            check_activity(checker, results)
        if "gate_writes" in checks:
            check_gate_writes(checker, results)
        if "chain" in checks:
            check_decimator(checker, results)
            check_accessory(checker, results)
        if "full_windows" in checks:
            check_full_windows(checker, results)
        if "lockout" in checks:
            check_lockout(checker, results)
        if "refire" in checks:
            check_refire(checker, results)
        if "fault_skip" in checks:
            check_fault_skip(checker, results)
        if "zc" in checks:
            check_zc(checker, results)
        if "telemetry" in checks:
            check_telemetry(checker, results)
        if "telemetry_model" in checks:
            check_telemetry_model(checker, results)
        if "random_events" in checks:
            check_random_events(checker, results)
        if "swap_traversal" in checks:
            check_swap_traversal(checker, results)
        if "threshold_equal" in checks:
            check_threshold_equal(checker, results)
        if "dwell_flip" in checks:
            check_dwell_flip(checker, results)
        if "irq" in checks:
            check_irq(checker, results)
        if "aco_region" in checks:
            check_aco_region(checker, results)
        if "backlog" in checks:
            check_backlog(checker, results)
        if "record_timing" in checks:
            check_record_timing(checker, results)
        if "kept_interval" in checks:
            check_kept_interval(checker, results)
        if "clear_ramp" in checks:
            check_clear_ramp(checker, results)
        if "clear_take" in checks:
            check_clear_take(checker, results)
        if "clear_order" in checks:
            check_clear_order(checker, results)
        if "late_begin" in checks:
            check_late_begin(checker, results)
        if "discard" in checks:
            check_discard(checker, results)
        if "ready" in checks:
            check_ready(checker, results)
        if "no_violation" in checks:
            results.expect("stim", stats.get("violation_events", 0) == 0, "%d checker violations" % stats.get("violation_events", 0))
        if "aco" in checks:
            import check_aco
            check_aco.check_aco(checker, results)
        else:
            check_receiver_idle(checker, results)
        known = {"chain", "no_drop", "records", "accuracy", "latency", "sleep", "activity", "drops", "resets",
                 "full_windows", "lockout", "refire", "fault_skip", "no_violation", "zc", "crossfade_latency",
                 "telemetry", "telemetry_model", "random_events", "swap_traversal", "threshold_equal", "dwell_flip", "irq",
                 "backlog", "record_timing", "clear_ramp", "hop_backlog", "worst_frame",
                 "kept_interval", "clear_take", "clear_order", "late_begin", "discard", "ready", "gate_writes",
                 "aco", "aco_region", "reset_holdoff"}
        for name in checks:
            results.expect("testbench", name in known, "check %s is not implemented" % name)
        if "drops" in checks:
            results.expect("frames", stats.get("drops", 0) == 1, "%d drops, expected exactly the forced one" % stats.get("drops", 0))
        if "resets" in checks:
            results.expect("resets", stats.get("resets", 0) >= 2, "only %d resets seen" % stats.get("resets", 0))
            check_reset_corner(checker, results)
        if "reset_holdoff" in checks:
            check_reset_holdoff(checker, results)
    except Exception as error:  # a crash of the checker is a failure
        import traceback
        traceback.print_exc()
        results.fail("testbench", "checker crashed: %s" % error)
    if status != 0:
        results.fail("testbench", "simulation exited with status %d" % status)
    for stage, messages in sorted(results.failures.items()):
        print("FAIL %s (%s): %d mismatches" % (stage, UNIT_OF_STAGE.get(stage, stage), len(messages)))
    if results.failures:
        print("FAIL test-top-%s" % test)
        sys.exit(1)
    print("PASS test-top-%s" % test)


if __name__ == "__main__":
    main()
