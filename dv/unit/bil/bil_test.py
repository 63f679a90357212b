"""Scenario generator for the wci_bil unit testbench, and the call of the reference checker.

The generator only builds stimulus: commits, stimulation status and the bits of the other
processor. Every expected value comes from the reference model through dv/model/check_bil.py.
The swing and holdover_* scenarios are also checked, from their own log, for the case they were
written for.
"""

import bisect
import functools
import os
import random
import re
import subprocess
import sys

RESET_EDGES = 4
SAMPLE = 4000
TICK = 32
BOUNDARY_PHASE = 512
SLOT_PHASE = 2912
FIRST_BOUNDARY = 7 * SAMPLE + BOUNDARY_PHASE
TX_DELAY_TICKS = 16
SYNC_BITS = 8

ROOT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..")
MODEL_DIR = os.path.join(ROOT, "dv", "model")
CHECKER = os.path.join(MODEL_DIR, "check_bil.py")
PACKAGE = os.path.join(ROOT, "rtl", "pkg", "wci_bil_types.svh")

sys.path.insert(0, MODEL_DIR)
import wci_bil_model as model  # noqa: E402
from wci_bil_model import encode as message  # noqa: E402


def reset_values():
    """Field values of BIL_CFG_RESET, so that the defaults follow the register block."""
    with open(PACKAGE) as handle:
        text = handle.read()
    body = re.search(r"BIL_CFG_RESET\s*=\s*'\{(.*?)\};", text, re.S).group(1)
    values = {}
    for name, literal in re.findall(r"(\w+)\s*:\s*([^,\s]+)", body):
        if literal == "'0":
            values[name] = 0
            continue
        match = re.fullmatch(r"\d+'s?d(\d+)", literal)
        if not match:
            raise SystemExit(f"cannot read the reset value {literal} of {name} in {PACKAGE}")
        values[name] = int(match.group(1))
    return values


RESET = reset_values()
FIELDS = ("role", "interval", "offset", "latency", "lock_window", "unlock_window", "kp_shift",
          "ki_shift", "lock_count", "loss_count", "settle_window")


def words(**fields):
    unknown = set(fields) - set(FIELDS)
    if unknown:
        raise SystemExit(f"unknown bil fields {sorted(unknown)}")
    f = {name: fields.get(name, RESET[name]) for name in FIELDS}
    w0 = f["role"] | (f["interval"] << 8) | ((f["offset"] & 0xFFFF) << 16)
    w1 = f["latency"] | (f["lock_window"] << 16) | (f["unlock_window"] << 24)
    w2 = f["kp_shift"] | (f["ki_shift"] << 8) | (f["lock_count"] << 16) | (f["loss_count"] << 24)
    w3 = f["settle_window"]
    return w0, w1, w2, w3


def placement(rng, ts, raw):
    """Offset and latency that put a message with timestamp ts at the raw error raw."""
    arrival = TICK * (TX_DELAY_TICKS + SYNC_BITS - 1)
    offset = -((ts - arrival - raw) // TICK) + rng.randrange(100)
    latency = ts - arrival + TICK * offset - raw
    assert 0 <= latency < 65536 and -32768 <= offset < 32768
    return offset, latency


class Scenario:
    def __init__(self, name, seed):
        self.name = name
        self.rng = random.Random(f"bil-{name}-{seed}")
        self.lines = []
        self.end = (-1, 0)
        self.hop = 8
        self.fields = {}

    def at(self, slot_ref, delta, text, boundary=False):
        """An item delta cycles after a slot or a boundary of the unit's own grid, counted from
        zero since the start, or after the start itself for a negative reference."""
        if slot_ref < 0:
            delta += RESET_EDGES
        self.lines.append(f"{'atb' if boundary else 'at'} {slot_ref} {delta} {text}")

    def commit(self, slot_ref, delta, hop=None, **fields):
        """Shadow write and commit request, applied by the bench at the next boundary."""
        if hop is not None:
            self.hop = hop
        self.fields.update(fields)
        image = " ".join(f"{word:x}" for word in words(**self.fields))
        self.at(slot_ref, delta, f"cfg {image} {self.hop:x}")

    def stim(self, slot_ref, delta, stimulating, lockout, asleep):
        self.at(slot_ref, delta, f"stim {stimulating:x} {lockout:x} {asleep:x}")

    def reset(self, slot_ref, delta, cycles):
        self.at(slot_ref, delta, f"reset {cycles:x}")

    def burst(self, slot_ref, delta, bits, spacing=TICK, jitter=0, gaps=None, boundary=False):
        """Bits one spacing apart, with a random late cycle of the synchronizer and extra gaps
        before given bit indices."""
        offsets = []
        t = 0
        for j in range(len(bits)):
            if j:
                t += spacing
            if gaps and j in gaps:
                t += gaps[j]
            offsets.append(t + (self.rng.randrange(jitter + 1) if jitter else 0))
        pairs = " ".join(f"{o} {b}" for o, b in zip(offsets, bits))
        self.at(slot_ref, delta, f"burst {len(bits)} {pairs}", boundary)

    def finish(self, slot_ref, delta):
        if slot_ref < 0:
            delta += RESET_EDGES
        self.end = (slot_ref, delta)

    def text(self):
        return "\n".join(self.lines + [f"end {self.end[0]} {self.end[1]}"]) + "\n"


class Peer:
    """The other processor on its own grid in absolute cycles: its slots, with a frequency
    offset, and the bits of its messages after the radio latency."""

    def __init__(self, scenario, first_slot, hop, ppm=0.0, role=0, latency=0, jitter=1):
        self.s = scenario
        self.first_slot = first_slot
        self.hop = hop
        self.period = SAMPLE * hop * (1.0 + ppm * 1e-6)
        self.role = role
        self.latency = latency
        self.jitter = jitter

    def slot_cycle(self, k):
        return self.first_slot + k * self.period

    def send(self, k, status=0, hop=None, slot=None, corrupt=None):
        bits = message(self.role, hop or self.hop, k if slot is None else slot, status)
        if corrupt is not None:
            bits[corrupt] ^= 1
        start = round(self.slot_cycle(k) + TICK * TX_DELAY_TICKS + self.latency)
        self.s.burst(-1, start, bits, jitter=self.jitter)


def follower_slot(k, hop):
    """Cycle of the k-th slot of an uncorrected grid that keeps one hop after its first slot."""
    return FIRST_BOUNDARY + (SLOT_PHASE - BOUNDARY_PHASE) + k * SAMPLE * hop


# scenarios

# gains of the cases that do not test the loop itself
ROUTINE_GAINS = {"kp_shift": 8, "ki_shift": 13}


def build_rx_errors(build):
    """Bursts of the wrong length, sync word and CRC, and bursts split or joined by the gaps
    between their bits, at a follower and at a leader."""
    s = Scenario("rx_errors", build)
    hop = 4
    s.commit(-1, 100, hop=hop, role=2, latency=40, offset=0, **ROUTINE_GAINS)
    good = message(0, hop, 7, 0b0110)
    slot = 0
    for bits, kwargs in [
        (good[:41], {}),
        (good + [1], {}),
        (good + [0, 1, 1], {}),
        (good[:8] + good[8:30], {}),
        ([b ^ (j == 3) for j, b in enumerate(good)], {}),
        ([b ^ (j == 0) for j, b in enumerate(good)], {}),
        ([b ^ (j == 7) for j, b in enumerate(good)], {}),
        ([b ^ (j == 12) for j, b in enumerate(good)], {}),
        ([b ^ (j == 41) for j, b in enumerate(good)], {}),
        ([b ^ (j == 30) for j, b in enumerate(good)], {}),
        (good, {"spacing": 40}),
        (good, {"spacing": 64}),
        (good, {"spacing": 20, "jitter": 3}),
        (good, {"gaps": {20: 64}}),
        (good, {"gaps": {20: 96}}),
        (good, {"gaps": {5: 200}}),
        (message(0, hop, 9, 0), {}),
        ([1] * 3, {}),
        ([0] * 42, {}),
    ]:
        s.burst(slot, 3000 + s.rng.randrange(400), bits, **kwargs)
        slot += 3
    # the same errors at a leader
    s.commit(slot, 100, role=1)
    slot += 2
    for bits in (good[:41], good + [0], message(1, hop, 3, 1), [b ^ (j == 2) for j, b in
                                                              enumerate(message(1, hop, 3, 1))],
                 [b ^ (j == 25) for j, b in enumerate(message(1, hop, 4, 1))]):
        s.burst(slot, 2000 + s.rng.randrange(400), bits)
        slot += 2
    s.finish(slot + 2, 100)
    return s


def single_messages(s, slot, hop, targets):
    """One steering message per target raw error, each four slots apart: the commit that places
    it, the message, and the role cleared and set again, so every case starts unlocked with W at
    zero and no correction waiting."""
    pc = SAMPLE * hop
    for raw in targets:
        ts = s.rng.randrange(3000, min(pc, 60000) - 3000)
        offset, latency = placement(s.rng, ts, raw)
        s.commit(slot, 200, offset=offset, latency=latency)
        s.burst(slot + 1, ts - TICK * (SYNC_BITS - 1), message(0, hop, slot, 0))
        s.commit(slot + 2, 200, role=1)
        s.commit(slot + 3, 200, role=2)
        slot += 4
    return slot


def build_wrap(build):
    """Raw errors at and around plus and minus Pc/2, and several frame periods away."""
    s = Scenario("wrap", build)
    hop = 4 if build == "small" else 8
    pc = SAMPLE * hop
    s.commit(-1, 100, hop=hop, role=2, interval=1, **ROUTINE_GAINS)
    targets = [pc // 2 - 1, pc // 2, -pc // 2, -pc // 2 - 1, pc // 2 + 1, -pc // 2 + 1,
               3 * pc + 5, -5 * pc - 7, 7 * pc + pc // 2, -8 * pc - pc // 2 - 1, 0, -1]
    slot = single_messages(s, 1, hop, targets)
    s.finish(slot + 1, 100)
    return s


def build_coarse_ends(build):
    """Errors just past the coarse limit on both sides and on it, for the smallest, the largest
    and an odd hop, so k reaches 1 and hop - 1."""
    s = Scenario("coarse_ends", build)
    s.commit(-1, 100, hop=4, role=2, **ROUTINE_GAINS)
    slot = 1
    for hop in (4, 32, 5):
        pc = SAMPLE * hop
        if hop != 4:
            s.commit(slot, 200, hop=hop)
            slot += 2
        targets = [2001, -2001, 2000, -2000]
        if hop != 32:
            targets += [2002 + 4000, -2001 - 4000, pc // 2 - 1, -pc // 2]
        slot = single_messages(s, slot, hop, targets)
    s.finish(slot + 1, 100)
    return s


def lock_setup(s, hop, offset, latency, error, ppm, **loop):
    """A follower from the first boundary and a leader whose grid is off by error cycles."""
    s.commit(-1, 100, hop=hop, role=2, offset=offset, latency=latency, **loop)
    first = follower_slot(0, hop) - TICK * offset + error
    return Peer(s, first, hop, ppm=ppm, latency=latency)


def build_lock(build, name="lock", **gains):
    """Acquisition from a grid more than a sample away, with a frequency offset: coarse steps,
    the loop and lock, with a locked follower sending at every opportunity. Then a phase jump of
    the leader beyond the unlock window, and a reset of the leader, which is silent for a while
    and comes back on a new grid with its slot count from zero."""
    s = Scenario(name, build)
    hop = 8 if build == "large" else 4
    peer = lock_setup(s, hop, offset=-40, latency=150, error=8150, ppm=40.0, **gains)
    slots, jump, silent, back = (230, 80, 120, 140) if hop == 8 else (330, 120, 170, 200)
    for k in range(2, slots):
        if k == jump:
            peer.first_slot += 120
        if k == back:
            peer.first_slot += 8100
        if silent <= k < back:
            continue
        peer.send(k, status=0b0110, slot=k - back if k >= back else k)
    s.stim(-1, 2_000_000, 1, 0, 0)
    s.stim(-1, 2_500_000, 0, 1, 0)
    s.finish(-1, round(peer.slot_cycle(slots)) + 10000)
    return s


def build_saturation(build, name="saturation", **gains):
    """An error that saturates the loop, so W sits at its limit and I is frozen, until the
    error has come down."""
    s = Scenario(name, build)
    hop = 4
    peer = lock_setup(s, hop, offset=0, latency=60, error=-700, ppm=-60.0, lock_window=8,
                      lock_count=4, **gains)
    slots = 260
    for k in range(1, slots):
        peer.send(k)
    s.finish(-1, round(peer.slot_cycle(slots)) + 10000)
    return s


def build_holdover(build, name="holdover", **gains):
    """Lock, then silence for interval + 1 and for loss_count slots, then messages that do not
    steer (another hop, the follower role, errors), and reacquisition."""
    s = Scenario(name, build)
    hop = 4
    peer = lock_setup(s, hop, offset=25, latency=90, error=300, ppm=25.0, lock_count=6,
                      loss_count=12, interval=2, **gains)
    k = 1
    while k < 90:
        peer.send(k)
        k += 2
    # a short silence holds the frequency, a long one loses lock
    k += 6
    while k < 150:
        peer.send(k)
        k += 2
    k += 30
    for j in range(16):
        kind = j % 4
        if kind == 0:
            peer.send(k, hop=hop + 1)
        elif kind == 1:
            peer.send(k, corrupt=30)
        elif kind == 2:
            peer.role = 1
            peer.send(k)
            peer.role = 0
        else:
            peer.send(k, hop=2 * hop)
        k += 2
    while k < 300:
        peer.send(k)
        k += 2
    s.finish(-1, round(peer.slot_cycle(k)) + 10000)
    return s


def build_swing(build):
    """A phase that swings through the lock window with the loop gains at their lowest, so each
    error is set by the leader alone: every error is inside the lock window but moves by more
    than the settle window, and no lock may follow. Then errors that move by exactly the settle
    window at the edge of the lock window, which must lock."""
    s = Scenario("swing", build)
    hop = 8 if build == "large" else 4
    peer = lock_setup(s, hop, offset=-40, latency=150, error=0, ppm=0.0, kp_shift=31,
                      ki_shift=31)
    peer.jitter = 0
    base = peer.first_slot
    pattern = [0, 3] * 4 + [8, 5] * 4 + [-3, 0] * 4 + [6, 8] * 8
    for k, error in enumerate(pattern, 2):
        peer.first_slot = base + error
        peer.send(k)
    s.finish(-1, round(peer.slot_cycle(len(pattern) + 4)))
    return s


def build_holdover_kept(build, name, jump):
    """Lock on a leader 40 ppm away, so that the integral carries the drift. The last message
    before a silence is jump cycles off, and the leader returns to its grid after it. W falls
    back to the integral at the second slot without a message, and the first message after
    the silence must start from that integral. Silences of 4 slots and of 12 slots, the second
    beyond the loss count."""
    s = Scenario(name, build)
    hop = 8 if build == "large" else 4
    peer = lock_setup(s, hop, offset=-40, latency=150, error=150, ppm=40.0)
    k = 2
    for silence in (4, 12):
        for _ in range(100):
            peer.send(k)
            k += 1
        peer.first_slot += jump
        peer.send(k)
        peer.first_slot -= jump
        k += 1 + silence
    for _ in range(80):
        peer.send(k)
        k += 1
    s.finish(-1, round(peer.slot_cycle(k)) + 10000)
    return s


def build_conflict(build):
    """Valid messages with the own role and with another hop, at a follower and at a leader,
    and the peer record they leave."""
    s = Scenario("conflict", build)
    hop = 8
    s.commit(-1, 100, hop=hop, role=2, latency=0, **ROUTINE_GAINS)
    slot = 0
    for role, mhop, status in [(1, 8, 0b1000), (0, 9, 0b0001), (1, 4, 0b1111), (0, 32, 0b0100),
                               (1, 8, 0), (0, 8, 0b0010)]:
        s.burst(slot, 4000 + s.rng.randrange(8000), message(role, mhop, 200 + slot, status))
        slot += 2
    s.commit(slot, 300, role=1, interval=2)
    slot += 2
    for role, mhop, status in [(0, 8, 0b0011), (1, 8, 0b1010), (0, 16, 0), (1, 7, 0b0101),
                               (1, 8, 0b1001)]:
        s.burst(slot, 3000 + s.rng.randrange(8000), message(role, mhop, 17 * slot, status))
        slot += 2
    s.finish(slot + 3, 100)
    return s


def build_sending(build):
    """Start ticks of the leader and of the follower with the offset inside and at both clamps,
    every second opportunity while unlocked, interval above 1, a skipped opportunity while the
    previous message is still sent, and the status bits at the slot."""
    s = Scenario("sending", build)
    s.commit(-1, 100, hop=8, role=1, interval=1, **ROUTINE_GAINS)
    s.stim(-1, 20000, 1, 0, 0)
    s.stim(-1, 20000 + 32000 * 2, 1, 1, 0)
    s.stim(-1, 20000 + 32000 * 3, 0, 0, 1)
    slot = 5
    s.commit(slot, 100, interval=3)
    slot += 8
    s.commit(slot, 100, interval=0)
    slot += 3
    s.commit(slot, 100, role=2, interval=1, offset=0)
    slot += 6
    for hop, offset, interval in [(8, 137, 1), (8, 499, 1), (8, 500, 1), (8, 40000 - 65536, 1),
                                  (4, -249, 1), (4, -250, 1), (4, -31000, 1), (4, 249, 2),
                                  (32, -1999, 1), (32, 1999, 3), (5, -311, 1), (5, 312, 1)]:
        s.commit(slot, 100, hop=hop, offset=offset, interval=interval)
        slot += 7 if hop != 32 else 5
    s.finish(slot, 100)
    return s


def build_role_change(build):
    """Commits that change the role while a message is sent, a burst is open and a coarse step
    is pending, role 3 as off, and a reset of the unit."""
    s = Scenario("role_change", build)
    hop = 4
    s.commit(-1, 100, hop=hop, role=1, interval=1, **ROUTINE_GAINS)
    # leader message on the line at the boundary of the second interval
    s.commit(0, 600, role=2, latency=0, offset=0)
    s.burst(1, 1000, message(0, hop, 1, 0))
    s.burst(1, 12000, message(0, hop, 2, 0))
    s.commit(1, 13000, role=3)
    s.commit(3, 100, role=2)
    s.burst(4, 9000, message(0, hop, 3, 0))
    s.commit(4, 9100, role=1)
    s.commit(6, 100, role=2, offset=-100)
    s.burst(7, 9000, message(0, hop, 5, 0))
    s.burst(7, 13900, message(0, hop, 5, 0))
    s.commit(7, 14200, role=0)
    s.commit(9, 100, role=2)
    s.reset(11, 5000, 20)
    s.commit(11, 6000, role=2, hop=hop)
    s.burst(12, 3000, message(0, hop, 1, 0))
    s.finish(20, 100)
    return s


def build_edges(build):
    """Cases at the edges of the rules, each from an unlocked unit with W at zero: a message
    timed before the first slot after the role is set, a bit in the cycle of the third link tick
    after the bit before it, a burst closed in a slot cycle, and timestamps in the slot that
    ends a coarse step and in the cycle before it."""
    s = Scenario("edges", build)
    hop = 4
    s.commit(-1, 100, hop=hop, role=2, **ROUTINE_GAINS)
    s.burst(-1, FIRST_BOUNDARY + 100, message(0, hop, 0, 0))

    # bit 19 one cycle after a link tick, bit 20 in the cycle of the third tick after it
    s.burst(1, 3009, message(0, hop, 1, 0), gaps={20: 2 * TICK - 1})
    s.commit(2, 200, role=1)
    s.commit(3, 200, role=2)

    # the tick three ticks after the last bit is the slot
    s.burst(4, SAMPLE * hop - 3 * TICK + 1 - 41 * TICK, message(0, hop, 4, 0))
    s.commit(5, 200, role=1)
    s.commit(6, 200, role=2)

    # a coarse step from a message after slot 7, then the timestamp of the next message in the
    # slot that carries the step and in the cycle before
    for slot, early in ((7, 0), (11, 1)):
        offset, latency = placement(s.rng, 5000, 5000)
        s.commit(slot - 1, 200, offset=offset, latency=latency)
        s.burst(slot, 5000 - TICK * (SYNC_BITS - 1), message(0, hop, slot, 0))
        s.burst(slot + 1, SLOT_PHASE - BOUNDARY_PHASE - early - TICK * (SYNC_BITS - 1),
                message(0, hop, slot + 1, 0), boundary=True)
        s.commit(slot + 1, 200, role=1)
        s.commit(slot + 2, 200, role=2)
    s.finish(16, 100)
    return s


def build_judged_slot(build):
    """Steering messages closed in a slot cycle, which clear the count in place of the slot's increment
    and so skip its holdover and loss checks: at a count of interval + 1 while locked, at the loss
    count, a coarse request with W apart from I, and decisions that unlock and lock the unit in a slot
    at which it sends. A message with another hop closed in a slot cycle at the loss count does not
    steer, so that slot counts and unlocks. Each message is placed by its error, and one that must close
    at the next slot has its bits after the sync word spread out so that its last bit comes 80 cycles
    before that slot. The gains leave I at zero and set W to the error, so that a holdover shows as W
    returning to zero."""
    s = Scenario("judged_slot", build)
    hop = 4
    interval_cycles = SAMPLE * hop
    arrival = 14200
    sync_delay = TICK * (TX_DELAY_TICKS + SYNC_BITS - 1)
    s.commit(-1, 100, hop=hop, role=2, interval=1, offset=0, latency=arrival - sync_delay, kp_shift=16,
             ki_shift=31, lock_window=8, settle_window=2, lock_count=2, loss_count=8, unlock_window=64)

    def send(slot, error, at_slot=False, sent_hop=hop):
        stamp = arrival + error
        gaps = None
        if at_slot:
            spread = interval_cycles - 80 - (stamp + TICK * (model.MESSAGE_BITS - SYNC_BITS))
            steps = model.MESSAGE_BITS - SYNC_BITS
            assert 0 <= spread <= steps * (TICK - 8)
            gaps = {SYNC_BITS + j: spread // steps + (j < spread % steps) for j in range(steps)}
        s.burst(slot, stamp - TICK * (SYNC_BITS - 1), message(0, sent_hop, slot, 0), gaps=gaps)

    # lock on errors 0, 1 and 2, so W = 2 and I = 0
    for slot, error in ((1, 0), (2, 1), (3, 2)):
        send(slot, error)
    # count 2 = interval + 1 in the slot of the judgement, no holdover
    send(4, 3, at_slot=True)
    # loss_count 2, so the count reaches both limits there, no unlock
    s.commit(5, 200, loss_count=2)
    send(5, 3)
    send(6, 4, at_slot=True)
    # loss_count 4, with a holdover at count 2 before, no unlock at count 4
    s.commit(7, 200, loss_count=4)
    send(7, 4)
    send(10, 5, at_slot=True)
    s.commit(11, 200, loss_count=8)

    # unlock in slot 13, which sends while locked
    send(11, 5)
    send(12, 100, at_slot=True)
    # run count 0, then 1, then lock in slot 17, which sends while unlocked
    send(13, 1)
    send(14, 1)
    send(16, 1, at_slot=True)

    # loss_count 2, and a message with another hop judged in slot 19 at count 2 unlocks
    s.commit(17, 200, loss_count=2)
    send(17, 1)
    send(18, 1, at_slot=True, sent_hop=hop + 1)

    # W = 100 and I = 0, then a coarse request at count 2 in slot 22
    arrival -= 3000
    s.commit(19, 200, loss_count=8, latency=arrival - sync_delay)
    send(20, 100)
    send(21, 3000, at_slot=True)
    s.finish(27, 100)
    return s


# checks that a scenario reached its case, from the observed log

DECISION_CYCLES = 200
WORD_LIMIT = 1 << 16


class Observed:
    """The unit's own log, with the steering messages the reference model found in it."""

    def __init__(self, path):
        self.results = model.replay(path)
        self.lines = self.results.lines
        self.problems = [text for _, text in self.results.failures[:3]]
        if len(self.results.segments) != 1:
            self.problems.append("a reset after the start of the log")
        self.status = [(line.cycle, tuple(line.fields)) for line in self.lines if line.kind == "status"]
        self.status_cycles = [cycle for cycle, _ in self.status]
        self.cfg = [line for line in self.lines if line.kind == "cfg"]
        self.messages = [cycle for cycle, _, _ in self.results.observations["steering"]]
        self.errors = [error for _, _, error in self.results.observations["steering"]]
        self.locks = [line.cycle for line in self.lines if line.kind == "event" and line.fields[0] == "lock"]

    def state(self, cycle):
        """Locked, phase error and W after the given cycle."""
        index = bisect.bisect_right(self.status_cycles, cycle) - 1
        return self.status[index][1] if index >= 0 else (0, 0, 0)

    def setting(self, cycle, name):
        value = None
        for line in self.cfg:
            if line.cycle <= cycle:
                value = line.fields[model.CFG_FIELDS.index(name)]
        return value

    def holdovers(self):
        """W changed in the cycle after a slot, with W before and after."""
        found = []
        for line in self.lines:
            if line.kind != "slot":
                continue
            before = self.state(line.cycle)
            after = self.state(line.cycle + 2)
            if after[2] != before[2]:
                found.append((line.cycle, before[2], after[2]))
        return found

    def integral_kept(self, cycle, held):
        """The first steering message after cycle shows that it started from the integral held."""
        later = [message for message in self.messages if message > cycle]
        if not later:
            return False, "no steering message after the holdover"
        _, error, freq = self.state(later[0] + DECISION_CYCLES)
        if abs(freq) >= WORD_LIMIT:
            return False, f"W saturated at {freq} after the message in cycle {later[0]}"
        integral = freq - ((error << 16) >> self.setting(later[0], "kp_shift"))
        return integral == held, (f"the message in cycle {later[0]} (error {error}, W {freq}) "
                                  f"started from the integral {integral}, held {held}")


def reached_swing(log):
    if not log.messages:
        return False, "no steering message"
    window = log.setting(log.messages[0], "lock_window")
    settle = log.setting(log.messages[0], "settle_window")
    count = log.setting(log.messages[0], "lock_count")
    longest, run, start, best = 0, 0, 0, (0, 0)
    previous = 0
    for index, error in enumerate(log.errors):
        if abs(error) <= window and abs(error - previous) > settle:
            run += 1
            if run == 1:
                start = index
            if run > longest:
                longest, best = run, (start, index)
        else:
            run = 0
        previous = error
    if longest < count:
        return False, f"{longest} swinging messages in the window, not {count}"
    first, last = log.messages[best[0]], log.messages[best[1]] + DECISION_CYCLES
    early = [cycle for cycle in log.locks if cycle <= last]
    if early:
        return False, f"lock in cycle {early[0]} during the swing from cycle {first} to {last}"
    if not log.locks:
        return False, "no lock once the errors settle"
    return True, f"{longest} swinging messages without lock, then lock in cycle {log.locks[0]}"


def reached_holdover(log, saturated):
    notes = []
    for cycle, before, held in log.holdovers():
        if held == 0 or (saturated and abs(before) != WORD_LIMIT):
            continue
        kept, note = log.integral_kept(cycle, held)
        notes.append(f"holdover in cycle {cycle} from W {before} to {held}: {note}")
        if not kept:
            return False, "; ".join(notes)
    if not notes:
        return False, "no holdover to a non-zero integral" + (" from a saturated W" if saturated else "")
    return True, "; ".join(notes)


def reached_judged_slot(log):
    decisions = [value for _, _, value in log.results.observations["slot decision"]]
    corners = {
        "locked at interval + 1 with W apart from I": lambda d: (
            d["locked"] and d["count"] >= d["interval"] + 1 and d["freq"] != d["integral"]),
        "locked at the loss count and kept": lambda d: d["locked"] and d["count"] >= d["loss_count"]
        and d["locked_after"],
        "coarse at interval + 1 with W apart from I": lambda d: (
            d["coarse"] and d["count"] >= d["interval"] + 1 and d["freq"] != d["integral"]),
        "unlocked while sending as locked": lambda d: d["sent_locked"] is True and not d["locked_after"],
        "locked while sending as unlocked": lambda d: d["sent_locked"] is False and d["locked_after"],
    }
    missed = [name for name, test in corners.items() if not any(test(d) for d in decisions)]
    others = [value for _, _, value in log.results.observations["slot without steering"]]
    if not any(d["locked"] and not d["locked_after"] and d["count"] >= d["loss_count"] for d in others):
        missed.append("unlocked by the loss count with a message that does not steer")
    if missed:
        return False, f"{len(decisions)} steering messages judged in a slot cycle, none {', none '.join(missed)}"
    return True, (f"{len(decisions)} steering messages judged in a slot cycle: " + ", ".join(corners)
                  + f", and {len(others)} other bursts, one unlocked by the loss count")


REACHED = {
    "swing": reached_swing,
    "holdover_integral": functools.partial(reached_holdover, saturated=False),
    "holdover_saturated": functools.partial(reached_holdover, saturated=True),
    "judged_slot": reached_judged_slot,
}


BUILDERS = {
    "rx_errors": build_rx_errors,
    "wrap": build_wrap,
    "coarse_ends": build_coarse_ends,
    "lock": functools.partial(build_lock, kp_shift=6, ki_shift=11),
    "saturation": functools.partial(build_saturation, kp_shift=3, ki_shift=10),
    "holdover": functools.partial(build_holdover, kp_shift=5, ki_shift=10),
    # the same loop cases at the reset gains of the register block
    "lock_reset_gains": functools.partial(build_lock, name="lock_reset_gains"),
    "saturation_reset_gains": functools.partial(build_saturation, name="saturation_reset_gains"),
    "holdover_reset_gains": functools.partial(build_holdover, name="holdover_reset_gains"),
    "swing": build_swing,
    # a last message inside the windows, and one beyond the unlock window that saturates W
    "holdover_integral": functools.partial(build_holdover_kept, name="holdover_integral", jump=5),
    "holdover_saturated": functools.partial(build_holdover_kept, name="holdover_saturated",
                                            jump=150),
    "conflict": build_conflict,
    "sending": build_sending,
    "role_change": build_role_change,
    "edges": build_edges,
    "judged_slot": build_judged_slot,
}


def main():
    if len(sys.argv) != 5 or sys.argv[1] not in ("gen", "check"):
        raise SystemExit("usage: bil_test.py gen|check <build> <scenario> <out>")
    action, build, case, out = sys.argv[1:]
    if action == "gen":
        with open(out + ".scn", "w") as f:
            f.write(BUILDERS[case](build).text())
        return
    if not os.path.exists(CHECKER):
        print(f"{case}: no reference checker {os.path.relpath(CHECKER)}, not checked")
        sys.exit(1)
    result = subprocess.run([sys.executable, "-B", CHECKER, "--unit", out + ".obs"])
    if result.returncode != 0:
        print(f"{case}: checker failed")
        sys.exit(1)
    log = Observed(out + ".obs")
    judged = len(log.results.observations["valid"]) + len(log.results.observations["discard"])
    timed = log.results.timed
    print(f"{case}: {judged} bursts judged, outputs in their decision cycle: "
          + (", ".join(f"cycle {offset} {timed[offset]}" for offset in sorted(timed)) or "none"))
    if judged and not timed:
        print(f"{case}: no output of a decision was checked in its cycle")
        sys.exit(1)
    if case in REACHED:
        reached, note = REACHED[case](log)
        if log.problems or not reached:
            print(f"{case}: case not reached: {'; '.join(log.problems + [note])}")
            sys.exit(1)
        print(f"{case}: reached: {note}")
    print(f"{case}: passed")


if __name__ == "__main__":
    main()
