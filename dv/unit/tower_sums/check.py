#!/usr/bin/env python3
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from dtau_model.config import BUILDS  # noqa: E402
from dtau_model.sums import coef_word, tower_sums  # noqa: E402

DUMP_NAME = "sums.txt"
MAX_REPORTED = 20


class Crossing:
    def __init__(self, fields, cfg):
        self.index = int(fields[0])
        self.kind = fields[1]
        self.param = int(fields[2])
        self.bank = int(fields[3])
        self.threshold = int(fields[5])
        self.coefs = []
        self.et = np.zeros((cfg.grid_rows, cfg.grid_cols), dtype=np.int64)
        self.seen = None


def read_dump(path):
    cfg = None
    crossings = {}
    current = None
    ended = False
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        tag = fields[0]
        if tag == "CFG":
            cfg = BUILDS[fields[1]]
        elif tag == "X":
            current = Crossing(fields[1:], cfg)
            crossings[current.index] = current
        elif tag == "K":
            current.coefs.append((int(fields[2]), int(fields[3])))
        elif tag == "E":
            current.et[int(fields[1])] = [int(value) for value in fields[2:]]
        elif tag == "S":
            crossings[int(fields[1])].seen = tuple(int(value) for value in fields[2:])
        elif tag == "END":
            ended = True
    return cfg, crossings, ended


def main():
    if len(sys.argv) != 2:
        print("usage: check.py RUN_DIR")
        return 2
    path = Path(sys.argv[1]) / DUMP_NAME
    if not path.is_file():
        print(f"check.py: no dump at {path}")
        print("TEST FAILED")
        return 1

    cfg, crossings, ended = read_dump(path)
    errors = []
    if cfg is None or not ended or not crossings:
        errors.append("dump incomplete")

    kinds = {}
    signs = set()
    for crossing in crossings.values():
        # The bench drives E after validity gating, so every tower counts as valid.
        valid = np.ones(crossing.et.shape, dtype=bool)
        words = [coef_word(cos, sin) for cos, sin in crossing.coefs]
        sums = tower_sums(cfg, crossing.et, valid, crossing.threshold, words)
        want = (sums.et, sums.ex, sums.ey)
        kinds[crossing.kind] = kinds.get(crossing.kind, 0) + 1
        signs.update(value < 0 for value in want[1:])
        if crossing.seen is None:
            errors.append(f"crossing {crossing.index} ({crossing.kind}): no sums seen")
        elif crossing.seen != want:
            errors.append(f"crossing {crossing.index} ({crossing.kind} {crossing.param}, bank "
                          f"{crossing.bank}): ET, Ex, Ey expected {want}, seen {crossing.seen}")
    if signs != {False, True}:
        errors.append("the vector sums never took both signs")

    for text in errors[:MAX_REPORTED]:
        print(f"MISMATCH {text}")
    summary = ", ".join(f"{kind} {count}" for kind, count in sorted(kinds.items()))
    print(f"check.py: {len(crossings)} crossings ({summary}), {len(errors)} mismatches")
    print("TEST PASSED" if not errors else "TEST FAILED")
    return 0 if not errors else 1


if __name__ == "__main__":
    sys.exit(main())
