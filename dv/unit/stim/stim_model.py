"""Reference model of wci_stim, written from the interface specification, section Pulse scheduling (wci_stim)."""

from collections import Counter

HOLDOFF_TICKS = 8700
WIDTH_MIN = 2
GAP_MIN = 1
FORGET_TICKS = 4096
# signed due times of 19 bits (STIM_DUE_W)
DUE_MIN = -(1 << 18)

TERMINATOR = dict(present=0, last=1, electrode=0, width=0, gap=0, code=0, offset=0)
SUPPRESSED = dict(present=0, last=0, electrode=0, width=0, gap=0, code=0, offset=0)


class Build:
    def __init__(self, name):
        self.name = name
        self.channels = 22 if name == "large" else 16
        self.electrodes = self.channels
        self.spacing_min = 63 if name == "large" else 125


class StimConfig:
    def __init__(self, build):
        self.width = 50
        self.gap = 4
        self.min_gap = 4
        self.enable = 0
        self.spacing = build.spacing_min
        self.ramp_frames = 8
        self.period = [35556] * 8

    def words(self):
        w = [0] * 6
        w[0] = self.width | (self.gap << 8) | (self.min_gap << 16) | (self.enable << 24)
        w[1] = self.spacing | (self.ramp_frames << 8)
        for s in range(8):
            w[2 + s // 2] |= self.period[s] << (16 * (s % 2))
        return w

    def copy(self, build):
        c = StimConfig(build)
        c.__dict__.update(self.__dict__)
        c.period = list(self.period)
        return c


# epoch steps at a slot: the specified one, the slot-to-slot interval, and one that ignores the
# coarse step
SHIFT_SPEC, SHIFT_PLAIN, SHIFT_NO_COARSE = "spec", "plain", "no_coarse"

# cycles from the take to the first handoff, and the ceiling computation of a ramp step
HANDOFF_BASE = 9
HANDOFF_EMPTY = 6
HANDOFF_STEP = 3
CEILING_CYCLES = 16


class StimModel:
    """catch_up=False keeps the superseded rule, which skipped one missed pulse of the picked channel
    at a time, and shift picks one of the epoch steps above. Both are used only to show that a case
    separates the rules."""

    def __init__(self, build, catch_up=True, shift=SHIFT_SPEC):
        self.b = build
        self.catch_up = catch_up
        self.shift = shift
        self.last_hop = 8
        n = build.channels
        self.due = [0] * n
        self.carried = [False] * n
        self.prev = None          # (start, end) of the scheduler
        self.check_prev = None    # (start, end) of the checker
        self.window = 0
        self.guard = "normal"
        self.ramp_step = 0
        self.ceiling = 255
        self.holdoff_done = False
        self.violations = 0
        self.handoffs = []
        self.checker_view = None
        self.events = Counter()
        self.limit_active = [0] * build.electrodes
        self.limit_pending = [0] * build.electrodes
        self.cfg = StimConfig(build)
        self.code_limit = [0] * build.electrodes
        self.rebuild()

    # configuration
    def write_limit(self, e, value):
        self.limit_pending[e] = value & 0xFFFF

    def commit(self, cfg):
        self.cfg = cfg
        self.limit_active = list(self.limit_pending)
        self.rebuild()

    def rebuild(self):
        w = self.cfg.width
        self.code_limit = [255 if w == 0 else min(255, lim // w) for lim in self.limit_active]

    def clear_lockout(self):
        self.guard = "normal"
        self.ceiling = 255

    # status levels
    def stimulating(self):
        return int(self.cfg.enable == 1 and self.holdoff_done and self.guard == "normal")

    def lockout(self):
        return int(self.guard != "normal")

    def spacing(self):
        return max(self.cfg.spacing, self.b.spacing_min)

    def period(self, strategy):
        return max(self.cfg.period[strategy], 16 * self.spacing())

    # one slot
    def epoch_step(self, hop, coarse):
        if self.shift == SHIFT_PLAIN:
            return 125 * (self.last_hop + coarse)
        if self.shift == SHIFT_NO_COARSE:
            return 125 * hop
        return 125 * (hop + coarse)

    def slot(self, hop, n_ticks, slot_frame, take, frame, strategy, force=None, coarse=0):
        """frame maps channel -> (electrode, code, zc_valid, zc_offset), and coarse is the step of
        the slot in samples. For a take, returns the records as they enter the record FIFO,
        terminator included, else None. Every pulse record must then go through check() in handoff
        order. handoffs then holds the cycle after the take of every record while wci_link takes
        each one on offer."""
        P = 125 * hop
        shift = self.epoch_step(hop, coarse)
        self.window = P
        self.last_hop = hop

        # guard steps before the frame is found empty
        ramp_step = False
        if self.guard == "ramp":
            self.ramp_step = (self.ramp_step + 1) & 0xFF
            R = self.cfg.ramp_frames
            if self.ramp_step >= R or self.ramp_step == 0:
                self.guard = "locked"
                self.ceiling = 0
            else:
                self.ceiling = (255 * (R - self.ramp_step)) // R
                ramp_step = True
        if n_ticks + P >= HOLDOFF_TICKS:
            self.holdoff_done = True
        take = take and slot_frame
        active = take and self.cfg.enable == 1 and self.guard != "locked" and self.holdoff_done

        # window update
        for c in range(self.b.channels):
            d = self.due[c] - 16 * shift
            if d < DUE_MIN:
                self.events["due_below_range"] += 1
            if coarse and self.carried[c]:
                selected = active and c in frame
                self.events["coarse_carried_selected" if selected else "coarse_carried_other"] += 1
            if d < 0 and not (self.carried[c] and active):
                if self.carried[c]:
                    self.events["carried_restaggered"] += 1
                d = 16 * 64 * c
            if active and c in frame and frame[c][2]:
                d = 16 * frame[c][3]
            elif active and c in frame and self.carried[c]:
                self.events["carried_selected"] += 1
            elif active and self.carried[c]:
                self.events["carried_unselected"] += 1
            self.due[c] = d
            self.carried[c] = False
        if self.prev is not None:
            s, e = self.prev[0] - shift, self.prev[1] - shift
            self.prev = None if e < -FORGET_TICKS else (s, e)
        if self.check_prev is not None:
            s, e = self.check_prev[0] - shift, self.check_prev[1] - shift
            self.check_prev = None if e < -FORGET_TICKS else (s, e)
        self.checker_view = self.check_prev

        self.handoffs = []
        if not take:
            return None
        if not active:
            self.handoffs = [HANDOFF_EMPTY]
            return [dict(TERMINATOR)]
        steps = []
        records = self.interleave(frame, P, strategy, force, steps) + [dict(TERMINATOR)]
        # a frame without a selected channel takes no step, and its timing is not specified
        if steps:
            base = HANDOFF_BASE + (CEILING_CYCLES if ramp_step else 0)
            self.handoffs = [base + HANDOFF_STEP * i + sum(steps[:i + 1])
                             for i in range(len(records))]
        return records

    def interleave(self, frame, P, strategy, force, steps):
        selected = sorted(frame.keys())
        S = self.spacing()
        T = self.period(strategy)
        L = 2 * self.cfg.width + self.cfg.gap
        # the clamp keeps the ceiling of the take for the whole frame
        ceiling = self.ceiling
        period = {c: (16 * P if frame[c][2] else T) for c in selected}
        records = []
        while selected:
            earliest = 0
            if self.prev is not None:
                earliest = max(earliest, self.prev[1] + self.cfg.min_gap, self.prev[0] + S)

            missed = self.advance(selected, period, earliest, frame) if self.catch_up else {}
            steps.append(max(missed.values(), default=0))
            c = min(selected, key=lambda ch: (self.due[ch], ch))
            d = self.due[c]
            if any(self.due[o] == d for o in selected if o != c):
                self.events["tie"] += 1
            start = max(d >> 4, earliest)
            if not self.catch_up and 16 * start >= d + period[c]:
                self.due[c] = d + period[c]
                continue

            if start >= P:
                if missed:
                    self.events["catch_up_end"] += 1
                break
            if d < 0:
                self.events["carried_first"] += 1
            self.prev = (start, start + L)
            self.due[c] = d + period[c]
            e, code = frame[c][0], frame[c][1]
            code = min(code, self.code_limit[e] if e < self.b.electrodes else 0, ceiling)
            rec = dict(present=1, last=0, electrode=e, width=self.cfg.width,
                       gap=self.cfg.gap, code=code, offset=start)
            if force is not None:
                rec[force[0]] = force[1]
            records.append(rec)
        for c in selected:
            if self.due[c] < 16 * P:
                self.carried[c] = True
                self.events["carried"] += 1
        return records

    def advance(self, selected, period, earliest, frame):
        """Catch-up of one step. Returns the periods skipped by every channel that had missed its
        pulse."""
        missed = {c: 0 for c in selected if 16 * earliest >= self.due[c] + period[c]}
        for c in missed:
            k = (16 * earliest - self.due[c]) // period[c]
            missed[c] = k
            self.due[c] += k * period[c]
            self.events["catch_up"] += 1
            self.events["zc_caught" if frame[c][2] else "plain_caught"] += 1
        if any(not frame[c][2] for c in missed) and any(frame[c][2] for c in selected):
            self.events["zc_beside"] += 1
        return missed

    def check(self, rec):
        """Checker at the handoff. Returns the record handed to wci_link."""
        if not rec["present"]:
            return rec
        S = self.spacing()
        ok = rec["offset"] < self.window
        if self.check_prev is not None:
            ok = ok and rec["offset"] >= self.check_prev[1] + self.cfg.min_gap
            ok = ok and rec["offset"] >= self.check_prev[0] + S
        ok = ok and rec["width"] >= WIDTH_MIN and rec["gap"] >= GAP_MIN
        e = rec["electrode"]
        limit = self.limit_active[e] if e < self.b.electrodes else 0
        ok = ok and rec["code"] * rec["width"] <= limit
        if ok:
            self.check_prev = (rec["offset"], rec["offset"] + 2 * rec["width"] + rec["gap"])
            return rec
        self.violations += 1
        if self.guard == "normal":
            self.guard = "ramp"
            self.ramp_step = 0
        return dict(SUPPRESSED)
