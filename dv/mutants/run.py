#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and check the outcome the table gives it."""
import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
RTL_LIST = ROOT / "rtl" / "dtau.f"
MAX_WAIVED = 2

# Outcomes: "killed" by the row's test, "equivalent at TOP[@BUILD]" from
# reset, "waived: REASON". A killed or waived row may end in "; differs at
# TOP[@BUILD]", which runs the equivalence check as well and needs it to find
# the difference, so the check is seen to fail on a real fault.
DIFFERS = r"(?:; differs at (\w+)(?:@(\w+))?)?$"
OUTCOME = re.compile(r"^(killed)" + DIFFERS + r"|^(equivalent) at (\w+)(?:@(\w+))?$|^(waived): (.+?)" + DIFFERS)


def read_table():
    rows = []
    lines = TABLE.read_text().splitlines()
    header = lines[0].split("\t")
    for line in lines[1:]:
        if line.strip():
            row = dict(zip(header, line.split("\t")))
            row.setdefault("outcome", "killed")
            rows.append(row)
    return rows


def parse_outcome(row):
    match = OUTCOME.match(row["outcome"].strip())
    if match is None:
        return None
    if match.group(1):
        return {"expect": "killed", "top": match.group(2), "build": match.group(3) or "full"}
    if match.group(4):
        return {"expect": "equivalent", "top": match.group(5), "build": match.group(6) or "full"}
    return {"expect": "waived", "reason": match.group(8), "top": match.group(9), "build": match.group(10) or "full"}


def write_list(sources, path):
    path.write_text("\n".join(str(source) for source in sources) + "\n")


def make_copy(row, out):
    copy = out / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    (copy / "rtl").mkdir(parents=True)
    sources = [line.strip() for line in RTL_LIST.read_text().splitlines() if line.strip()]
    listed = []
    for name in sources:
        target = copy / name
        shutil.copy(ROOT / name, target)
        listed.append(target)
    target = copy / row["file"]
    text = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(text) or text[index].strip() != row["old"]:
        # A line that moved is still the same line when its text is unique
        matches = [number for number, line in enumerate(text) if line.strip() == row["old"]]
        if len(matches) != 1:
            raise ValueError(f"line {row['line']} of {row['file']} is gone")
        index = matches[0]
    text[index] = text[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(text))
    write_list(listed, copy / "dtau.f")
    return copy


def run_test(row, copy, args):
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
        return "error", "no verdict from the test runner"
    if verdict.group(1) == "PASS":
        return "survived", ""
    reason = verdict.group(2).split(" (")[0].strip(": ")
    if "build" in reason or "timed out" in reason:
        return "error", reason
    return "killed", reason


def run_check(plan, copy, args):
    if not args.equiv:
        return "error", "no equivalence check given (--equiv)"
    command = shlex.split(args.equiv) + [
        plan["top"], plan["build"], str(args.out / "gold.f"), str(copy / "dtau.f"), str(copy / "equiv"),
    ]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    (copy / "equiv.log").write_text(result.stdout + result.stderr)
    where = f"{plan['top']} ({plan['build']})"
    if result.returncode == 0:
        return "equivalent", where
    if result.returncode == 1:
        return "differs", where
    return "error", f"no answer from the equivalence check of {where}, see {copy / 'equiv.log'}"


def run_one(row, args):
    plan = parse_outcome(row)
    if plan is None:
        return "error", f"unknown outcome '{row['outcome']}'"
    try:
        copy = make_copy(row, args.out)
    except ValueError as error:
        return "error", str(error)

    if plan["expect"] == "equivalent":
        outcome, detail = run_check(plan, copy, args)
        if outcome == "equivalent":
            return "proved", f"equivalent from reset at {detail}"
        if outcome == "differs":
            return "failed", f"not equivalent at {detail}"
        return outcome, detail

    outcome, detail = run_test(row, copy, args)
    if outcome == "error":
        return outcome, detail
    if plan["expect"] == "waived":
        if outcome == "killed":
            return "failed", f"waived but killed by {row['test']}, drop the waiver"
        outcome, note = "waived", plan["reason"]
    elif outcome == "survived":
        return "failed", f"survived {row['test']}"
    else:
        note = f"by {row['test']}: {detail}"
    if plan["top"]:
        check, where = run_check(plan, copy, args)
        if check == "equivalent":
            return "failed", f"{outcome} {note}, but the equivalence check found no difference at {where}"
        if check == "error":
            return check, where
        note += f"; differs at {where}"
    return outcome, note


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ids", default="", help="space-separated mutant ids, default all")
    parser.add_argument("--sim", default="verilator")
    parser.add_argument("--hook", default="")
    parser.add_argument("--equiv", default="", help="command that checks equivalence from reset")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--out", default=str(ROOT / "build" / "mutants"))
    args = parser.parse_args()
    args.out = Path(args.out).resolve()
    args.out.mkdir(parents=True, exist_ok=True)

    rows = read_table()
    waived = [row["id"] for row in rows if row["outcome"].startswith("waived")]
    if args.ids:
        wanted = set(args.ids.split())
        rows = [row for row in rows if row["id"] in wanted]
    sources = [ROOT / line.strip() for line in RTL_LIST.read_text().splitlines() if line.strip()]
    write_list(sources, args.out / "gold.f")

    # Proofs first, they take longest
    rows.sort(key=lambda row: not row["outcome"].startswith("equivalent"))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = dict(zip([row["id"] for row in rows], pool.map(lambda row: run_one(row, args), rows)))

    failed = 0
    for name in sorted(results):
        outcome, detail = results[name]
        if outcome in ("failed", "error"):
            failed += 1
        print(f"{name} {outcome} {detail}".rstrip())
    counts = {}
    for outcome, _ in results.values():
        counts[outcome] = counts.get(outcome, 0) + 1
    print(", ".join(f"{counts.get(kind, 0)} {kind}" for kind in ("killed", "proved", "waived", "failed", "error")))
    passed = len(results) - failed
    if len(waived) > MAX_WAIVED:
        print(f"{len(waived)} rows waived ({' '.join(waived)}), at most {MAX_WAIVED} allowed")
        failed += 1
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
