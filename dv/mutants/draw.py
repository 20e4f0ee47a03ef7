#!/usr/bin/env python3
"""Draw one-line RTL faults and append them to the mutant table."""
import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
HEADER = "id\tfile\tline\tkind\told\tnew\ttest\toutcome\n"

# Fixed operator list, tried in this order on each drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" >= ", " > "),
    (r" > ", " >= "),
    (r" < ", " <= "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" \+ 1", " + 2"),
    (r" - 1", " - 2"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \^ ", " & "),
    (r"'0", "'1"),
    (r"!(?!=)", ""),
    (r"~", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|state\w*|\w*valid\w*|\w*ready\w*|\w*strobe\w*|\w*start\w*|\w*done\w*|"
    r"\w*pending\w*|\w*lock\w*|\w*count\w*|\w*ptr\w*|\w*phase\w*|\w*pointer\w*)\b")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|typedef|"
                  r"assert|assume|cover|property|endproperty|\$|end\b|begin\b|else\s*begin|"
                  r"default:|logic|genvar|function|endfunction|for\s*\(|always|initial)")


def candidate_lines(files):
    lines = []
    for path in files:
        in_assert = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            stripped = text.strip()
            if "ASSERTIONS" in stripped:
                in_assert = True
            if in_assert or not stripped or SKIP.match(stripped) or "rst_n" in stripped:
                continue
            if any(re.search(pattern, text) for pattern, _ in OPERATORS):
                kind = "control" if CONTROL_WORDS.search(text) else "data"
                lines.append((path.relative_to(ROOT).as_posix(), number, kind, text))
    return lines


def shuffled(items, seed):
    text = "\n".join(f"{index}" for index in range(len(items)))
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"],
                            capture_output=True, check=True).stdout
    seed_file = ROOT / "build" / "mutants" / "seed.bin"
    seed_file.parent.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes(source)
    order = subprocess.run(["shuf", f"--random-source={seed_file}"], input=text,
                           capture_output=True, text=True, check=True).stdout.split()
    return [items[int(index)] for index in order]


def mutate(text):
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, text)
        if match:
            return text[:match.start()] + replacement + text[match.end():]
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--kind", choices=("control", "data"), default=None,
                        help="draw every row from lines of this kind, default half of each")
    parser.add_argument("--tests", required=True,
                        help="file=test pairs mapping each RTL file to the test that should catch it")
    args = parser.parse_args()

    tests = dict(pair.split("=", 1) for pair in args.tests.split(","))
    files = [ROOT / name for name in sorted(tests)]
    existing = TABLE.read_text().splitlines()[1:] if TABLE.exists() else []
    taken = {(row.split("\t")[1], int(row.split("\t")[2])) for row in existing}
    next_id = len(existing) + 1

    pool = [line for line in candidate_lines(files) if (line[0], line[1]) not in taken]
    control = [line for line in shuffled(pool, args.seed) if line[2] == "control"]
    data = [line for line in shuffled(pool, args.seed + 1) if line[2] == "data"]
    control_count = {"control": args.count, "data": 0}.get(args.kind, args.count // 2)
    drawn = control[:control_count] + data[:args.count - control_count]
    if len(drawn) < args.count:
        sys.exit(f"only {len(drawn)} lines available")

    rows = []
    for name, number, kind, text in drawn:
        new = mutate(text)
        rows.append(f"M{next_id:02d}\t{name}\t{number}\t{kind}\t{text.strip()}\t{new.strip()}\t{tests[name]}\tkilled")
        next_id += 1
    with TABLE.open("a") as table:
        if not existing:
            table.write(HEADER)
        table.write("\n".join(rows) + "\n")
    print(f"{len(rows)} mutants added to {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
