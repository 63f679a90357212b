import math

import numpy as np

import wci_model as model

# fft

def window_table():
    table = [min(int(math.floor(2 ** 17 * math.sin(math.pi * n / 128) ** 2 + 0.5)), 2 ** 17 - 1)
             for n in range(65)]
    return table + [table[128 - n] for n in range(65, 128)]


def twiddle_table():
    cos = [int(math.floor(2 ** 17 * math.cos(2 * math.pi * e / 128) + 0.5)) for e in range(64)]
    sin = [int(math.floor(-2 ** 17 * math.sin(2 * math.pi * e / 128) + 0.5)) for e in range(64)]
    return cos, sin


WINDOW = window_table()
TWIDDLE_COS, TWIDDLE_SIN = twiddle_table()
LIMIT = 2 ** 19
OVERFLOW_EVENT_CYCLE = 1071


def saturate(value):
    saturated = value < -LIMIT or value > LIMIT - 1
    return min(max(value, -LIMIT), LIMIT - 1), saturated


def bitrev7(value):
    return int("{:07b}".format(value)[::-1], 2)


def fft_fixed(samples, scale):
    """Bins 0 to 64 (re, im), the shift count and the overflow flag of the fixed-point transform."""
    re = [(samples[n] * WINDOW[n] + 2 ** 16) >> 17 for n in range(128)]
    im = [0] * 128
    overflow = False
    for stage in range(7):
        half = 64 >> stage
        scaled = (scale >> stage) & 1
        out_re = [0] * 128
        out_im = [0] * 128
        for i in range(128):
            if i % (2 * half) >= half:
                continue
            j = i + half
            values = []
            for v in (re[i] + re[j], im[i] + im[j], re[i] - re[j], im[i] - im[j]):
                v = (v + 1) >> 1 if scaled else v
                v, sat = saturate(v)
                overflow |= sat
                values.append(v)
            out_re[i], out_im[i] = values[0], values[1]
            exponent = (i % half) << stage
            if exponent == 0:
                out_re[j], out_im[j] = values[2], values[3]
            else:
                c = TWIDDLE_COS[exponent]
                s = TWIDDLE_SIN[exponent]
                pr, sat_r = saturate((values[2] * c - values[3] * s + 2 ** 16) >> 17)
                pi, sat_i = saturate((values[2] * s + values[3] * c + 2 ** 16) >> 17)
                overflow |= sat_r or sat_i
                out_re[j], out_im[j] = pr, pi
        re, im = out_re, out_im
    bins = [(re[bitrev7(k)], im[bitrev7(k)]) for k in range(65)]
    return bins, bin(scale & 0x7F).count("1"), overflow


def fft_float(samples):
    """Exact DFT of the Hann-windowed frame in sample units."""
    n = np.arange(128)
    window = np.sin(np.pi * n / 128) ** 2
    return np.fft.rfft(np.asarray(samples, dtype=float) * window)


# env

LOG_T = [int(math.floor(2 ** 14 * math.log2(1 + k / 16.0) + 0.5)) for k in range(17)]


def level_of(total, shift):
    if total == 0:
        return 0
    e = total.bit_length() - 1
    m = (total >> (e - 14) if e >= 14 else total << (14 - e)) - 2 ** 14
    k = m >> 10
    t = m % 1024
    frac = LOG_T[k] + ((LOG_T[k + 1] - LOG_T[k]) * t) // 1024
    return min(max(64 * e + (frac + 128) // 256 + 128 * shift - 512, 0), 4095)


def gain_table():
    table = [[0] * 32]
    for depth in (1, 2, 3):
        row = []
        for i in range(32):
            x = (i + 0.5) / 4
            row.append(int(math.floor(64 * math.log2(max(1 - depth * 2 ** (-x), 4.0 ** (-depth))) + 0.5)))
        table.append(row)
    return table


GAIN = gain_table()


def band_sums(bins, table, channels, low, high):
    sums = [0] * channels
    broadband = 0
    top = -1
    for index, re, im in bins:
        power = re * re + im * im
        if low <= index <= high:
            broadband += 256 * power
        entry = table[index] if index < len(table) else None
        if entry is None or not entry[2] or entry[0] >= channels:
            continue
        top = max(top, entry[0])
        weight = min(entry[1], 256)
        sums[top] += weight * power
        if top + 1 < channels:
            sums[top + 1] += (256 - weight) * power
    return sums, broadband


class NoiseFloor:
    def __init__(self, count):
        self.floor = [0] * count

    def update(self, index, level, rise, fall, depth):
        current = self.floor[index]
        snr = min(max(level - (current >> 8), -2048), 2047)
        d = 256 * level - current
        if d > 0:
            current += d >> rise
        elif d < 0:
            current += d >> fall
        self.floor[index] = current
        step = min(max(snr, 0), 511) >> 4
        gained = min(max(level + GAIN[depth][step], 0), 4095)
        return snr, gained


# feat

class Features:
    def __init__(self, channels):
        self.channels = channels
        self.peak = [0] * 4
        self.valley = [0] * 4
        self.smooth = 0
        self.low = 0
        self.high = 0

    def frame(self, levels, snrs, broadband, smooth_shift, modulation_shift, percentile_shift):
        n = self.channels
        out = [0] * 32
        for c in range(22):
            out[c] = levels[c] - 2048 if c < n else 0
        out[22] = broadband - 2048
        upper = sum(levels[c] for c in range(n) if c >= n // 2)
        lower = sum(levels[c] for c in range(n) if c < n // 2)
        out[23] = min(max((upper - lower) >> 3, -2048), 2047)
        for band in range(4):
            members = [c for c in range(n) if (4 * c) // n == band]
            energy = 256 * max(levels[c] for c in members)
            if energy >= self.peak[band]:
                self.peak[band] = energy
            else:
                self.peak[band] -= (self.peak[band] - energy) >> modulation_shift
            if energy <= self.valley[band]:
                self.valley[band] = energy
            else:
                self.valley[band] += (energy - self.valley[band]) >> modulation_shift
            out[24 + band] = min((self.peak[band] >> 8) - (self.valley[band] >> 8), 2047)
        out[28] = min(max(sum(snrs[c] for c in range(n)) >> 4, -2048), 2047)
        out[29] = min(max(broadband - (self.smooth >> 8), 0), 2047)
        self.smooth += (256 * broadband - self.smooth) >> smooth_shift
        step = (256 >> percentile_shift) if percentile_shift <= 8 else 0
        x = 256 * broadband
        if x > self.low:
            self.low += step
        elif x < self.low:
            self.low -= 9 * step
        if x > self.high:
            self.high += 9 * step
        elif x < self.high:
            self.high -= step
        self.low = min(max(self.low, 0), 2 ** 20 - 1)
        self.high = min(max(self.high, 0), 2 ** 20 - 1)
        out[30] = (self.low >> 8) - 2048
        out[31] = (self.high >> 8) - 2048
        return out


# arb

class Arbiter:
    def __init__(self, strategies):
        self.strategies = strategies
        self.active = 0
        self.previous = 0
        self.fading = 0
        self.blend = 256
        self.held = 0
        self.k = 0
        self.request = None
        self.count = 0
        self.tokens = [0] * 16
        self.refill = 0
        self.pending = None
        self.voted = False
        self.end_flag = False
        self.next_blend = 0
        self.switches = 0

    def vote(self, vote, cfg, image_error):
        s_count = self.strategies
        dwell = max(cfg["dwell_frames"], cfg["crossfade_frames"])
        request = None
        kind = None
        if cfg["override_enable"]:
            request, kind = cfg["override_strategy"] % s_count, "override"
        elif image_error or vote["error"]:
            request, kind = cfg["fallback"] % s_count, "fallback"
        elif vote["winner"] != self.active and vote["sums"][vote["winner"]] >= vote["sums"][self.active] + cfg["margin"]:
            request, kind = vote["winner"], "tree"
        if request == self.active:
            request = None
        if request is None:
            self.request = None
            self.count = 0
        elif request == self.request:
            self.count = min(self.count + 1, 15)
        else:
            self.request = request
            self.count = 1
        switch = False
        if request is not None:
            if kind == "tree":
                switch = (self.held >= dwell and self.count >= cfg["confirm_frames"]
                          and self.tokens[vote["bucket"]] >= 1)
            else:
                switch = self.held >= dwell
        if switch:
            self.pending = (request, cfg["crossfade_frames"] != 0)
            self.request = None
            self.count = 0
            if kind == "tree":
                self.tokens[vote["bucket"]] -= 1
        self.voted = True

    def frame_start(self, cfg):
        if self.pending is not None:
            self.previous = self.active
            self.active = self.pending[0]
            self.held = 1
            self.k = 0
            if self.pending[1]:
                self.fading = 1
                self.blend = 0
            else:
                self.fading = 0
                self.blend = 256
            self.pending = None
            self.switches += 1
        else:
            self.held = min(self.held + 1, 65535)
            if self.fading:
                self.k += 1
                if self.end_flag:
                    self.fading = 0
                    self.blend = 256
                else:
                    self.blend = self.next_blend
        if self.refill + 1 >= cfg["refill_frames"]:
            self.refill = 0
            for bucket in range(16):
                if self.tokens[bucket] < cfg["bucket_depth"]:
                    self.tokens[bucket] += 1
        else:
            self.refill += 1
        self.voted = False
        if self.fading:
            frames = cfg["crossfade_frames"]
            self.end_flag = self.k + 1 >= frames
            if not self.end_flag:
                self.next_blend = (256 * (self.k + 1)) // frames

    def state(self):
        return (self.active, self.previous, self.fading, self.blend)


# sel

def select(candidates, count, all_channel):
    """candidates: list of (channel, gained). Returns the selected channels in ascending order."""
    ranked = sorted(candidates, key=lambda item: (-item[1], item[0]))
    chosen = ranked if all_channel else ranked[:min(max(count, 4), 12)]
    return sorted(channel for channel, _ in chosen)


# map

def curve(points, level_offset):
    g = level_offset >> 6
    f = level_offset % 64
    if g >= 16:
        g, f = 16, 0
    upper = points[g + 1] if g < 16 else points[16]
    return points[g] + (((upper - points[g]) * f + 32) >> 6)


def map_code(level, cfg, tables, strategy, electrode_count, strategies):
    """Returns (present, electrode, code) for one selected channel record."""
    channel = level[0]
    value = level[1]
    sensitivity = model.signed(cfg["sensitivity"], 12)
    offset_level = min(max(value + sensitivity, 0), 4095)
    electrode = tables["electrode"][channel]
    if offset_level < cfg["base_level"] or electrode >= electrode_count:
        return 0, 0, 0
    x = offset_level - cfg["base_level"]
    active_curve = curve(tables["curves"][strategy[0] % strategies], x)
    if strategy[2]:
        previous_curve = curve(tables["curves"][strategy[1] % strategies], x)
        blend = min(strategy[3], 256)
        p = previous_curve + (((active_curve - previous_curve) * blend + 128) >> 8)
    else:
        p = active_curve
    volume = cfg["volume"] + (cfg["volume"] >> 7)
    t_code = tables["t"][electrode]
    c_code = tables["c"][electrode]
    r = (c_code - t_code) * volume
    return 1, electrode, t_code + ((p * r + 2 ** 23) >> 24)


# stim

# cycles from the take to the ceiling sample, and the extra cycles of a ramp step's ceiling
CEILING_SAMPLE = 1
CEILING_RAMP_CYCLES = 16


class Scheduler:
    def __init__(self, channels, spacing_min):
        self.channels = channels
        self.spacing_min = spacing_min
        self.reset()

    def reset(self):
        self.due = [0] * self.channels
        self.carried = [0] * self.channels
        self.prev = None
        self.check_prev = None
        self.state = "normal"
        self.j = 0
        self.ceiling = 255
        self.selection = {}
        self.collecting = False
        self.frame_id = None
        self.ready = False
        self.ready_id = None
        self.dropped_id = None
        self.code_limit = [0] * 32
        self.violations = 0
        self.pending_violations = 0
        self.skips = 0
        self.skips_since_record = 0
        self.carried_in = 0
        self.frame_ceiling = 255
        self.sample = CEILING_SAMPLE
        self.steps = []
        self.ramp_step = False
        self.active = False

    def rebuild(self, limits, width):
        self.code_limit = [255 if width == 0 else min(255, limit // width) for limit in limits] + [0] * 32

    def map_record(self, record, frame_id):
        last, present, channel, electrode, code, zc_valid, zc_offset = record
        if not self.collecting:
            self.selection = {}
            self.frame_id = frame_id
            self.collecting = True
            if frame_id != self.dropped_id:
                self.dropped_id = None
        if present:
            self.selection[channel] = (electrode, code, zc_valid, zc_offset)
        if last:
            self.collecting = False
            if self.frame_id == self.dropped_id:
                self.dropped_id = None
            else:
                self.ready = True
                self.ready_id = self.frame_id

    def clear_lockout(self):
        self.state = "normal"
        self.ceiling = 255
        self.j = 0

    def violation(self, cleared=False):
        # the state moves when the refused record leaves the FIFO, which the caller times
        self.pending_violations -= 1
        if self.state == "normal" and not cleared:
            self.state = "ramp"
            self.j = 0

    def slot(self, window, take, drop, frame_id, cfg, period, n_ticks, limits, ramp_frames, clear=None,
             coarse=0):
        """One slot; returns the records handed to the link for a take (terminator included). clear is
        the cycle of the next clear_lockout command counted from the take (-1 for the slot cycle), or None.
        coarse is the step of the slot in samples, which moves the epoch by 125 ticks each on top of the
        new window."""
        spacing = max(cfg["spacing"], self.spacing_min)
        step = window + model.TICKS_PER_SAMPLE * coarse
        self.ramp_step = False
        if self.state == "ramp":
            self.j += 1
            if self.j >= ramp_frames:
                self.state = "locked"
            else:
                self.ceiling = (255 * (ramp_frames - self.j)) // ramp_frames
                self.ramp_step = True

        # A clear in the slot cycle wins over the step, so the frame is not empty. A ramp step still
        # starts its ceiling computation and delays the sample.
        if clear == -1:
            self.clear_lockout()

        empty = (not cfg["enable"]) or self.state == "locked" or n_ticks + window < model.HOLDOFF_TICKS
        active = take and not empty
        self.active = active
        self.carried_in = sum(self.carried) if active else 0
        for c in range(self.channels):
            self.due[c] -= 16 * step
            if self.due[c] < 0 and not (self.carried[c] and active):
                self.due[c] = 16 * 64 * c
            if active and c in self.selection and self.selection[c][2]:
                self.due[c] = 16 * self.selection[c][3]
            self.carried[c] = 0
        if self.prev is not None:
            self.prev = (self.prev[0] - step, self.prev[1] - step)
        if self.check_prev is not None:
            self.check_prev = (self.check_prev[0] - step, self.check_prev[1] - step)
        if drop:
            self.ready = False
            self.dropped_id = frame_id
        self.skips = 0
        self.steps = []
        if not take:
            return None
        self.ready = False
        self.dropped_id = None
        self.sample = CEILING_SAMPLE + (CEILING_RAMP_CYCLES if self.ramp_step else 0)
        # a clear before the sample cycle gives the whole frame the ceiling of the normal state
        self.frame_ceiling = 255 if clear is not None and clear < self.sample else self.ceiling
        records = []
        if active:
            records = self._interleave(window, cfg, max(period, 16 * spacing), spacing)
        records = [self._check(record, window, cfg, spacing, limits) for record in records]
        return records + [(1, 0, 0, 0, 0, 0, 0)]

    def _interleave(self, window, cfg, period, spacing):
        width = cfg["width"]
        gap = cfg["gap"]
        length = 2 * width + gap
        records = []
        selected = sorted(self.selection)
        if not selected:
            return records
        while True:
            earliest = 0
            if self.prev is not None:
                earliest = max(self.prev[1] + cfg["min_gap"], self.prev[0] + spacing, 0)

            # catch-up, with the periods of the channel furthest behind kept per step
            furthest = 0
            for c in selected:
                channel_period = 16 * window if self.selection[c][2] else period
                if 16 * earliest >= self.due[c] + channel_period:
                    skipped = (16 * earliest - self.due[c]) // channel_period
                    self.due[c] += skipped * channel_period
                    furthest = max(furthest, skipped)
                    self.skips_since_record += skipped
            self.steps.append(furthest)

            channel = min(selected, key=lambda c: (self.due[c], c))
            electrode, code, zc_valid, _ = self.selection[channel]
            start = max(self.due[channel] >> 4, earliest)
            if start >= window:
                break
            if not records:
                self.skips = self.skips_since_record
            self.skips_since_record = 0
            self.prev = (start, start + length)
            self.due[channel] += 16 * window if zc_valid else period
            code = min(code, self.code_limit[electrode], self.frame_ceiling)
            records.append((0, 1, electrode, width, gap, code, start))
        for c in selected:
            if self.due[c] < 16 * window:
                self.carried[c] = 1
        return records

    def _check(self, record, window, cfg, spacing, limits):
        _, _, electrode, width, gap, code, offset = record
        limit = limits[electrode] if electrode < len(limits) else 0
        bad = offset >= window or width < 2 or gap < 1 or code * width > limit
        if self.check_prev is not None:
            bad |= offset < self.check_prev[1] + cfg["min_gap"] or offset < self.check_prev[0] + spacing
        if bad:
            self.violations += 1
            self.pending_violations += 1
            return (0, 0, 0, 0, 0, 0, 0)
        self.check_prev = (offset, offset + 2 * width + gap)
        return record


class ZeroCrossing:
    """Biquads of the apical channels and the first positive-going crossing of each in the hop."""

    def __init__(self, filters=4):
        self.filters = filters
        self.reset()

    def reset(self):
        self.clear_state()
        self.first = [None] * self.filters
        self.index = 0
        self.whole = False

    def clear_state(self):
        self.x = [0, 0]
        self.y = [[0, 0] for _ in range(self.filters)]

    def sample(self, x, coefficients, enable):
        for k in range(self.filters):
            b0, b1, b2, a1, a2 = coefficients[8 * k:8 * k + 5]
            y1, y2 = self.y[k]
            acc = b0 * x + b1 * self.x[0] + b2 * self.x[1] - a1 * y1 - a2 * y2
            y = min(max((acc + (1 << 15)) >> 16, -(1 << 19)), (1 << 19) - 1)
            if (enable >> k) & 1 and self.first[k] is None and y1 < 0 <= y:
                self.first[k] = 125 * self.index
            self.y[k] = [y, y1]
        self.x = [x, self.x[0]]
        self.index += 1

    def boundary(self, commit):
        """Crossings of the hop that ends here, then the start of the next hop."""
        found = [(1, offset) if self.whole and offset is not None else (0, 0) for offset in self.first]
        self.first = [None] * self.filters
        self.index = 0
        self.whole = not commit
        if commit:
            self.clear_state()
        return found

    def wake(self):
        self.clear_state()
        self.whole = False


class Telemetry:
    """Request sequencer, answer checks and sticky results of the back-telemetry path, with the
    interrupt status of every unit and the sticky image error and overflow flags."""

    IRQ_BITS = {"image_error": 0, "checker": 1, "telemetry": 2, "compliance": 3, "fault": 4, "drop": 5,
                "overflow": 6}
    LINK_EVENTS = ("telemetry", "compliance", "fault")

    def __init__(self, electrodes):
        self.electrodes = electrodes
        self.active = None
        self.host = None
        self.host_since = 0
        self.robin = 0
        self.next_id = 0
        self.idle_since = 0
        self.fault = 0
        self.compliance = 0
        self.failure = 0
        self.failures = 0
        self.table = [0] * electrodes
        self.irq_status = 0
        self.irq_enable = 0
        self.image_error = 0
        self.overflow = 0
        self.scheduled = []
        self.unit_events = []
        self.events = []
        self.ambiguous = []
        self.irq_history = []
        self.fault_history = []

    def note(self, cycle):
        self.settle(cycle)
        self.record(cycle)

    def record(self, cycle):
        irq = int(bool(self.irq_status & self.irq_enable))
        if not self.irq_history or self.irq_history[-1][1] != irq:
            self.irq_history.append((cycle, irq))
        if not self.fault_history or self.fault_history[-1][1] != self.fault:
            self.fault_history.append((cycle, self.fault))

    def event(self, cycle, name):
        self.settle(cycle)
        if name in self.LINK_EVENTS:
            self.events.append((cycle, name))
        self.irq_status |= 1 << self.IRQ_BITS[name]
        self.record(cycle)

    def unit_event(self, cycle, name):
        """Event pulse of wci_tree (image_error) or wci_fft (overflow) in cycle."""
        # the tree flag rises with its vote, the fft flag one cycle after the pulse
        flag = cycle if name == "image_error" else cycle + 1
        self.scheduled += [(flag, 0, name), (cycle + 1, 1, name)]
        self.unit_events.append((cycle, name))
        self.scheduled.sort()

    def settle(self, cycle):
        """Applies the unit events that have taken effect before cycle."""
        while self.scheduled and self.scheduled[0][0] < cycle:
            at, kind, name = self.scheduled.pop(0)
            if kind == 0:
                setattr(self, name, 1)
            else:
                self.irq_status |= 1 << self.IRQ_BITS[name]
            self.record(at)

    def cut(self, cycle):
        """Unit events still to come when reset is asserted in cycle never happen."""
        self.settle(cycle)
        self.scheduled = []

    def write_status(self, cycle, clear=0, enable=None):
        # an event in the access cycle of the write takes effect at cycle, after the clear, so its bit stays set
        self.settle(cycle)
        self.irq_status &= ~clear
        if enable is not None:
            self.irq_enable = enable
        self.record(cycle)

    def start(self, cfg):
        since = self.idle_since
        if self.host is not None:
            electrode, robin = self.host, False
            since = max(since, self.host_since)
            self.host = None
        elif cfg["telemetry_enable"]:
            electrode, robin = self.robin, True
        else:
            return
        self.active = {"electrode": electrode, "robin": robin, "retries": 0, "pending": True,
                       "since": since, "waiting": False}

    def frame(self, slot, length, cfg):
        """Telemetry field of the frame sent at slot, with length bits."""
        if self.active is None:
            self.start(cfg)
        request = self.active
        if request is None or not request["pending"]:
            return 0
        self.check_slot(slot, request)
        if request["since"] > slot:
            return 0
        request["pending"] = False
        request["id"] = self.next_id
        self.next_id = (self.next_id + 1) % 4
        request["end"] = slot + 32 * length
        request["deadline"] = self.deadline(request, cfg)
        request["waiting"] = True
        return 0x80 | request["id"] << 5 | request["electrode"]

    def check_slot(self, slot, request):
        """A pending request too close to the slot cannot be ordered against it."""
        if abs(slot - request["since"]) < 16:
            self.ambiguous.append("request started %d cycles from the slot at %d" % (request["since"] - slot, slot))

    @staticmethod
    def deadline(request, cfg):
        """Last counted cycle of the attempt under the timeout_ticks of cfg."""
        return request["end"] + 32 * max(cfg["timeout_ticks"], 1)

    def expire(self, cycle, cfg):
        """Time-outs whose last counted cycle lies before cycle."""
        request = self.active
        if request is not None and request["waiting"] and request["deadline"] < cycle:
            self.timed_out(request, cfg)
        self.settle(cycle)

    def timed_out(self, request, cfg):
        self.attempt_failed(request["deadline"], cfg)

    def answer(self, cycle, answer_id, electrode, impedance, corrupted, compliance, cfg):
        request = self.active
        if request is None or not request["waiting"] or cycle <= request["end"]:
            return
        if abs(cycle - request["deadline"]) < 64:
            self.ambiguous.append("answer %d cycles from the time-out at %d" % (cycle - request["deadline"], cycle))
        if cycle > request["deadline"]:
            self.attempt_failed(request["deadline"], cfg)
            return
        if corrupted or answer_id != request["id"] or electrode != request["electrode"]:
            self.attempt_failed(cycle, cfg)
            return
        if electrode < self.electrodes:
            self.table[electrode] = 1 << 16 | impedance
            if impedance > cfg["open_threshold"] or impedance < cfg["short_threshold"]:
                self.fault |= 1 << electrode
                self.event(cycle, "fault")
            flags = compliance & ((1 << self.electrodes) - 1)
            if flags:
                self.compliance |= flags
                self.event(cycle, "compliance")
        self.finish(cycle)

    def attempt_failed(self, cycle, cfg):
        request = self.active
        request["waiting"] = False
        if request["retries"] < cfg["retry_limit"]:
            request["retries"] += 1
            request["pending"] = True
            request["since"] = cycle + 1
            return
        self.failure = 1
        self.failures += 1
        self.event(cycle, "telemetry")
        self.finish(cycle)

    def finish(self, cycle):
        if self.active["robin"]:
            self.robin = (self.robin + 1) % self.electrodes
        self.active = None
        self.idle_since = cycle + 1

    def clear(self, cycle, value):
        self.settle(cycle)
        if value & (1 << 0):
            self.image_error = 0
        if value & (1 << 2):
            self.overflow = 0
        if value & (1 << 3):
            self.fault = 0
        if value & (1 << 4):
            self.compliance = 0
        if value & (1 << 5):
            self.failure = 0
        self.record(cycle)
