"""Scenario generator and checker for the wci_link unit testbench."""

import random
import sys

from link_model import JUDGE_DELAY, RESULT_DELAY, BackReceiver, LinkConfig, LinkModel, back_frame

# table reads before and after each answer, as request cycles counted from the cycle of the
# completing bit. Class 0 leaves the unit clock to busy_o around the judge cycle, class 1 acks in
# the judge cycle and class 2 requests in the cycle after it.
PROBES = {0: (-6, 9), 1: (0, 9), 2: (-6, 2)}


def records_for(rng, count, electrodes):
    out = []
    offset = rng.randrange(0, 40)
    for _ in range(count):
        if rng.random() < 0.15:
            out.append(dict(present=0, last=0, electrode=0, width=0, gap=0, code=0, offset=0))
            continue
        out.append(dict(present=1, last=0, electrode=rng.randrange(electrodes),
                        width=rng.randrange(2, 256), gap=rng.randrange(1, 64),
                        code=rng.randrange(256), offset=offset & 0xFFF))
        offset += rng.randrange(63, 70)
    out.append(dict(present=0, last=1, electrode=0, width=0, gap=0, code=0, offset=0))
    return out


class AnswerPlan:
    """Answers of a case in the order they are sent, with the bit that completes each and the
    table reads around its judge cycle."""

    def __init__(self):
        self.receiver = BackReceiver()
        self.lines = []
        self.kinds = []
        self.pending = None

    def add(self, model, slot, request, answer, kind):
        req_id, electrode = request
        bits = back_frame(*answer[1:5], corrupt=kind == "crc", extra=kind == "length")
        done = self.receiver.feed(bits)
        if len(done) != 1:
            raise SystemExit(f"answer of slot {slot} completes {len(done)} frames")
        index, frame = done[0]
        judged = "good"
        if not frame["crc_ok"]:
            judged = "crc"
        elif (frame["req_id"], frame["electrode"]) != (req_id, electrode):
            judged = "id"
        if judged != {"electrode": "id", "length": "crc"}.get(kind, kind):
            raise SystemExit(f"answer of slot {slot} meant as {kind} is judged {judged}")
        probe = len(self.kinds) % len(PROBES)
        self.kinds.append((kind, probe))
        self.pending = (slot, electrode, model.table_word(electrode))
        return (index,) + PROBES[probe] + (electrode, "".join(str(b) for b in bits))

    def judged(self, model):
        slot, electrode, before = self.pending
        self.lines.append(f"I {slot} {before} {model.table_word(electrode)}")

    def reset(self):
        self.receiver = BackReceiver()


def build_case(case, electrodes):
    rng = random.Random(f"link-{case}-{electrodes}")
    model = LinkModel(electrodes)
    cfg = LinkConfig()
    cfg.keepalive_interval = 3
    cfg.retry_limit = 2
    cfg.timeout_ticks = 100
    cfg.open_threshold = 15000
    cfg.short_threshold = 300
    cfg.telemetry_enable = 1 if case == "telemetry" else 0
    model.cfg = cfg
    model.start_request()
    answers = AnswerPlan()
    misdirected = 0
    slots = []
    expected = []
    count = 60 if case == "telemetry" else 48
    for k in range(count):
        hop = 4 if k < count - 6 else 8
        awake = not (10 <= k < 20 or 40 <= k < 44)
        ready = 1
        if awake and rng.random() < 0.12:
            ready = rng.choice([0, 2])
        reset = case == "frames" and k == 30
        if reset:
            ready, nrec = 1, 6
        nrec = rng.randrange(0, 9) if hop == 4 else rng.randrange(0, 12)
        recs = records_for(rng, nrec, electrodes) if awake else []
        commands = []
        if case == "frames" and k in (5, 25):
            commands.append(("request", 3 if k == 5 else 9))
        if k == 33:
            commands.append(("clear_faults", 0))
        if k == 47:
            commands.append(("clear_compliance", 0))
        if case == "telemetry" and k == 52:
            commands.append(("clear_telemetry", 0))
        for kind, e in commands:
            model.command(kind, k, e)
        kind, bits, request = model.slot(k, hop, awake, ready == 1, recs)
        answer = None
        if request is not None:
            req_id, e = request
            outcome = rng.choice(["good", "good", "good", "crc", "id", "electrode", "silent"])
            if k < 8:
                outcome = "good"
            # every second answer for the wrong electrode is sent one bit long instead
            if outcome == "electrode":
                misdirected += 1
                if misdirected % 2 == 0:
                    outcome = "length"
            imp = rng.choice([rng.randrange(300, 15000), rng.randrange(15001, 65536),
                              rng.randrange(0, 300), rng.randrange(300, 15000)])
            comp = rng.getrandbits(32) if rng.random() < 0.2 else 0
            if outcome != "silent":
                answer = (rng.randrange(20, 400),
                          req_id ^ (1 if outcome == "id" else 0),
                          e ^ (1 if outcome == "electrode" else 0), imp, comp)
                answer += answers.add(model, k, request, answer, outcome)
            model.answer(k, {"electrode": "id", "length": "crc"}.get(outcome, outcome), imp, comp)
            if answer is not None:
                answers.judged(model)
        slots.append((hop, int(awake), ready, recs, commands, answer, int(reset)))
        if reset:
            assert kind == "take" and answer is None
            events, changes = model.events, model.changes
            if model.fault or model.compliance:
                changes.append(f"X reset {k} 0 0")
            model = LinkModel(electrodes)
            model.events, model.changes = events, changes
            model.cfg = cfg
            model.start_request()
            answers.reset()
            continue
        if kind in ("take", "keepalive"):
            expected.append(f"F {k} " + "".join(str(b) for b in bits))
        elif kind == "drop":
            expected.append(f"D {k}")
    expected += final_lines(model, electrodes, answers=answers)
    if case == "telemetry" and (model.skipped == 0 or model.fault == 0):
        raise SystemExit("telemetry case exercises no faulted-electrode skip")
    if case == "telemetry":
        require_answers(answers, model)
    return cfg, slots, expected


def require_answers(answers, model):
    """Every kind of rejected answer, an accepted answer that raises fault_event in each probe
    class, and compliance_event with the clock left to busy_o at the edge that ends the judge cycle
    (class 0 or 2) and at the edge after it (class 0 or 1)."""
    missing = {"crc", "id", "electrode", "length"} - {kind for kind, _ in answers.kinds}
    faulting = set()
    complying = set()
    for (kind, probe), line in zip(answers.kinds, answers.lines):
        slot = int(line.split()[1])
        if f"fault {slot}" in model.events:
            faulting.add(probe)
        if f"compliance {slot}" in model.events:
            complying.add(probe)
    if missing or faulting != set(PROBES) or not complying & {0, 2} or not complying & {0, 1}:
        raise SystemExit(f"telemetry case lacks rejected answers {sorted(missing)}, or has fault "
                         f"events in probe classes {sorted(faulting)} and compliance events in "
                         f"{sorted(complying)}")


def final_lines(model, electrodes, timings=(), answers=None):
    """Events, optional event timings, state changes, table reads around the answers, status and
    impedance table after the last slot."""
    lines = [f"EV {e}" for e in model.events] + list(timings) + model.changes
    if answers is not None:
        lines += answers.lines
    lines.append(f"Q {model.fault} {model.compliance} {model.failure} {model.seq}")
    lines += [f"Z {e} {model.table_word(e)}" for e in range(electrodes)]
    return lines


def build_answer_edge(electrodes):
    """Host requests without retries whose good answers complete around the frame end and the
    timeout cycle."""
    rng = random.Random(f"link-answer_edge-{electrodes}")
    model = LinkModel(electrodes)
    cfg = LinkConfig()
    cfg.keepalive_interval = 3
    cfg.retry_limit = 0
    cfg.timeout_ticks = 2
    cfg.open_threshold = 15000
    cfg.short_threshold = 300
    model.cfg = cfg
    # electrode, cycle of the last answer bit after the cycle that ends the forward frame
    requests = {1: (3, 64), 3: (5, 65), 5: (7, 0), 7: (9, -1), 9: (2, 63), 11: (4, 96)}
    answers = AnswerPlan()
    slots = []
    expected = []
    for k in range(14):
        recs = records_for(rng, rng.randrange(0, 5), electrodes)
        commands = []
        if k in requests:
            commands.append(("request", requests[k][0]))
        for kind, e in commands:
            model.command(kind, k, e)
        kind, bits, request = model.slot(k, 4, True, True, recs)
        answer = None
        if request is not None:
            req_id, e = request
            end = requests[k][1]
            imp = rng.randrange(1000, 14000)
            answer = (0, req_id, e, imp, 0)
            answer += answers.add(model, k, request, answer, "good") + (len(bits), end)
            model.answer(k, "good" if model.answer_in_time(end) else "silent", imp, 0)
            answers.judged(model)
        slots.append((4, 1, 1, recs, commands, answer, 0))
        expected.append(f"F {k} " + "".join(str(b) for b in bits))
    expected += final_lines(model, electrodes, answers=answers)
    return cfg, slots, expected


def build_meet(electrodes):
    """Telemetry attempts that end in a slot cycle, and a commit that lowers timeout_ticks below
    the count of the waiting attempt."""
    rng = random.Random(f"link-meet-{electrodes}")
    model = LinkModel(electrodes)
    cfg = LinkConfig()
    cfg.keepalive_interval = 1
    cfg.retry_limit = 1
    cfg.timeout_ticks = 452
    cfg.open_threshold = 15000
    cfg.short_threshold = 300
    model.cfg = cfg
    # slot: host request electrode, answer, records, awake, timeout_ticks committed after the slot
    plan = {
        0: (3, "silent", 0, True, None),
        1: (None, None, 0, True, None),
        2: (None, "silent", 0, True, None),
        3: (5, None, 0, False, None),
        4: (None, "good", 0, True, None),
        5: (7, "silent", 0, True, 300),
        6: (None, "silent", 1, True, None),
        7: (9, "good", 2, True, 452),
        8: (11, "silent", 0, True, 400),
        9: (None, "good", 0, True, None),
        10: (None, None, 3, True, None),
    }
    answers = AnswerPlan()
    slots = []
    expected = []
    carried = {}
    for k in range(len(plan)):
        electrode, outcome, nrec, awake, commit = plan[k]
        recs = records_for(rng, nrec, electrodes) if awake else []
        commands = [] if electrode is None else [("request", electrode)]
        for kind, e in commands:
            model.command(kind, k, e)
        kind, bits, request = model.slot(k, 4, awake, True, recs)
        carried[k] = request
        if commit is not None:
            model.commit_timeout(commit)
        answer = None
        if request is not None:
            req_id, e = request
            imp = rng.randrange(1000, 14000)
            if outcome == "good":
                answer = (20, req_id, e, imp, 0)
                answer += answers.add(model, k, request, answer, "good")
            model.answer(k, outcome, imp, 0)
            if answer is not None:
                answers.judged(model)
        slots.append((4, int(awake), 1, recs, commands, answer, 0, -1 if commit is None else commit))
        expected.append(f"F {k} " + "".join(str(b) for b in bits))
    # the scenario must keep hitting the meeting cycles it was laid out for
    if carried[1] or not carried[2] or carried[3] or not carried[4] or not carried[6] \
            or not carried[9] or len(model.timings) != 2:
        raise SystemExit("meet case no longer lines attempts up with the slots")
    expected += final_lines(model, electrodes, model.timings, answers)
    return cfg, slots, expected


def write_scenario(path, cfg, slots):
    with open(path, "w") as f:
        f.write("C " + " ".join(str(w) for w in cfg.words()) + f" {len(slots)}\n")
        for slot in slots:
            hop, awake, ready, recs, commands, answer, reset = slot[:7]
            commit = slot[7] if len(slot) > 7 else -1
            a = answer or (0,) * 10
            a = a + (0, 0) if len(a) == 10 else a
            f.write(f"S {hop} {awake} {ready} {len(recs)} {len(commands)} {int(answer is not None)} "
                    + " ".join(str(x) for x in a[:5]) + f" 0 {reset} {a[10]} {a[11]} {commit}\n")
            for r in recs:
                f.write("R {electrode} {width} {gap} {code} {offset} {present} {last}\n".format(**r))
            for kind, e in commands:
                code = ["request", "clear_faults", "clear_compliance", "clear_telemetry"].index(kind)
                f.write(f"K {code} {e}\n")
            if answer is not None:
                f.write("A " + " ".join(str(x) for x in answer[5:10]) + "\n")


def check_results(case, exp, obs):
    """Fault bits, compliance flags, events and impedance words against the judge cycle of each
    answer, which follows the cycle in which the testbench put the completing bit on bt_bit_i."""
    judge = {}
    for line in obs:
        if line.startswith("B "):
            slot, cycle = map(int, line.split()[1:])
            judge[slot] = cycle + JUDGE_DELAY
    words = {int(slot): (int(before), int(after))
             for slot, before, after in (l.split()[1:] for l in exp if l.startswith("I "))}
    if set(words) != set(judge):
        return f"{case}: answers expected in slots {sorted(words)}, sent in {sorted(judge)}"

    # every change of the fault bits or compliance flags, in order
    expected = [l.split()[1:] for l in exp if l.startswith("X ")]
    seen = [l.split()[1:] for l in obs if l.startswith("W ")]
    for i, (want, got) in enumerate(zip(expected, seen)):
        cause, slot = want[0], int(want[1])
        if want[2:] != got[1:]:
            return (f"{case}: state change {i} ({cause} in slot {slot}) expected fault and "
                    f"compliance {' '.join(want[2:])}, seen {' '.join(got[1:])} in cycle {got[0]}")
        if cause == "answer" and int(got[0]) != judge[slot] + RESULT_DELAY:
            return (f"{case}: answer of slot {slot} judged in cycle {judge[slot]}, expected its "
                    f"results in cycle {judge[slot] + RESULT_DELAY}, seen in cycle {got[0]}")
    if len(expected) != len(seen):
        extra = (expected if len(expected) > len(seen) else seen)[min(len(expected), len(seen))]
        return (f"{case}: {len(expected)} state changes expected, {len(seen)} seen, first "
                f"unmatched {' '.join(extra)}")

    # events, one cycle each
    want = sorted((kind, judge[int(slot)] + RESULT_DELAY)
                  for kind, slot in (l.split()[1:] for l in exp if l.startswith("EV "))
                  if kind in ("fault", "compliance"))
    got = sorted((kind, int(cycle)) for kind, cycle in (l.split()[1:] for l in obs
                                                        if l.startswith("P ")))
    if want != got:
        missing = sorted(set(want) - set(got))[:4]
        extra = sorted(set(got) - set(want))[:4]
        return f"{case}: events expected and not seen {missing}, seen and not expected {extra}"

    # impedance word of the requested electrode, read before and after the judge cycle
    reads = {}
    for line in obs:
        if not line.startswith("I "):
            continue
        slot, cycle, word = map(int, line.split()[1:])
        # a read may return the word of its request cycle or of its ack cycle, so both must lie
        # on one side of the edge that shows the results
        visible = judge[slot] + RESULT_DELAY
        if cycle + 1 < visible:
            side = 0
        elif cycle >= visible:
            side = 1
        else:
            return (f"{case}: table read of slot {slot} requested in cycle {cycle} and acked after "
                    f"the edge before cycle {visible}, which shows its results")
        reads.setdefault(slot, set()).add(side)
        if word != words[slot][side]:
            return (f"{case}: answer of slot {slot} judged in cycle {judge[slot]}, table read "
                    f"requested in cycle {cycle} expected {words[slot][side]}, seen {word}")
    unread = [slot for slot in words if reads.get(slot) != {0, 1}]
    if unread:
        return f"{case}: impedance of the answers of slots {unread} not read on both sides"
    return None


def main():
    cmd, build_name, case, out = sys.argv[1:5]
    electrodes = 22 if build_name == "large" else 16
    if case == "answer_edge":
        cfg, slots, expected = build_answer_edge(electrodes)
    elif case == "meet":
        cfg, slots, expected = build_meet(electrodes)
    else:
        cfg, slots, expected = build_case(case, electrodes)
    if cmd == "gen":
        write_scenario(out + ".scn", cfg, slots)
        with open(out + ".exp", "w") as f:
            f.write("\n".join(expected) + "\n")
        return 0
    exp = [l for l in open(out + ".exp").read().split("\n") if l]
    obs = [l for l in open(out + ".obs").read().split("\n") if l]
    if not obs or obs[-1] != "E":
        print(f"{case}: simulation did not finish")
        return 1
    obs = obs[:-1]
    # the cycle of a telemetry failure is predicted for time-outs only, so only where every
    # failure of the case is one
    if case != "meet":
        obs = [l for l in obs if not l.startswith("T ")]
    exp_ev = sorted(l for l in exp if l.startswith(("EV", "T ")))
    obs_ev = sorted(l for l in obs if l.startswith(("EV", "T ")))
    if exp_ev != obs_ev:
        print(f"{case}: events expected {exp_ev}, observed {obs_ev}")
        return 1
    failure = check_results(case, exp, obs)
    if failure:
        print(failure)
        return 1
    answers = sum(1 for l in exp if l.startswith("I "))
    changes = sum(1 for l in exp if l.startswith("X "))
    exp = [l for l in exp if not l.startswith(("EV", "T ", "X ", "I "))]
    obs = [l for l in obs if not l.startswith(("EV", "T ", "B ", "W ", "P ", "I "))]
    for i, (e, o) in enumerate(zip(exp, obs)):
        if e != o:
            print(f"{case}: mismatch at line {i}:\n  expected {e}\n  observed {o}")
            return 1
    if len(exp) != len(obs):
        print(f"{case}: {len(exp)} expected lines, {len(obs)} observed")
        return 1
    frames = sum(1 for l in exp if l.startswith("F"))
    print(f"{case}: {len(exp)} lines match ({frames} frames, {len(exp_ev)} events, "
          f"{answers} answers timed, {changes} state changes)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
