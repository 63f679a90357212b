#!/usr/bin/env python3
"""Compare two port traces of wci_tb_trace and fail on the first difference."""

import argparse
import gzip
import sys

# tokens that record a completed APB transfer instead of a level
EVENTS = ("read.", "write.")


class TraceError(Exception):
    pass


def read_trace(path):
    opener = gzip.open if path.endswith(".gz") else open
    try:
        with opener(path, "rt") as handle:
            lines = handle.read().splitlines()
    except (OSError, EOFError) as error:
        raise TraceError(f"{path}: cannot read ({error})") from error
    if not lines:
        raise TraceError(f"{path}: empty trace")
    entries = []
    previous = -1
    for number, line in enumerate(lines, 1):
        words = line.split()
        if not words or not words[0].isdigit():
            raise TraceError(f"{path}:{number}: cannot parse '{line}'")
        cycle = int(words[0])
        # END may share the cycle of the last change
        if cycle < previous or (cycle == previous and words[1:] != ["END"]):
            raise TraceError(f"{path}:{number}: cycle {cycle} not after {previous}")
        previous = cycle
        if words[1:] == ["END"]:
            if number != len(lines):
                raise TraceError(f"{path}:{number}: lines after END")
            entries.append((cycle, None))
            break
        fields = {}
        for word in words[1:]:
            name, equal, value = word.partition("=")
            if not equal or not name or not value:
                raise TraceError(f"{path}:{number}: cannot parse '{word}'")
            fields[name] = value
        if not fields:
            raise TraceError(f"{path}:{number}: line without a field")
        entries.append((cycle, fields))
    if entries[-1][1] is not None:
        raise TraceError(f"{path}: no END line, the trace is cut short")
    if len(entries) < 2:
        raise TraceError(f"{path}: no sample before END")
    return entries


def state_at(entry, levels, cycle):
    """Fields seen at a cycle: the held levels, updated by the line of that cycle if there is one."""
    state = dict(levels)
    line_cycle, fields = entry
    if line_cycle == cycle:
        state.update(fields if fields is not None else {"END": str(line_cycle)})
    return state


def compare(gated, opened):
    """First differing cycle and its fields, or None and the last cycle when the traces agree."""
    levels = {}
    for gated_entry, open_entry in zip(gated, opened):
        if gated_entry == open_entry:
            cycle, fields = gated_entry
            if fields is None:
                return cycle, None
            levels.update((n, v) for n, v in fields.items() if not n.startswith(EVENTS))
            continue

        cycle = min(gated_entry[0], open_entry[0])
        gated_now = state_at(gated_entry, levels, cycle)
        open_now = state_at(open_entry, levels, cycle)
        rows = []
        for name in sorted(set(gated_now) | set(open_now)):
            gated_value = gated_now.get(name, "none")
            open_value = open_now.get(name, "none")
            if gated_value != open_value:
                rows.append(f"  {name}: gated {gated_value}, open {open_value}")
        return cycle, rows or [f"  gated line {gated_entry}", f"  open line {open_entry}"]

    # both traces end with END, so a shorter one differs at its END line
    raise AssertionError("unreachable")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("gated", help="trace of the run with working clock gates")
    parser.add_argument("open", help="trace of the run with every unit gate held open")
    arguments = parser.parse_args()
    try:
        gated = read_trace(arguments.gated)
        opened = read_trace(arguments.open)
    except TraceError as error:
        print(f"FAIL {error}")
        return 1
    cycle, rows = compare(gated, opened)
    if rows is None:
        print(f"PASS traces equal over {cycle} cycles and {len(gated)} lines")
        return 0
    print(f"FAIL first difference at cycle {cycle}")
    print("\n".join(rows))
    return 1


if __name__ == "__main__":
    sys.exit(main())
