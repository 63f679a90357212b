#!/usr/bin/env python3
import argparse
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
SKIPPED = {"build"}
MAX_WAIVERS = 2
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"

# verilator elaboration errors and c++ compile errors, as opposed to a failing test
BUILD_ERROR = re.compile(r"%Error: Exiting due to|^\S+\.(cpp|h):\d+:\d+: error:|%Error: Cannot find file",
                         re.MULTILINE)


def read_table():
    with TABLE.open(newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE))


def apply(row, copy):
    """Write the mutant into the copy, return (line used, note) or (None, reason)."""
    path = copy / row["file"]
    if not path.exists():
        return None, "file gone"
    lines = path.read_text().split("\n")
    number = int(row["line"])
    note = ""
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return None, "line gone"
        note = f"moved from line {number} to {matches[0]}"
        number = matches[0]
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"]
    path.write_text("\n".join(lines))
    return number, note


def run_row(row, out, timeout, jobs, keep):
    copy = out / (row["id"] or "base-" + row["test"])
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for source in ROOT.iterdir():
        if source.name.startswith(".") or source.name in SKIPPED or out.is_relative_to(source):
            continue
        if source.is_dir():
            shutil.copytree(source, copy / source.name, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(source, copy / source.name)

    start = time.monotonic()
    note = ""
    if row["id"]:
        line, note = apply(row, copy)
        if line is None:
            return dict(row, result=note, seconds=0.0, detail="")

    # child makes must not inherit the jobserver of a calling make
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    # nobody reads the coverage of a mutant, and the instrumentation slows its build and run
    command = ["make", "--no-print-directory", row["test"], f"BUILD_DIR={copy / 'build'}", f"JOBS={jobs}",
               "COVERAGE=0"]
    log = copy / "test.log"
    with log.open("w") as handle:
        process = subprocess.Popen(command, cwd=copy, stdout=handle, stderr=subprocess.STDOUT,
                                   env=environment, start_new_session=True)
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            # the simulators run below make, so the whole group is stopped
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            status = None
    seconds = time.monotonic() - start

    text = log.read_text(errors="replace")
    for build_log in (copy / "build").rglob("build.log"):
        text += build_log.read_text(errors="replace")
    if status is None:
        result, detail = "timeout", f"no result within {timeout} s"
    elif BUILD_ERROR.search(text):
        result = "does not build"
        detail = next((item for item in text.splitlines() if "%Error" in item or ": error:" in item), "")
    elif status == 0:
        result, detail = "survived", ""
    else:
        result = "killed"
        failing = [item for item in text.splitlines()
                   if re.search(r"%Error|%Fatal|ERROR|FAIL|mismatch|Assertion|expected", item)
                   and "Exiting due to" not in item and "%Warning" not in item
                   and not item.lstrip().startswith(":")]
        detail = failing[0].strip() if failing else f"make exit status {status}"
    if note:
        detail = (note + "; " + detail).strip("; ")

    if not keep:
        shutil.rmtree(copy / "build", ignore_errors=True)
    return dict(row, result=result, seconds=seconds, detail=detail[:160])


def proof_file(row):
    """The sby or eqy file named by the waiver, otherwise one named after the row, or None."""
    match = re.search(r"[\w./-]+\.(sby|eqy)", row["waiver"])
    if match:
        return match.group(0)
    for kind in ("sby", "eqy"):
        path = TABLE.parent / f"{row['id']}.{kind}"
        if path.exists():
            return str(path.relative_to(ROOT))
    return None


def proof_passes(row, out):
    """A survivor's claim of equivalence holds only while its proof passes."""
    proof = proof_file(row)
    if proof is None:
        return True
    prefix = out / (row["id"] + "_proof")
    for stale in out.glob(prefix.name + "*"):
        if stale.is_dir():
            shutil.rmtree(stale, ignore_errors=True)
    if proof.endswith(".sby"):
        command = ["sby", "-f", proof, "--prefix", str(prefix)]
        directory = ROOT
    else:
        # eqy compares the repository (gold) with the mutated copy (gate)
        prefix.mkdir()
        (prefix / "gold").symlink_to(ROOT)
        (prefix / "gate").symlink_to(out / row["id"])
        command = ["eqy", "-f", str(ROOT / proof), "-d", "work", "-j", "4"]
        directory = prefix
    with (out / (row["id"] + "_proof.log")).open("w") as handle:
        process = subprocess.run(command, cwd=directory, stdout=handle, stderr=subprocess.STDOUT)
    return process.returncode == 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=6)
    parser.add_argument("--build-jobs", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--ids", nargs="*")
    parser.add_argument("--units", nargs="*")
    parser.add_argument("--keep", action="store_true")
    args = parser.parse_args()

    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    rows = read_table()
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if args.units:
        rows = [row for row in rows if row["unit"] in args.units]
    if not rows:
        print("no mutant rows selected")
        return 1

    waivers = [row["id"] for row in read_table() if row["waiver"]]
    if len(waivers) > MAX_WAIVERS:
        print(f"{len(waivers)} waivers ({' '.join(waivers)}), at most {MAX_WAIVERS} are allowed")
        return 1

    # every test also runs unmutated, a kill counts only where that run passes
    tests = sorted({row["test"] for row in rows})
    baselines = [{"id": "", "unit": "", "class": "", "operator": "", "test": test, "waiver": ""}
                 for test in tests]
    began = time.monotonic()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_row, row, out, args.timeout, args.build_jobs, args.keep)
                   for row in baselines + rows]
        finished = [future.result() for future in futures]
    wall = time.monotonic() - began
    clean = {result["test"]: result["result"] == "survived" for result in finished[:len(tests)]}
    results = finished[len(tests):]
    for test in tests:
        print(f"unmutated {test}: {'pass' if clean[test] else 'FAIL'}")

    # a survivor listed as a known issue is reported as such and does not fail the run, as long as
    # the proof named after its row passes
    known = set()
    if KNOWN_FAILURES.exists():
        known = {line.strip() for line in KNOWN_FAILURES.read_text().splitlines() if line.strip()}

    for result in results:
        if result["result"] == "killed" and not clean[result["test"]]:
            result["result"] = "unmutated test fails"
        claimed = result["waiver"] or f"mutant-{result['id']}" in known
        if result["result"] == "survived" and claimed and not proof_passes(result, out):
            result["result"] = "survived, proof fails"

    # report
    failing = []
    with (out / "results.tsv").open("w") as handle:
        handle.write("id\tunit\tclass\toperator\tresult\tseconds\tdetail\n")
        for result in results:
            waived = result["result"] == "survived" and result["waiver"]
            listed = result["result"] == "survived" and f"mutant-{result['id']}" in known
            shown = "survived (waived)" if waived else result["result"]
            if listed and not waived:
                shown = "survived (known issue)"
            handle.write(f"{result['id']}\t{result['unit']}\t{result['class']}\t{result['operator']}\t"
                         f"{shown}\t{result['seconds']:.0f}\t{result['detail']}\n")
            print(f"{result['id']:4} {result['unit']:5} {result['class']:8} {result['operator']:12} "
                  f"{shown:17} {result['seconds']:5.0f} s  {result['detail']}")
            if result["result"] != "killed" and not waived and not listed:
                failing.append(result["id"])
    killed = sum(result["result"] == "killed" for result in results)
    print(f"{killed} of {len(results)} killed, wall time {wall:.0f} s, results in {out / 'results.tsv'}")
    if failing:
        print("not killed: " + " ".join(failing))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
