#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and run the test that should catch it."""
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.txt"
OPEN = ROOT / "dv" / "mutants" / "open.txt"
RTL_LIST = ROOT / "rtl" / "dtau.f"
MAX_WAIVED = 2


def read_table():
    rows = []
    lines = TABLE.read_text().splitlines()
    header = lines[0].split("\t")
    for line in lines[1:]:
        if line.strip():
            rows.append(dict(zip(header, line.split("\t"))))
    return rows


def read_reasons(path):
    if not path.exists():
        return {}
    reasons = {}
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            name, reason = line.split(None, 1)
            reasons[name] = reason
    return reasons


def make_copy(row, out):
    copy = out / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    (copy / "rtl").mkdir(parents=True)
    sources = [line.strip() for line in RTL_LIST.read_text().splitlines() if line.strip()]
    listed = []
    for name in sources:
        target = copy / name
        shutil.copy(ROOT / name, target)
        listed.append(str(target))
    target = copy / row["file"]
    text = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(text) or text[index].strip() != row["old"]:
        # A line that moved is still the same line when its text is unique
        matches = [number for number, line in enumerate(text) if line.strip() == row["old"]]
        if len(matches) != 1:
            raise ValueError(f"{row['id']}: line {row['line']} of {row['file']} is gone")
        index = matches[0]
    text[index] = text[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(text))
    (copy / "dtau.f").write_text("\n".join(listed) + "\n")
    return copy


def run_one(row, args):
    out = Path(args.out)
    try:
        copy = make_copy(row, out)
    except ValueError as error:
        return row["id"], "error", str(error)
    test, _, build = row["test"].partition("@")
    command = [
        sys.executable, str(ROOT / "dv" / "run_tests.py"), "--tests", test, "--seed", str(args.seed),
        "--build", build or "full", "--sim", args.sim, "--hook", args.hook, "--jobs", "1",
        "--out", str(copy / "tests"), "--rtl-list", str(copy / "dtau.f"), "--timeout", str(args.timeout),
    ]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    (copy / "run.log").write_text(result.stdout + result.stderr)
    verdict = re.search(rf"^(PASS|FAIL) {re.escape(test)}\b(.*)$", result.stdout, re.M)
    if verdict is None:
        return row["id"], "error", "no verdict from the runner"
    if verdict.group(1) == "PASS":
        return row["id"], "survived", ""
    reason = verdict.group(2).split(" (")[0]
    if "build" in reason or "timed out" in reason:
        return row["id"], "error", reason.strip(": ")
    return row["id"], "killed", reason.strip(": ")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ids", default="", help="space-separated mutant ids, default all")
    parser.add_argument("--sim", default="verilator")
    parser.add_argument("--hook", default="")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--out", default=str(ROOT / "build" / "mutants"))
    args = parser.parse_args()

    rows = read_table()
    if args.ids:
        wanted = set(args.ids.split())
        rows = [row for row in rows if row["id"] in wanted]
    waivers = read_reasons(WAIVERS)
    still_open = read_reasons(OPEN)
    if len(waivers) > MAX_WAIVED:
        sys.exit(f"{len(waivers)} waivers, at most {MAX_WAIVED} allowed")

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run_one(row, args), rows))

    failed = 0
    for name, outcome, detail in sorted(results):
        note = detail
        if outcome == "survived" and name in waivers:
            outcome, note = "waived", waivers[name]
        elif outcome == "survived" and name in still_open:
            outcome, note = "open", still_open[name]
        elif outcome == "killed" and name in still_open:
            outcome, note = "killed", "listed as open, remove it from open.txt"
            failed += 1
        elif outcome in ("survived", "error"):
            failed += 1
        print(f"{name} {outcome} {note}".rstrip())
    killed = sum(1 for _, outcome, _ in results if outcome == "killed")
    print(f"{killed} of {len(results)} mutants killed")
    print(f"{len(results) - failed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
