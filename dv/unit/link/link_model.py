"""Reference model of wci_link, written from the interface specification, sections Forward link and
Forward link and telemetry (wci_link)."""

SYNC = 0xA7
BT_SYNC = 0xE2
BT_FRAME_BITS = 72

# cycles from the cycle in which a back-telemetry frame completes to its judge cycle, and from the
# judge cycle to the first cycle that shows its results and events
JUDGE_DELAY = 1
RESULT_DELAY = 1


def crc16(bits, crc=0xFFFF):
    for b in bits:
        fb = ((crc >> 15) & 1) ^ b
        crc = (crc << 1) & 0xFFFF
        if fb:
            crc ^= 0x1021
    return crc


def field(value, width):
    return [(value >> (width - 1 - i)) & 1 for i in range(width)]


def forward_frame(stim, restart, seq, hop, request, records):
    body = [stim, restart] + field(seq, 8) + field(hop - 1, 5) + field(request, 8)
    for r in records:
        body += [1] + field(r["electrode"], 5) + field(r["width"], 8) + field(r["gap"], 6) \
            + field(r["code"], 8) + field(r["offset"], 12)
    body += [0]
    return field(SYNC, 8) + body + field(crc16(body), 16)


def back_frame(req_id, electrode, impedance, compliance, corrupt=False, extra=False):
    """A frame with corrupt has one payload bit flipped after the CRC was formed, and one with extra
    has one bit more, inserted in the impedance field."""
    payload = field(req_id, 2) + [0] + field(electrode, 5) + field(impedance, 16) \
        + field(compliance, 32)
    crc = crc16(payload)
    if corrupt:
        payload[20] ^= 1
    if extra:
        payload.insert(20, 1 - payload[20])
    return field(BT_SYNC, 8) + payload + field(crc, 16)


def bits_value(bits):
    out = 0
    for b in bits:
        out = (out << 1) | b
    return out


class BackReceiver:
    """Sync search of the back-telemetry receiver. It runs over every bit, waiting or not."""

    def __init__(self):
        self.window = 0
        self.frame = None

    def feed(self, bits):
        """Returns (index within the bits, fields) of every frame that the bits complete."""
        done = []
        for i, b in enumerate(bits):
            if self.frame is not None:
                self.frame.append(b)
                if len(self.frame) == BT_FRAME_BITS:
                    done.append((i, self.decode(self.frame)))
                    self.frame = None
                    self.window = 0
                continue
            self.window = ((self.window << 1) | b) & 0xFF
            if self.window == BT_SYNC:
                self.frame = []
        return done

    @staticmethod
    def decode(frame):
        return dict(req_id=bits_value(frame[0:2]), electrode=bits_value(frame[3:8]),
                    impedance=bits_value(frame[8:24]), compliance=bits_value(frame[24:56]),
                    crc_ok=crc16(frame[0:56]) == bits_value(frame[56:72]))


class LinkConfig:
    def __init__(self):
        self.keepalive_interval = 8
        self.retry_limit = 2
        self.telemetry_enable = 0
        self.open_threshold = 20000
        self.short_threshold = 200
        self.timeout_ticks = 500

    def words(self):
        return [self.keepalive_interval | (self.retry_limit << 8) | (self.telemetry_enable << 12),
                self.open_threshold | (self.short_threshold << 16), self.timeout_ticks]


class LinkModel:
    def __init__(self, electrodes):
        self.E = electrodes
        self.cfg = LinkConfig()
        self.seq = 0
        self.restart = 1
        self.keepalive_count = 0
        self.fault = 0
        self.compliance = 0
        self.failure = 0
        self.impedance = [0] * electrodes
        self.measured = [0] * electrodes
        self.events = []
        self.changes = []
        self.skipped = 0
        # telemetry
        self.state = "idle"
        self.host_pending = None
        self.electrode = 0
        self.round_robin = False
        self.next_rr = 0
        self.req_id = 0
        self.sent_id = 0
        self.attempts = 0
        # slot grid in ticks from the first slot, commits and time-outs that end after a slot
        self.slot_index = 0
        self.slot_tick = 0
        self.period = None
        self.frame_end_tick = 0
        self.commits = []
        self.deferred = None
        self.timings = []

    def start_request(self):
        if self.state != "idle":
            return
        self.attempts = 0
        if self.host_pending is not None:
            self.electrode, self.round_robin = self.host_pending, False
            self.host_pending = None
            self.state = "pending"
        elif self.cfg.telemetry_enable:
            self.electrode, self.round_robin = self.next_rr, True
            self.state = "pending"

    def table_word(self, electrode):
        return self.impedance[electrode] | (self.measured[electrode] << 16)

    def note_change(self, cause, slot, before):
        if (self.fault, self.compliance) != before:
            self.changes.append(f"X {cause} {slot} {self.fault} {self.compliance}")

    def command(self, kind, slot, electrode=0):
        before = (self.fault, self.compliance)
        if kind == "request":
            self.host_pending = electrode
        elif kind == "clear_faults":
            self.fault = 0
        elif kind == "clear_compliance":
            self.compliance = 0
        elif kind == "clear_telemetry":
            self.failure = 0
        self.note_change("clear", slot, before)
        self.start_request()

    def slot(self, index, hop, slot_frame, ready, records):
        """Returns (kind, bits, request) with kind take/drop/keepalive/none."""
        if self.period is not None:
            self.slot_tick += self.period
        self.period = 125 * hop
        self.slot_index = index
        result = self.decide(index, hop, slot_frame, ready, records)
        # an attempt that ends in the slot cycle is judged after the frame is decided
        if self.deferred is not None and self.deferred[0] < self.slot_tick + self.period:
            end, outcome = self.deferred
            self.deferred = None
            self.judge(index, outcome, end=end)
        return result

    def decide(self, index, hop, slot_frame, ready, records):
        if slot_frame:
            self.keepalive_count = 0
            if not ready:
                self.events.append(f"drop {index}")
                return "drop", None, None
            stim = 1
        else:
            k = self.cfg.keepalive_interval
            if k == 0:
                self.keepalive_count = 0
                return "none", None, None
            self.keepalive_count += 1
            if self.keepalive_count < k:
                return "none", None, None
            self.keepalive_count = 0
            stim = 0
            records = []
        request = None
        field_value = 0
        if self.state == "pending":
            request = (self.req_id, self.electrode)
            field_value = 0x80 | (self.req_id << 5) | self.electrode
            self.sent_id = self.req_id
            self.req_id = (self.req_id + 1) & 3
            self.state = "sent"
        sent = [r for r in records if r["present"]
                and not (r["electrode"] < self.E and (self.fault >> r["electrode"]) & 1)]
        self.skipped += sum(1 for r in records if r["present"]) - len(sent)
        bits = forward_frame(stim, self.restart, self.seq, hop, field_value, sent)
        if request is not None:
            self.frame_end_tick = self.slot_tick + len(bits)
        self.seq = (self.seq + 1) & 0xFF
        self.restart = 0
        return ("take" if stim else "keepalive"), bits, request

    def answer(self, slot, outcome, impedance=0, compliance=0):
        """Outcome of the request sent in this slot's frame: good, crc, id, electrode, silent."""
        assert self.state == "sent"
        self.state = "wait"
        if outcome == "silent":
            end = self.timeout_end()
            if end >= self.slot_tick + self.period:
                self.deferred = (end, outcome)
                return
            self.judge(slot, outcome, end=end)
        else:
            self.judge(slot, outcome, impedance, compliance)

    def commit_timeout(self, value):
        """Commit of timeout_ticks at the boundary after the current slot, 75 ticks before the
        next one."""
        self.commits.append((self.slot_tick + self.period - 75, value))

    def timeout_at(self, tick):
        value = self.cfg.timeout_ticks
        for when, committed in self.commits:
            if when <= tick:
                value = committed
        return value

    def timeout_end(self):
        """Tick of the counted cycle in which an attempt without an answer times out."""
        n = 1
        while n < self.timeout_at(self.frame_end_tick + n):
            n += 1
        return self.frame_end_tick + n

    def judge(self, slot, outcome, impedance=0, compliance=0, end=None):
        if outcome == "good":
            before = (self.fault, self.compliance)
            e = self.electrode
            if e < self.E:
                self.impedance[e] = impedance
                self.measured[e] = 1
                if impedance > self.cfg.open_threshold or impedance < self.cfg.short_threshold:
                    self.fault |= 1 << e
                    self.events.append(f"fault {slot}")
            flags = compliance & ((1 << self.E) - 1)
            if flags:
                self.compliance |= flags
                self.events.append(f"compliance {slot}")
            self.note_change("answer", slot, before)
            self.finish()
        elif self.attempts >= self.cfg.retry_limit:
            self.failure = 1
            self.events.append(f"failure {slot}")
            if end is not None:
                self.timings.append(f"T {slot} {32 * (end - self.slot_tick) + 1}")
            self.finish()
        else:
            self.attempts += 1
            self.state = "pending"
        self.start_request()

    def answer_in_time(self, end):
        """True when an answer completing `end` cycles after the link_bit cycle that ends the
        forward frame is the one judged, rather than ignored or beaten by the timeout."""
        return 0 <= end <= 32 * max(self.cfg.timeout_ticks, 1)

    def finish(self):
        self.state = "idle"
        if self.round_robin:
            self.next_rr = 0 if self.next_rr == self.E - 1 else self.next_rr + 1
