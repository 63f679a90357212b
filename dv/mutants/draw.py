#!/usr/bin/env python3
import argparse
import csv
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
FILE_LIST = ROOT / "rtl" / "wci_common.f"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "waiver"]

# ordered operator list, every candidate of a line is offered to shuf in this order
OPERATORS = [
    ("eq_to_ne", re.compile(r"(?<![=!<>])==(?!=)"), lambda text: "!="),
    ("ne_to_eq", re.compile(r"!=(?!=)"), lambda text: "=="),
    ("lt_to_le", re.compile(r"(?<![<])<(?![<=])"), lambda text: "<="),
    ("gt_to_ge", re.compile(r"(?<![>=\-])>(?![>=])"), lambda text: ">="),
    ("ge_to_gt", re.compile(r"(?<![>])>="), lambda text: ">"),
    ("add_to_sub", re.compile(r"(?<![+])\+(?![+:=])"), lambda text: "-"),
    ("sub_to_add", re.compile(r"(?<![-])-(?![-:>=])"), lambda text: "+"),
    ("and_to_or", re.compile(r"(?<![&])&(?![&=])"), lambda text: "|"),
    ("or_to_and", re.compile(r"(?<![|])\|(?![|=\->])"), lambda text: "&"),
    ("land_to_lor", re.compile(r"&&"), lambda text: "||"),
    ("lor_to_land", re.compile(r"\|\|"), lambda text: "&&"),
    ("invert_if", None, None),
    ("flip_bit", re.compile(r"1'b[01]"), lambda text: "1'b1" if text == "1'b0" else "1'b0"),
    ("flip_fill", re.compile(r"(?<![\w'])'[01](?!\w)"), lambda text: "'1" if text == "'0" else "'0"),
    ("drop_not", re.compile(r"~(?![^&|]?=)|!(?!=)"), lambda text: ""),
    ("index_inc", re.compile(r"\[(\w+)\]"), None),
]

# signals of sequencing rather than of data
CONTROL = re.compile(
    r"state|busy|valid|ready|count|enable|_en\b|done|last|\back|request|_req_|commit|tick_i\.|"
    r"strobe|frame_start|start_i|idle|wake|asleep|capture|\btake|drop|load|flush|pulling|"
    r"underrun|window_[iq]\b|next_i|\bswap|clear|alive|dirty|issuing|in_flight|trigger|"
    r"\bstage(_[dq])?\b|\bstep_[dq]\b|phase_q|\bbit_q|_ptr|remaining|fire|holdoff|overflow|"
    r"first_q|pending|collecting|rebuild|receiving|answer_q|hunt|attempt|wait_q|round_robin|"
    r"\bleft_q|\btx_q|finish|restart|seq_q|frame_end|link_bit|credit|consume|\bpop\b|running|"
    r"measure_i|update_i|plane_q|quarter|\bactive_q\b|sched_next|\bend_[dq]\b|next_channel|"
    r"\bissue_|index_[dq]\b",
    re.IGNORECASE)

DECLARATION = re.compile(
    r"^\s*(logic|wire|reg|bit|byte|int|integer|input|output|inout|localparam|parameter|typedef|"
    r"module|endmodule|package|endpackage|import|function|endfunction|task|endtask|genvar|"
    r"always_ff|always_comb|always_latch|initial|final|struct|enum)\b")
TYPED_DECLARATION = re.compile(
    r"^\s*(?!assign\b|return\b|if\b|for\b|case\b|unique\b|priority\b|else\b|end\b|begin\b)"
    r"[A-Za-z_]\w*(::\w+)?(\s+signed)?(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*"
    r"(\s*\[[^\]]*\])*(\s*,\s*[A-Za-z_]\w*(\s*\[[^\]]*\])*)*\s*;")
EXCLUDED = re.compile(r"\brst_ni\b|\bunused|test_enable_i|\$(display|error|fatal|warning|info|finish)|#\(|"
                      r"\bassert\b|\bassume\b|\bcover\b|^\s*\.([A-Z]\w*|\w+_o)\s*\(")


def blank_comments(lines):
    """Replace comments and strings by spaces, keeping every column in place."""
    out = []
    in_block = False
    for raw in lines:
        code = list(raw)
        i = 0
        in_string = False
        while i < len(code):
            pair = raw[i:i + 2]
            if in_block:
                if pair == "*/":
                    code[i] = code[i + 1] = " "
                    in_block = False
                    i += 2
                    continue
                code[i] = " "
            elif in_string:
                if raw[i] == "\\":
                    code[i] = " "
                    if i + 1 < len(code):
                        code[i + 1] = " "
                    i += 2
                    continue
                if raw[i] == '"':
                    in_string = False
                code[i] = " "
            elif pair == "//":
                for j in range(i, len(code)):
                    code[j] = " "
                break
            elif pair == "/*":
                code[i] = code[i + 1] = " "
                in_block = True
                i += 2
                continue
            elif raw[i] == '"':
                in_string = True
                code[i] = " "
            i += 1
        out.append("".join(code))
    return out


def skipped_lines(code):
    """Lines inside simulation-only blocks and assertion macro calls."""
    skip = set()
    depth = 0
    macro_open = 0
    for number, text in enumerate(code, 1):
        stripped = text.strip()
        if stripped.startswith("`ifndef SYNTHESIS") or stripped.startswith("`ifdef FORMAL"):
            depth += 1
        if depth:
            skip.add(number)
        if stripped.startswith("`endif") and depth:
            depth -= 1
        if stripped.startswith("`"):
            skip.add(number)
            macro_open = text.count("(") - text.count(")")
            continue
        if macro_open > 0:
            skip.add(number)
            macro_open += text.count("(") - text.count(")")
    return skip


def brackets(code):
    """Per column, whether it lies inside square brackets."""
    inside = []
    depth = 0
    for char in code:
        if char == "[":
            depth += 1
        inside.append(depth > 0)
        if char == "]":
            depth = max(depth - 1, 0)
    return inside


def candidates(raw, code):
    """Every (operator, new line) that one operator makes of this line."""
    found = []
    inside = brackets(code)
    for name, pattern, replace in OPERATORS:
        if name == "invert_if":
            for match in re.finditer(r"\bif\s*\(", code):
                open_at = match.end() - 1
                depth = 0
                for close_at in range(open_at, len(code)):
                    depth += {"(": 1, ")": -1}.get(code[close_at], 0)
                    if depth == 0:
                        break
                if depth != 0:
                    continue
                condition = raw[open_at + 1:close_at]
                new = raw[:open_at + 1] + "!(" + condition + ")" + raw[close_at:]
                found.append((name, new))
            continue
        for match in pattern.finditer(code):
            start, end = match.span()
            if name in ("add_to_sub", "sub_to_add") and inside[start]:
                continue
            if name == "index_inc":
                text = raw[start:end]
                new_text = "[" + match.group(1) + " + 1]"
            else:
                text = raw[start:end]
                new_text = replace(text)
            found.append((name, raw[:start] + new_text + raw[end:]))
    return found


def logic_lines(unit):
    """Candidate lines of one unit: (file, line, class, raw, candidates)."""
    files = []
    for entry in FILE_LIST.read_text().split():
        if entry.startswith("rtl/" + unit + "/"):
            files.append(entry)
    rows = []
    for name in files:
        lines = (ROOT / name).read_text().splitlines()
        if lines and "generated by" in lines[0]:
            continue
        code = blank_comments(lines)
        skip = skipped_lines(code)
        for number, (raw, text) in enumerate(zip(lines, code), 1):
            stripped = text.strip()
            if not stripped or number in skip:
                continue
            if DECLARATION.match(text) or TYPED_DECLARATION.match(text) or EXCLUDED.search(text):
                continue
            options = candidates(raw, text)
            if not options:
                continue
            kind = "control" if CONTROL.search(text) else "datapath"
            rows.append((name, number, kind, raw, options))
    return rows


def shuf(items, count, seed):
    """First count items of a shuf permutation from the fixed random source."""
    if count <= 0 or not items:
        return []
    command = f"shuf -n {count} --random-source=<(yes {seed})"
    result = subprocess.run(["bash", "-c", command], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.split("\n")[:count]


def apportion(total, weights, caps):
    """Largest-remainder split of total over weights, each share at most its cap."""
    weight_sum = sum(weights.values()) or 1
    exact = {key: total * weights[key] / weight_sum for key in weights}
    shares = {key: 0 for key in weights}
    for _ in range(total):
        open_keys = [key for key in weights if shares[key] < caps[key]]
        if not open_keys:
            break
        key = max(open_keys, key=lambda key: (exact[key] - shares[key], -sorted(weights).index(key)))
        shares[key] += 1
    return shares


def changed_lines(commit):
    """Line numbers of the current files that differ from the commit, per file."""
    diff = subprocess.run(["git", "diff", "-U0", commit, "--", "rtl"], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    lines = {}
    name = None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            name = text[6:] if text.startswith("+++ b/") else None
        elif text.startswith("@@") and name:
            added = re.search(r"\+(\d+)(?:,(\d+))?", text.split("@@")[1])
            start, count = int(added.group(1)), int(added.group(2) or 1)
            lines.setdefault(name, set()).update(range(start, start + count))
    return lines


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open(newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--rows", type=int, required=True)
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--changed-since", metavar="COMMIT",
                        help="draw only from lines added or changed since this commit")
    parser.add_argument("--dry-run", action="store_true")
    args = parser.parse_args()
    changed = changed_lines(args.changed_since) if args.changed_since else None

    table = read_table()
    taken = {(row["file"], int(row["line"])) for row in table}
    next_id = max((int(row["id"][1:]) for row in table), default=0) + 1

    # candidate pools per unit and class
    pools = {}
    for unit in args.units:
        for name, number, kind, raw, options in logic_lines(unit):
            if (name, number) in taken:
                continue
            if changed is not None and number not in changed.get(name, set()):
                continue
            pools.setdefault((unit, kind), []).append((name, number, raw, options))

    sizes = {unit: len(pools.get((unit, "control"), [])) + len(pools.get((unit, "datapath"), []))
             for unit in args.units}
    unit_share = apportion(args.rows, sizes, sizes)

    # half control, spread in proportion to each unit's control lines
    control_total = args.rows // 2
    control_weight = {unit: unit_share[unit] * len(pools.get((unit, "control"), [])) / max(sizes[unit], 1)
                      for unit in args.units}
    control_cap = {unit: min(unit_share[unit], len(pools.get((unit, "control"), [])))
                   for unit in args.units}
    control_share = apportion(control_total, control_weight, control_cap)

    new_rows = []
    for unit in args.units:
        for kind, count in (("control", control_share[unit]),
                            ("datapath", unit_share[unit] - control_share[unit])):
            pool = pools.get((unit, kind), [])
            keys = [f"{name}:{number}" for name, number, _, _ in pool]
            for key in shuf(keys, count, args.seed):
                name, number, raw, options = pool[keys.index(key)]
                labels = [f"{index}:{option[0]}" for index, option in enumerate(options)]
                pick = int(shuf(labels, 1, args.seed)[0].split(":")[0])
                operator, new = options[pick]
                new_rows.append({
                    "unit": unit, "file": name, "line": str(number), "class": kind,
                    "operator": operator, "old": raw.strip(), "new": new.strip(),
                    "test": f"test-{unit}", "waiver": "",
                })

    for row in new_rows:
        row["id"] = f"m{next_id:02d}"
        next_id += 1

    print(f"{'unit':6} {'lines':>6} {'control':>8} {'rows':>5} {'ctl rows':>9}")
    for unit in args.units:
        print(f"{unit:6} {sizes[unit]:6} {len(pools.get((unit, 'control'), [])):8} "
              f"{unit_share[unit]:5} {control_share[unit]:9}")
    for row in new_rows:
        print("\t".join(row[column] for column in COLUMNS))
    if args.dry_run:
        return 0

    write_header = not TABLE.exists()
    with TABLE.open("a", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, delimiter="\t",
                                quoting=csv.QUOTE_NONE, escapechar=None, lineterminator="\n")
        if write_header:
            writer.writeheader()
        writer.writerows(new_rows)
    return 0


if __name__ == "__main__":
    sys.exit(main())
