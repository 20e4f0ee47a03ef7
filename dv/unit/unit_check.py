import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from dtau_model.config import BUILDS  # noqa: E402

MAX_REPORTED = 20


def read_records(path):
    """Build, END flag and the fields of the other lines of a dump, tag first."""
    build = None
    ended = False
    records = []
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "CFG":
            build = fields[1]
        elif fields[0] == "END":
            ended = True
        else:
            records.append(fields)
    return build, ended, records


def grid_row(fields):
    """Row and values of a line written by dump_row."""
    return int(fields[1]), [int(value) for value in fields[2:]]


def require(counts, keys, errors):
    for key in keys:
        if counts[key] == 0:
            errors.append(f"no crossing exercised {key}")


def run(dump_name, check):
    """Compares the dump of the run folder named on the command line and gives the verdict.

    check(cfg, records, errors) appends a line to errors for every mismatch and returns the
    summary of what it compared.
    """
    if len(sys.argv) != 2:
        print("usage: check.py RUN_DIR")
        return 2
    path = Path(sys.argv[1]) / dump_name
    if not path.is_file():
        print(f"check.py: no dump at {path}")
        print("TEST FAILED")
        return 1

    build, ended, records = read_records(path)
    errors = []
    if build not in BUILDS:
        errors.append(f"dump names no build ({build})")
        summary = "nothing compared"
    else:
        if not ended:
            errors.append("dump has no END line")
        if not any(fields[0] == "X" for fields in records):
            errors.append("dump holds no crossing")
        summary = check(BUILDS[build], records, errors)

    for text in errors[:MAX_REPORTED]:
        print(f"MISMATCH {text}")
    print(f"check.py: {summary}, {len(errors)} mismatches")
    print("TEST PASSED" if not errors else "TEST FAILED")
    return 0 if not errors else 1
