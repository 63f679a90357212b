#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TARGET = 90.0
RECORD = re.compile(r"^C '(.*)' (\d+)$")
COVER_MACRO = re.compile(r"`WCI_COVER\(\s*(\w+)")
COVERGROUP = re.compile(r"^\s*covergroup\s+(\w+)")
EXCLUSION = re.compile(r"^(rtl/\S+):(\d+)(?:-(\d+))?\s+(\S.*)$")


class Broken(Exception):
    pass


def parse_args():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-dir", required=True, type=Path)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--tests", required=True, help="every test of the suite")
    parser.add_argument("--exclusions", type=Path, default=ROOT / "dv/coverage/exclusions.txt")
    parser.add_argument("--known-failures", type=Path, default=ROOT / "dv/known_failures.txt")
    parser.add_argument("runs", nargs="+", help="test:data file, relative to the build folder")
    return parser.parse_args()


# data files of the passing tests

def select_runs(args):
    results = args.build_dir / "results"
    marker = results / "top-runs.log"
    if not marker.is_file():
        raise Broken("%s is missing, run make test first" % marker)
    marker_time = marker.stat().st_mtime

    runs = defaultdict(list)
    for entry in args.runs:
        test, _, data = entry.partition(":")
        runs[test].append(args.build_dir / data)
    unmapped = [t for t in args.tests.split() if t not in runs]
    if unmapped:
        raise Broken("tests without a coverage file: %s" % " ".join(unmapped))

    used, left_out = [], []
    for test, files in sorted(runs.items()):
        status_file = results / (test + ".status")
        if not status_file.is_file():
            raise Broken("%s did not run in the last make test" % test)
        status = status_file.read_text().strip()
        if status != "0":
            left_out.append(test)
            continue
        for data in files:
            if not data.is_file():
                raise Broken("%s passed but left no %s" % (test, data))
            # the top-level run folders are recreated for each simulation, the unit folders are not
            if not test.startswith("test-top-") and data.stat().st_mtime < marker_time:
                raise Broken("%s is older than the last make test" % data)
            used.append(data)
    return used, left_out


def merge(files, out):
    # verilator_coverage skips lines it cannot read, so every input is parsed here first
    for data in files:
        read_points(data)
    out.mkdir(parents=True, exist_ok=True)
    merged = out / "merged.dat"
    commands = [
        ["verilator_coverage", "--write", str(merged)] + [str(f) for f in files],
        ["verilator_coverage", "--write-info", str(out / "coverage.info"), str(merged)],
        ["verilator_coverage", "--annotate", str(out / "annotated"), "--annotate-min", "1", str(merged)],
    ]
    for command in commands:
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
        if result.returncode != 0:
            raise Broken("%s failed:\n%s" % (command[0] + " " + command[1], result.stderr.strip()))
    return merged


def read_points(merged):
    points = []
    lines = merged.read_text(encoding="latin-1").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise Broken("%s has no coverage header" % merged)
    for number, text in enumerate(lines[1:], start=2):
        match = RECORD.match(text)
        if not match:
            raise Broken("%s:%d cannot be parsed" % (merged, number))
        fields = {}
        for item in match.group(1).split("\x01"):
            if not item:
                continue
            key, separator, value = item.partition("\x02")
            if not separator:
                raise Broken("%s:%d cannot be parsed" % (merged, number))
            fields[key] = value
        if "f" not in fields or "l" not in fields or "t" not in fields:
            raise Broken("%s:%d lacks a file, line or type" % (merged, number))
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def expand(span, line):
    if not span:
        return {line}
    out = set()
    for part in span.split(","):
        first, _, last = part.partition("-")
        out.update(range(int(first), int(last or first) + 1))
    return out


# exclusions, one range and its reason per line, then the text of every line of the range

def read_exclusions(path):
    if not path.is_file():
        raise Broken("%s is missing" % path)
    ranges = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        if text.startswith(">"):
            if not ranges:
                raise Broken("%s:%d gives source text before any range" % (path, number))
            ranges[-1]["anchors"].append(text[1:].strip())
            continue
        match = EXCLUSION.match(text)
        if not match:
            raise Broken("%s:%d needs a path:line range and a reason" % (path, number))
        source, first, last, reason = match.groups()
        if not (ROOT / source).is_file():
            raise Broken("%s:%d names a missing file %s" % (path, number, source))
        ranges.append({"file": source, "first": int(first), "last": int(last or first),
                       "reason": reason, "used": False, "entry": number, "anchors": []})
    for item in ranges:
        check_anchors(path, item)
    return ranges


# the quoted text ties a range to its lines, so a range shifted by an edit above it fails here
def check_anchors(path, item):
    where = "%s:%d" % (path, item["entry"])
    first, last = item["first"], item["last"]
    if first < 1 or last < first:
        raise Broken("%s has an invalid range %d-%d" % (where, first, last))
    lines = (ROOT / item["file"]).read_text().splitlines()
    if last > len(lines):
        raise Broken("%s reaches line %d of %s, which has %d lines" % (where, last, item["file"], len(lines)))
    span = "%d" % first if first == last else "%d-%d" % (first, last)
    if len(item["anchors"]) != last - first + 1:
        raise Broken("%s quotes %d source lines but %s:%s has %d" % (
            where, len(item["anchors"]), item["file"], span, last - first + 1))
    for number, expected in enumerate(item["anchors"], start=first):
        actual = lines[number - 1].strip()
        if actual != expected:
            raise Broken("%s expects %s:%d to read \"%s\" but it reads \"%s\"" % (
                where, item["file"], number, expected, actual))


def excluded(ranges, source, line):
    hit = False
    for item in ranges:
        if item["file"] == source and item["first"] <= line <= item["last"]:
            item["used"] = True
            hit = True
    return hit


def unit_of(source):
    parts = source.split("/")
    return parts[1] if len(parts) > 2 else "(top)"


# line and branch figures of rtl/ only

def code_coverage(points, ranges):
    totals = {}
    spans = defaultdict(set)
    for p in points:
        if p["t"] not in ("line", "branch") or not p["f"].startswith("rtl/"):
            continue
        key = (p["f"], p["l"], p.get("n", ""), p["t"], p.get("o", ""))
        totals[key] = totals.get(key, 0) + p["count"]
        spans[key] |= expand(p.get("S", ""), int(p["l"]))

    line_counts = defaultdict(int)
    branches = {}
    excluded_lines = excluded_branches = 0
    for key, count in totals.items():
        source, line, _, kind, _ = key
        for number in spans[key]:
            line_counts[(source, number)] = max(line_counts[(source, number)], count)
        if kind == "branch":
            branches[key] = count

    units = defaultdict(lambda: [0, 0, 0, 0])
    missed_lines = defaultdict(list)
    for (source, number), count in sorted(line_counts.items()):
        if excluded(ranges, source, number):
            excluded_lines += 1
            continue
        unit = units[unit_of(source)]
        unit[1] += 1
        if count:
            unit[0] += 1
        else:
            missed_lines[source].append(number)
    for (source, line, _, _, _), count in branches.items():
        if excluded(ranges, source, int(line)):
            excluded_branches += 1
            continue
        unit = units[unit_of(source)]
        unit[3] += 1
        if count:
            unit[2] += 1
    return units, missed_lines, excluded_lines, excluded_branches


# cover points declared in rtl/ against the recorded ones

# a cover point on an excluded line counts as excluded, whether it was hit or not
def cover_points(points, ranges):
    declared = []
    for source in sorted((ROOT / "rtl").rglob("*.sv")):
        relative = source.relative_to(ROOT).as_posix()
        for number, text in enumerate(source.read_text().splitlines(), start=1):
            match = COVER_MACRO.search(text)
            if match:
                declared.append(("cover", relative, match.group(1), excluded(ranges, relative, number)))
            match = COVERGROUP.match(text)
            if match:
                declared.append(("covergroup", relative, match.group(1), excluded(ranges, relative, number)))

    property_counts = defaultdict(int)
    bin_counts = defaultdict(int)
    for p in points:
        if p["t"] == "user":
            property_counts[(p["f"], p.get("o", ""))] += p["count"]
        elif p["t"] == "covergroup":
            group = p.get("page", "").split("/", 1)[-1]
            bin_counts[(p["f"], group, p.get("h", ""))] += p["count"]

    results = []
    for kind, source, name, out in declared:
        if kind == "cover":
            count = property_counts.get((source, name))
            results.append((source, name, count, out))
            continue
        bins = {h: c for (f, g, h), c in bin_counts.items() if f == source and g == name}
        if not bins:
            results.append((source, name, None, out))
        for h, c in sorted(bins.items()):
            results.append((source, h, c, out))
    return results


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(args, used, left_out, units, missed_lines, excluded_lines, excluded_branches, ranges, covers):
    out = []
    out.append("coverage of rtl/ from %d data files" % len(used))
    if left_out:
        out.append("left out, test failed: %s" % " ".join(left_out))
    out.append("")
    out.append("%-8s %-20s %-20s" % ("unit", "lines", "branches"))
    total = [0, 0, 0, 0]
    for name in sorted(units):
        unit = units[name]
        total = [a + b for a, b in zip(total, unit)]
        out.append("%-8s %5d/%-5d %6.1f%%  %5d/%-5d %6.1f%%" % (
            name, unit[0], unit[1], percent(unit[0], unit[1]), unit[2], unit[3], percent(unit[2], unit[3])))
    line_figure = percent(total[0], total[1])
    branch_figure = percent(total[2], total[3])
    out.append("%-8s %5d/%-5d %6.1f%%  %5d/%-5d %6.1f%%" % (
        "all", total[0], total[1], line_figure, total[2], total[3], branch_figure))
    out.append("excluded: %d lines and %d branches in %d ranges" % (excluded_lines, excluded_branches, len(ranges)))

    out.append("")
    hit = [c for c in covers if c[2] and not c[3]]
    missed = [c for c in covers if not c[2] and not c[3]]
    left = [c for c in covers if c[3]]
    out.append("cover points: %d hit, %d missed, %d excluded" % (len(hit), len(missed), len(left)))
    for source, name, count, out_of_plan in covers:
        state = "not recorded" if count is None else ("missed" if count == 0 else "hit %d" % count)
        if out_of_plan:
            state = "excluded, " + state
        out.append("  %-24s %-40s %s" % (name, source, state))

    out.append("")
    out.append("missed lines:")
    for source in sorted(missed_lines):
        out.append("  %s: %s" % (source, compress(missed_lines[source])))

    text = "\n".join(out) + "\n"
    (args.out / "summary.txt").write_text(text)
    print(text, end="")

    shortfall = []
    if line_figure < TARGET:
        shortfall.append("line coverage %.1f%% is below %.0f%%" % (line_figure, TARGET))
    if branch_figure < TARGET:
        shortfall.append("branch coverage %.1f%% is below %.0f%%" % (branch_figure, TARGET))
    if missed:
        shortfall.append("cover points missed: %s" % " ".join(c[1] for c in missed))
    return shortfall


def compress(numbers):
    parts = []
    start = previous = numbers[0]
    for number in numbers[1:] + [None]:
        if number is not None and number == previous + 1:
            previous = number
            continue
        parts.append(str(start) if start == previous else "%d-%d" % (start, previous))
        if number is not None:
            start = previous = number
    return ",".join(parts)


def main():
    args = parse_args()
    try:
        ranges = read_exclusions(args.exclusions)
        used, left_out = select_runs(args)
        if not used:
            raise Broken("no passing test left a coverage file")
        points = read_points(merge(used, args.out))
        units, missed_lines, excluded_lines, excluded_branches = code_coverage(points, ranges)
        covers = cover_points(points, ranges)
        stale = [r for r in ranges if not r["used"]]
        if stale:
            raise Broken("exclusions that match no coverage point: %s" % ", ".join(
                "%s:%d-%d" % (r["file"], r["first"], r["last"]) for r in stale))
        shortfall = report(args, used, left_out, units, missed_lines, excluded_lines, excluded_branches,
                           ranges, covers)
    except Broken as error:
        print("coverage check failed: %s" % error)
        return 2

    if not shortfall:
        print("coverage: pass")
        return 0
    known = args.known_failures.is_file() and any(
        line.split()[:1] == ["coverage"] for line in args.known_failures.read_text().splitlines())
    for item in shortfall:
        print(("known issue: " if known else "FAIL ") + item)
    return 0 if known else 1


if __name__ == "__main__":
    sys.exit(main())
