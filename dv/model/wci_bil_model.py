import bisect
from collections import Counter, defaultdict

from wci_model import crc16_ccitt, from_bits, to_bits

SYNC_WORD = 0x4E
SYNC_BITS = 8
PAYLOAD_BITS = 18
MESSAGE_BITS = 42
TX_DELAY_TICKS = 16
SYNC_LAST_BIT = 7
GAP_TICKS = 3
CYCLES_PER_SAMPLE = 4000
TICK_CYCLES = 32
TICKS_PER_SAMPLE = CYCLES_PER_SAMPLE // TICK_CYCLES
SLOT_PHASE = 2912
CORRECTION_CYCLE = 2001
COARSE_LIMIT = CYCLES_PER_SAMPLE // 2
ONE_CYCLE = 1 << 16
COUNT_LIMIT = 255
HOP_MAX = 32
LEADER = 1
FOLLOWER = 2

EVENT_NAMES = ("lock", "unlock", "conflict", "mismatch", "discard")
CFG_FIELDS = ("role", "interval", "offset", "latency", "lock_window", "unlock_window", "kp_shift",
              "ki_shift", "lock_count", "loss_count", "settle_window", "hop")
STATUS_FIELDS = ("locked", "phase_error", "freq")
INPUT_KINDS = ("reset", "cfg", "slot", "sample", "bit", "stim")
OUTPUT_KINDS = ("fine", "coarse", "event", "status", "peer", "tx")
FIELD_COUNTS = {"reset": 1, "cfg": 12, "slot": 2, "sample": 0, "bit": 2, "stim": 3, "fine": 1,
                "coarse": 1, "event": 1, "status": 3, "peer": 5, "tx": 2}
FOREVER = float("inf")

# cycles after the closing tick in which the outputs of a decision change
DECISION_OFFSETS = {"peer": 1, "conflict": 1, "mismatch": 1, "discard": 1, "phase_error": 11, "freq": 12,
                    "locked": 13, "lock": 13, "unlock": 13, "coarse": 16}


class LogError(Exception):
    pass


# message coding

def encode(role_bit, hop, slot, status):
    payload = [role_bit] + to_bits(hop - 1, 5) + to_bits(slot % 256, 8) + to_bits(status, 4)
    return to_bits(SYNC_WORD, SYNC_BITS) + payload + to_bits(crc16_ccitt(payload), 16)


def decode(bits):
    if len(bits) != MESSAGE_BITS or from_bits(bits[:SYNC_BITS]) != SYNC_WORD:
        return None
    payload = bits[SYNC_BITS:SYNC_BITS + PAYLOAD_BITS]
    if crc16_ccitt(payload) != from_bits(bits[SYNC_BITS + PAYLOAD_BITS:]):
        return None
    return {"role": payload[0], "hop": from_bits(payload[1:6]) + 1, "slot": from_bits(payload[6:14]),
            "status": from_bits(payload[14:18])}


def wrap(value, period):
    half = period // 2
    return (value + half) % period - half


def clamp(value, limit):
    return max(-limit, min(limit, value))


def role_of(value):
    return value if value in (LEADER, FOLLOWER) else None


# log lines

class Line:
    __slots__ = ("number", "cycle", "time", "kind", "fields")

    def __init__(self, number, cycle, time, kind, fields):
        self.number = number
        self.cycle = cycle
        self.time = time
        self.kind = kind
        self.fields = fields

    def __repr__(self):
        return "line %d (cycle %d, %s %s)" % (self.number, self.cycle, self.kind,
                                              " ".join(str(f) for f in self.fields))


def parse_line(text, number):
    parts = text.split()
    if len(parts) < 3:
        raise LogError("line %d: too short: %r" % (number, text))
    kind = parts[2]
    if kind not in FIELD_COUNTS:
        raise LogError("line %d: unknown kind %r" % (number, kind))
    words = parts[3:]
    if len(words) != FIELD_COUNTS[kind]:
        raise LogError("line %d: %s takes %d fields, not %d" % (number, kind, FIELD_COUNTS[kind], len(words)))
    try:
        cycle = int(parts[0])
        time = int(parts[1])
        if kind == "event":
            if words[0] not in EVENT_NAMES:
                raise ValueError(words[0])
            fields = [words[0]]
        elif kind == "tx":
            if not words[1] or set(words[1]) - {"0", "1"}:
                raise ValueError(words[1])
            fields = [int(words[0]), [int(bit) for bit in words[1]]]
        elif kind == "fine":
            if words[0] not in ("+1", "-1"):
                raise ValueError(words[0])
            fields = [int(words[0])]
        else:
            fields = [int(word) for word in words]
    except ValueError as error:
        raise LogError("line %d: bad field %s in %r" % (number, error, text))
    if kind == "reset" and fields[0] not in (0, 1):
        raise LogError("line %d: reset takes 1 or 0" % number)
    if kind == "bit" and fields[0] not in (0, 1):
        raise LogError("line %d: bit data must be 0 or 1" % number)
    if kind == "stim" and any(value not in (0, 1) for value in fields):
        raise LogError("line %d: stim fields must be 0 or 1" % number)
    return Line(number, cycle, time, kind, fields)


def read_log(path):
    lines = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip():
                raise LogError("line %d: empty line" % number)
            line = parse_line(text, number)
            if lines and line.cycle < lines[-1].cycle:
                raise LogError("line %d: cycle %d before cycle %d" % (number, line.cycle, lines[-1].cycle))
            lines.append(line)
    return lines


class Segment:
    def __init__(self, start):
        self.start = start
        self.lines = []
        self.last = start
        self.cut = False


def split_segments(lines):
    segments = []
    current = None
    in_reset = False
    for line in lines:
        if line.kind == "reset":
            if line.fields[0] == 1:
                if in_reset:
                    raise LogError("%r: reset 1 while in reset" % line)
                if current is not None:
                    current.last = line.cycle - 1
                    current.cut = True
                    segments.append(current)
                    current = None
                in_reset = True
            else:
                if not in_reset:
                    raise LogError("%r: reset 0 outside reset" % line)
                in_reset = False
                current = Segment(line.cycle)
            continue
        if in_reset:
            raise LogError("%r: logged while in reset" % line)
        if current is None:
            current = Segment(line.cycle)
        current.lines.append(line)
        current.last = line.cycle
    if current is not None:
        segments.append(current)
    return segments


# timebase from the strobes

class Timeline:
    def __init__(self, samples, slots):
        if not samples:
            raise LogError("no sample strobe out of reset")
        self.samples = samples
        self.corrections = {}
        for period in range(len(samples) - 1):
            length = samples[period + 1] - samples[period]
            if length not in (CYCLES_PER_SAMPLE - 1, CYCLES_PER_SAMPLE, CYCLES_PER_SAMPLE + 1):
                raise LogError("sample period of %d cycles from cycle %d" % (length, samples[period]))
            self.corrections[period] = length - CYCLES_PER_SAMPLE
        self.slot_cycles = []
        self.slot_stamps = []
        for cycle in slots:
            period, start = self.period_of(cycle)
            shift = cycle - start - SLOT_PHASE
            if shift not in (-1, 0, 1):
                raise LogError("slot in cycle %d lies %d cycles after its sample" % (cycle, cycle - start))
            if period not in self.corrections:
                self.corrections[period] = shift
            elif self.corrections[period] != shift:
                raise LogError("slot in cycle %d does not fit the length of its sample period" % cycle)
            self.slot_cycles.append(cycle)
            self.slot_stamps.append(period * CYCLES_PER_SAMPLE + SLOT_PHASE)

    def period_of(self, cycle):
        index = bisect.bisect_right(self.samples, cycle) - 1
        if index < 0:
            period = -((self.samples[0] - cycle + CYCLES_PER_SAMPLE - 1) // CYCLES_PER_SAMPLE)
            return period, self.samples[0] + period * CYCLES_PER_SAMPLE
        if index == len(self.samples) - 1 and cycle - self.samples[index] > CYCLES_PER_SAMPLE:
            raise LogError("no sample strobe from cycle %d to cycle %d" % (self.samples[index], cycle))
        return index, self.samples[index]

    # stamp of a cycle, 4000 per sample period plus c
    def stamp(self, cycle):
        period, start = self.period_of(cycle)
        offset = cycle - start
        correction = self.corrections.get(period, 0)
        if correction > 0 and offset > CORRECTION_CYCLE:
            offset -= 1
        elif correction < 0 and offset >= CORRECTION_CYCLE:
            offset += 1
        return period * CYCLES_PER_SAMPLE + offset

    # a tick after cycle 2001 of a period whose length is not logged yet is given a slack of one cycle.
    def cycle_at(self, stamp):
        period, offset = divmod(stamp, CYCLES_PER_SAMPLE)
        count = len(self.samples)
        late = offset > CORRECTION_CYCLE
        if period < 0:
            return self.samples[0] + stamp, 0 if late else 1
        if period < count:
            start = self.samples[period]
            if not late:
                return start + offset, 0
            if period in self.corrections:
                return start + offset + self.corrections[period], 0
            return start + offset, 1
        beyond = period - count + 1
        unknown = sum(1 for index in range(count - 1, period) if index not in self.corrections)
        return self.samples[-1] + beyond * CYCLES_PER_SAMPLE + offset, unknown + int(late)

    def next_sample(self, cycle):
        index = bisect.bisect_right(self.samples, cycle)
        return self.samples[index] if index < len(self.samples) else None

    def slot_before(self, stamp):
        index = bisect.bisect_right(self.slot_stamps, stamp) - 1
        return self.slot_stamps[index] if index >= 0 else None


class Expect:
    __slots__ = ("value", "low", "high", "optional", "note", "before", "offset")

    def __init__(self, value, low, high, note, before=None, offset=None):
        self.value = value
        self.low = low
        self.high = high
        self.note = note
        self.before = before
        self.offset = offset
        self.optional = False


class Burst:
    def __init__(self, cycle, time):
        self.bits = []
        self.first_cycle = cycle
        self.first_time = time
        self.timestamp = None
        self.pending = False
        self.last_cycle = cycle
        self.last_time = time
        self.close_stamp = None
        self.close_cycle = None
        self.slack = 0


class Message:
    def __init__(self, start_tick, end_tick, bits, position, expect):
        self.start_tick = start_tick
        self.end_tick = end_tick
        self.bits = bits
        self.position = position
        self.expect = expect


# one unit between resets

class Unit:
    def __init__(self, segment, results):
        self.segment = segment
        self.results = results
        self.expected = defaultdict(list)
        self.cfg = None
        self.role = None
        self.stim = None
        self.burst = None
        self.message = None
        self.timeline = Timeline([line.cycle for line in segment.lines if line.kind == "sample"],
                                 [line.cycle for line in segment.lines if line.kind == "slot"])
        self.clear()
        self.shown = {"locked": 0, "phase_error": 0, "freq": 0}
        self.shown_peer = (0, 0, 0, 0, 0)

    def clear(self):
        self.locked = False
        self.run_count = 0
        self.integral = 0
        self.freq = 0
        self.accumulator = 0
        self.phase_error = 0
        self.missing = 0
        self.pending = False
        self.slot_count = -1
        self.countdown = 0
        self.sent_previous = False
        self.sent_cycle = None
        self.sent_locked = False
        self.slot_stamp = None
        self.peer = (0, 0, 0, 0, 0)
        self.burst = None
        self.message = None

    def fail(self, cycle, text):
        self.results.fail("model", "cycle %d: %s" % (cycle, text))

    def setting(self, name):
        value = self.cfg[name]
        return 1 if value == 0 and name in ("interval", "lock_count", "loss_count") else value

    # two changes of a held value in one window may show as one, or as none when the second restores the
    # value from before the first, so the earlier one is optional and so is a restoring one.
    def expect(self, stream, value, low, high, note, before=None, offset=None):
        entries = self.expected[stream]
        entry = Expect(value, low, high, note, before, offset)
        if before is not None and entries and entries[-1].low == low and entries[-1].before is not None:
            entries[-1].optional = True
            entry.optional = value == entries[-1].before
        entries.append(entry)
        return entry

    def window(self, stamp):
        cycle, slack = self.timeline.cycle_at(stamp)
        following, more = self.timeline.cycle_at((stamp // TICK_CYCLES + 1) * TICK_CYCLES)
        return cycle - slack, following + more

    # a window is a function of the output name that gives the first cycle, the cycle after the last and the
    # offset from the closing tick of a decision
    def publish(self, window, note):
        now = {"locked": int(self.locked), "phase_error": self.phase_error, "freq": self.freq}
        for name in STATUS_FIELDS:
            if now[name] != self.shown[name]:
                low, high, offset = window(name)
                self.expect("status " + name, now[name], low, high, note, self.shown[name], offset)
                self.shown[name] = now[name]
        if self.peer != self.shown_peer:
            low, high, offset = window("peer")
            self.expect("peer", self.peer, low, high, note, self.shown_peer, offset)
            self.shown_peer = self.peer

    def event(self, name, window, note):
        low, high, offset = window(name)
        self.expect("event " + name, name, low, high, note, offset=offset)

    @staticmethod
    def fixed(low, high):
        return lambda name: (low, high, None)

    # replay in cycle order
    def run(self):
        lines = self.segment.lines
        if not lines or lines[0].cycle != self.segment.start:
            self.fail(self.segment.start, "nothing logged in the first cycle out of reset")
            return
        index = 0
        while index < len(lines):
            cycle = lines[index].cycle
            group = {}
            while index < len(lines) and lines[index].cycle == cycle:
                line = lines[index]
                index += 1
                if line.kind in OUTPUT_KINDS:
                    continue
                if line.kind in group:
                    raise LogError("%r: two %s lines in one cycle" % (line, line.kind))
                group[line.kind] = line
            self.close_before(cycle)
            if cycle == self.segment.start and ("cfg" not in group or "stim" not in group):
                raise LogError("cycle %d: no cfg or stim line in the first cycle out of reset" % cycle)
            self.step(cycle, group)
        self.close_before(self.segment.last + 1)

    def close_before(self, limit):
        if self.burst is not None and self.burst.close_cycle < limit:
            self.judge()

    # the opportunity of a slot comes before a burst that closes at the same tick, so the sent status sees
    # the state at the start of the slot cycle. The count and its checks come after the burst, because a
    # steering message judged there replaces them. A bit in the closing cycle still joins its burst.
    def step(self, cycle, group):
        if "cfg" in group:
            self.configure(cycle, group["cfg"])
        if "stim" in group:
            self.stim = group["stim"].fields
        if "sample" in group:
            self.sample(cycle)
        if "slot" in group:
            self.slot(cycle, group["slot"])
        if "bit" in group:
            self.receive(cycle, group["bit"])
        in_slot = "slot" in group and self.role is not None
        judged = self.burst if self.burst is not None and self.burst.close_cycle == cycle else None
        steered = judged is not None and self.judge(in_slot)
        if in_slot and not steered:
            locked = self.locked
            self.count_slot(cycle)
            if judged is not None:
                self.results.observe("slot without steering", judged,
                                     {"count": self.missing, "loss_count": self.setting("loss_count"),
                                      "locked": locked, "locked_after": self.locked})

    def configure(self, cycle, line):
        values = dict(zip(CFG_FIELDS, line.fields))
        if not 1 <= values["hop"] <= HOP_MAX:
            raise LogError("%r: hop outside 1 to %d" % (line, HOP_MAX))
        if self.cfg is None:
            self.cfg = values
            self.role = role_of(values["role"])
            return
        changed = values["role"] != self.cfg["role"]
        self.cfg = values
        if not changed:
            return
        stamp = self.timeline.stamp(cycle)
        low, high = cycle, self.window(stamp)[1]
        if self.message is not None:
            self.cut_message(cycle, stamp)
        self.clear()
        self.role = role_of(values["role"])
        self.publish(self.fixed(low, high), "role change")

    def cut_message(self, cycle, stamp):
        message = self.message
        sent = stamp // TICK_CYCLES - message.start_tick
        if sent >= MESSAGE_BITS:
            return
        stream = self.expected["tx"]
        stream.remove(message.expect)
        if sent > 0:
            value = (message.position, message.bits[:sent])
            self.expect("tx", value, cycle + 1, cycle + 2, "message cut by a role change")

    def receive(self, cycle, line):
        data, position = line.fields
        stamp = self.timeline.stamp(cycle)
        slot = self.timeline.slot_before(stamp)
        expected = stamp - slot if slot is not None else -1
        if position != expected:
            self.fail(cycle, "bit logged at position %d, the slot and sample lines give %d" % (position, expected))
        if self.role is None:
            return
        burst = self.burst
        if burst is None:
            burst = self.burst = Burst(cycle, line.time)
        burst.bits.append(data)
        # no position before the first slot since reset or the role change, so such a message cannot steer
        if len(burst.bits) == SYNC_BITS:
            burst.timestamp = stamp - self.slot_stamp if self.slot_stamp is not None else None
            burst.pending = self.pending
        burst.last_cycle = cycle
        burst.last_time = line.time
        burst.close_stamp = (stamp // TICK_CYCLES + GAP_TICKS) * TICK_CYCLES
        burst.close_cycle, burst.slack = self.timeline.cycle_at(burst.close_stamp)

    def sample(self, cycle):
        if self.role != FOLLOWER:
            return
        self.accumulator += self.freq
        step = 0
        if self.accumulator >= ONE_CYCLE:
            self.accumulator -= ONE_CYCLE
            step = 1
        elif self.accumulator <= -ONE_CYCLE:
            self.accumulator += ONE_CYCLE
            step = -1
        if step:
            following = self.timeline.next_sample(cycle)
            high = following + 1 if following is not None else FOREVER
            self.expect("fine", step, cycle + 1, high, "sample in cycle %d" % cycle)

    def slot(self, cycle, line):
        coarse, hop = line.fields
        if hop != self.cfg["hop"]:
            self.fail(cycle, "slot hop %d differs from the cfg hop %d" % (hop, self.cfg["hop"]))
        if self.role is None:
            return
        stamp = self.timeline.stamp(cycle)
        self.slot_stamp = stamp
        self.slot_count += 1
        # the slot that carries the step is already on the new grid
        if coarse:
            self.pending = False
        if self.countdown == 0:
            self.countdown = self.setting("interval") - 1
            self.opportunity(cycle, stamp)
        else:
            self.countdown -= 1

    def count_slot(self, cycle):
        window = self.fixed(*self.window(self.slot_stamp))
        note = "slot in cycle %d" % cycle
        # counts are compared with >= so that a setting lowered below a count acts at the next slot
        self.missing = min(self.missing + 1, COUNT_LIMIT)
        if self.role == FOLLOWER:
            if self.missing >= self.setting("interval") + 1:
                self.freq = self.integral
            if self.locked and self.missing >= self.setting("loss_count"):
                self.locked = False
                self.run_count = 0
                self.event("unlock", window, note + ", loss")
        self.publish(window, note)

    # a message is open from its opportunity to its last tick, so an opportunity is also skipped while the
    # previous message waits to start.
    def opportunity(self, cycle, stamp):
        tick = stamp // TICK_CYCLES
        if self.message is not None and tick <= self.message.end_tick:
            self.sent_previous = False
            return
        if self.role == FOLLOWER and not self.locked and self.sent_previous:
            self.sent_previous = False
            return
        self.sent_previous = True
        self.sent_cycle = cycle
        self.sent_locked = self.locked
        hop = self.cfg["hop"]
        period = TICKS_PER_SAMPLE * hop
        half = period // 2
        if self.role == LEADER:
            delay = TX_DELAY_TICKS
        else:
            delay = TX_DELAY_TICKS + half - clamp(self.cfg["offset"], half - 1)
        stimulating, lockout, asleep = self.stim
        status = (int(self.locked) << 3) | (lockout << 2) | (stimulating << 1) | asleep
        bits = encode(0 if self.role == LEADER else 1, hop, self.slot_count, status)
        start = tick + delay
        start_stamp = start * TICK_CYCLES
        position = start_stamp - self.timeline.slot_before(start_stamp)
        end_cycle, slack = self.timeline.cycle_at((start + MESSAGE_BITS) * TICK_CYCLES)
        note = "opportunity at the slot in cycle %d" % cycle
        self.expect("tx", (position, bits), end_cycle + 1 - slack, end_cycle + 2 + slack, note)
        self.message = Message(start, start + MESSAGE_BITS, bits, position, self.expected["tx"][-1])

    # every output of a decision comes at its own offset from the closing tick, widened only by the slack
    # of a tick whose sample period is not logged to its end
    def judge(self, in_slot=False):
        burst = self.burst
        self.burst = None

        def decision(name):
            offset = DECISION_OFFSETS[name]
            cycle = burst.close_cycle + offset
            return cycle - burst.slack, cycle + 1 + burst.slack, offset

        note = "burst of %d bits closed in cycle %d" % (len(burst.bits), burst.close_cycle)
        fields = decode(burst.bits)
        if fields is None:
            self.event("discard", decision, note)
            self.results.observe("discard", burst, None)
            return False
        self.peer = (1, fields["role"], fields["hop"], fields["slot"], fields["status"])
        if fields["role"] == (0 if self.role == LEADER else 1):
            self.event("conflict", decision, note)
        if fields["hop"] != self.cfg["hop"]:
            self.event("mismatch", decision, note)
        steering = (self.role == FOLLOWER and fields["role"] == 0 and fields["hop"] == self.cfg["hop"]
                    and not burst.pending and burst.timestamp is not None)
        self.results.observe("valid", burst, fields)
        # the state that the count and checks of the slot would have seen, for the scenarios to show which
        # corner they reached
        state = None
        if steering and in_slot:
            state = {"locked": self.locked, "count": min(self.missing + 1, COUNT_LIMIT), "freq": self.freq,
                     "integral": self.integral, "interval": self.setting("interval"),
                     "loss_count": self.setting("loss_count"),
                     "sent_locked": self.sent_locked if self.sent_cycle == burst.close_cycle else None}
        if steering:
            self.steer(burst, decision, note)
        if state is not None:
            state.update(locked_after=self.locked, coarse=self.pending)
            self.results.observe("slot decision", burst, state)
        self.publish(decision, note)
        return steering

    def steer(self, burst, decision, note):
        hop = self.cfg["hop"]
        period = CYCLES_PER_SAMPLE * hop
        arrival = TICK_CYCLES * (TX_DELAY_TICKS + SYNC_LAST_BIT - self.cfg["offset"]) + self.cfg["latency"]
        error = wrap(burst.timestamp - arrival, period)
        previous = self.phase_error
        self.phase_error = error
        self.missing = 0
        self.results.observe("steering", burst, error)
        was_locked = self.locked
        if not was_locked and abs(error) > COARSE_LIMIT:
            positive = error if error >= 0 else error + period
            samples = (positive + COARSE_LIMIT) // CYCLES_PER_SAMPLE
            low, high, offset = decision("coarse")
            self.expect("coarse", samples, low, high, note, offset=offset)
            self.pending = True
            self.run_count = 0
            return
        scaled = error * ONE_CYCLE
        total = self.integral + (scaled >> self.cfg["kp_shift"])
        self.freq = clamp(total, ONE_CYCLE)
        if abs(total) <= ONE_CYCLE:
            self.integral = clamp(self.integral + (scaled >> self.cfg["ki_shift"]), ONE_CYCLE)
        if abs(error) <= self.cfg["lock_window"] and abs(error - previous) <= self.cfg["settle_window"]:
            self.run_count = min(self.run_count + 1, COUNT_LIMIT)
        else:
            self.run_count = 0
        if not was_locked and self.run_count >= self.setting("lock_count"):
            self.locked = True
            self.event("lock", decision, note)
        elif was_locked and abs(error) > self.cfg["unlock_window"]:
            self.locked = False
            self.run_count = 0
            self.event("unlock", decision, note)


# logged outputs

def observed_streams(segment, results):
    streams = defaultdict(list)
    shown = None
    shown_peer = (0, 0, 0, 0, 0)
    for line in segment.lines:
        kind = line.kind
        if kind == "fine" or kind == "coarse":
            streams[kind].append((line, line.fields[0]))
        elif kind == "event":
            streams["event " + line.fields[0]].append((line, line.fields[0]))
        elif kind == "tx":
            streams["tx"].append((line, (line.fields[0], line.fields[1])))
        elif kind == "peer":
            value = tuple(line.fields)
            if value == shown_peer:
                results.fail("log", "%r: peer line without a change" % line)
            streams["peer"].append((line, value))
            shown_peer = value
        elif kind == "status":
            if shown is None:
                if line.cycle != segment.start:
                    results.fail("log", "%r: first status line not in the first cycle out of reset" % line)
                if line.fields != [0, 0, 0]:
                    results.fail("status", "%r: status out of reset must be 0 0 0" % line)
                results.checked["status reset"] += 1
                shown = list(line.fields)
                continue
            if line.fields == shown:
                results.fail("log", "%r: status line without a change" % line)
            for index, name in enumerate(STATUS_FIELDS):
                if line.fields[index] != shown[index]:
                    streams["status " + name].append((line, line.fields[index]))
            shown = list(line.fields)
    if shown is None:
        results.fail("log", "segment from cycle %d has no status line" % segment.start)
    return streams


def compare(stream, expected, observed, last, results):
    expected = [entry for entry in expected if entry.low <= last]
    index = 0
    for line, value in observed:
        while index < len(expected) and expected[index].optional and expected[index].value != value:
            index += 1
        if index == len(expected):
            results.fail(stream.split()[0], "%r: not expected by the model" % line)
            continue
        entry = expected[index]
        index += 1
        if value != entry.value:
            results.fail(stream.split()[0], "%r: model expects %s (%s)" % (line, show(entry.value), entry.note))
        elif not entry.low <= line.cycle < entry.high:
            results.fail(stream.split()[0], "%r: model expects it in cycles %s to %s (%s)"
                         % (line, entry.low, entry.high - 1, entry.note))
        else:
            results.checked[stream] += 1
            if entry.offset is not None:
                results.timed[entry.offset] += 1
    for entry in expected[index:]:
        if entry.optional:
            continue
        if entry.high - 1 > last:
            results.unsettled[stream] += 1
            continue
        results.fail(stream.split()[0], "%s %s missing in cycles %d to %d (%s)"
                     % (stream, show(entry.value), entry.low, entry.high - 1, entry.note))


def show(value):
    if isinstance(value, tuple) and len(value) == 2 and isinstance(value[1], list):
        return "%d %s" % (value[0], "".join(str(bit) for bit in value[1]))
    if isinstance(value, tuple):
        return " ".join(str(field) for field in value)
    return str(value)


class Results:
    def __init__(self, name, report_limit=8):
        self.name = name
        self.report_limit = report_limit
        self.failures = []
        self.checked = Counter()
        self.unsettled = Counter()
        self.timed = Counter()
        self.inputs = Counter()
        self.observations = defaultdict(list)
        self.lines = []
        self.segments = []

    def fail(self, kind, text):
        self.failures.append((kind, text))

    def observe(self, kind, burst, value):
        self.observations[kind].append((burst.last_cycle, burst.last_time, value))

    @property
    def passed(self):
        return not self.failures and sum(self.inputs.values()) > 0


def replay(path, name=None):
    results = Results(name or path)
    try:
        lines = read_log(path)
    except (OSError, LogError) as error:
        results.fail("log", str(error))
        return results
    results.lines = lines
    for line in lines:
        if line.kind in INPUT_KINDS:
            results.inputs[line.kind] += 1
    try:
        segments = split_segments(lines)
    except LogError as error:
        results.fail("log", str(error))
        return results
    results.segments = segments
    for segment in segments:
        try:
            unit = Unit(segment, results)
            unit.run()
        except LogError as error:
            results.fail("log", str(error))
            continue
        observed = observed_streams(segment, results)
        for stream in sorted(set(unit.expected) | set(observed)):
            compare(stream, unit.expected.get(stream, []), observed.get(stream, []), segment.last, results)
    return results
