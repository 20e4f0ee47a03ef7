#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
TARGET = 90.0


def read_points(path):
    """Coverage points of a Verilator coverage file as (keys, count)."""
    points = []
    for line in Path(path).read_text(errors="replace").splitlines():
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if not match:
            continue
        keys = {}
        for field in match.group(1).split("\x01"):
            if "\x02" in field:
                name, value = field.split("\x02", 1)
                keys[name] = value
        points.append((keys, int(match.group(2))))
    return points


def read_exclusions():
    """Exclusions as (file, source text, reason). A line with no reason is an error."""
    rules = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split(" | ")]
        if len(fields) != 3 or not all(fields):
            sys.exit(f"error: {EXCLUSIONS.name}:{number}: want 'file | source text | reason'")
        rules.append(tuple(fields))
    return rules


def source_lines(keys):
    """Source lines of a line or branch point, which Verilator lists in 'S'."""
    lines = set()
    for span in keys.get("S", "").split(","):
        if "-" in span:
            low, high = span.split("-")
            lines.update(range(int(low), int(high) + 1))
        elif span:
            lines.add(int(span))
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("runs", help="folder searched for coverage.dat files")
    parser.add_argument("--out", required=True, help="folder for the merged file and the report")
    args = parser.parse_args()

    files = sorted(Path(args.runs).rglob("coverage.dat"))
    if not files:
        sys.exit(f"error: no coverage.dat under {args.runs}")
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    merged = out / "merged.dat"
    status = subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in files]).returncode
    if status != 0 or not merged.is_file():
        sys.exit("error: verilator_coverage could not merge the coverage files")

    rtl = (ROOT / "rtl").resolve()
    texts = {}
    rules = read_exclusions()
    used_rules = set()

    # LINES AND BRANCHES
    line_hits = defaultdict(int)  # (file, line) -> count
    branch_hits = defaultdict(int)  # (file, line, column, comment) -> count
    cover_hits = defaultdict(int)  # cover point name -> count
    for keys, count in read_points(merged):
        page = keys.get("page", "")
        if keys.get("t") == "user":
            hier = keys.get("h", "").split(".")
            if "u_cover" not in hier:
                continue
            index = hier.index("u_cover")
            module = re.sub(r"__\w+$", "", page.split("/", 1)[1])
            name = ".".join([module] + hier[index + 1:])
            cover_hits[name] += count
            continue
        if keys.get("t") == "covergroup":
            # A bin names its covergroup and coverpoint but not the instance,
            # so the file of the covergroup stands for the module.
            source = Path(keys.get("f", ""))
            if source.parent.name != "coverage":
                continue
            cover_hits[f"{source.stem}.{keys.get('h', '')}"] += count
            continue

        path = Path(keys.get("f", ""))
        if not path.is_absolute():
            path = (ROOT / path).resolve()
        if rtl not in path.parents:
            continue
        name = str(path.relative_to(ROOT))
        if name not in texts:
            texts[name] = path.read_text(errors="replace").splitlines()

        excluded = False
        line = int(keys.get("l", "0"))
        text = texts[name][line - 1].strip() if 0 < line <= len(texts[name]) else ""
        for rule in rules:
            if rule[0] == name and rule[1] in text:
                used_rules.add(rule)
                excluded = True
        if excluded:
            continue

        if keys.get("t") == "branch":
            branch_hits[(name, line, keys.get("n", ""), keys.get("o", ""))] += count
        if keys.get("t") in ("line", "branch"):
            for number in source_lines(keys):
                line_hits[(name, number)] += count

    unused = [rule for rule in rules if rule not in used_rules]
    for rule in unused:
        print(f"exclusion matches no coverage point: {rule[0]} | {rule[1]}")

    # REPORT
    report = []
    failed = bool(unused)
    for title, hits in (("lines", line_hits), ("branches", branch_hits)):
        total = len(hits)
        covered = sum(1 for count in hits.values() if count > 0)
        percent = 100.0 * covered / total if total else 0.0
        verdict = "ok" if total and percent >= TARGET else "BELOW TARGET"
        failed |= verdict != "ok"
        report.append(f"{title}: {covered} of {total} covered, {percent:.1f}% (target {TARGET:.0f}%) {verdict}")

    missed_covers = sorted(name for name, count in cover_hits.items() if count == 0)
    failed |= bool(missed_covers) or not cover_hits
    report.append(f"cover points: {len(cover_hits) - len(missed_covers)} of {len(cover_hits)} hit")

    lines = ["Missed lines:"]
    for (name, number), count in sorted(line_hits.items()):
        if count == 0:
            lines.append(f"  {name}:{number}: {texts[name][number - 1].strip()}")
    lines.append("Missed branches:")
    for (name, number, column, comment), count in sorted(branch_hits.items()):
        if count == 0:
            lines.append(f"  {name}:{number}: {comment}: {texts[name][number - 1].strip()}")
    lines.append("Cover points:")
    for name, count in sorted(cover_hits.items()):
        lines.append(f"  {count:8d} {name}")
    (out / "report.txt").write_text("\n".join(report + lines) + "\n")

    for name in missed_covers:
        print(f"cover point never hit: {name}")
    print("\n".join(report))
    print(f"details in {out / 'report.txt'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
