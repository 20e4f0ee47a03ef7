#!/usr/bin/env python3
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from unit_check import grid_row, run  # noqa: E402
from dtau_model.sums import coef_word, tower_sums  # noqa: E402

DUMP_NAME = "sums.txt"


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


def read_crossings(cfg, records):
    crossings = {}
    current = None
    for fields in records:
        tag = fields[0]
        if tag == "X":
            current = Crossing(fields[1:], cfg)
            crossings[current.index] = current
        elif tag == "K":
            current.coefs.append((int(fields[2]), int(fields[3])))
        elif tag == "E":
            row, values = grid_row(fields)
            current.et[row] = values
        elif tag == "S":
            crossings[int(fields[1])].seen = tuple(int(value) for value in fields[2:])
    return crossings


def check(cfg, records, errors):
    crossings = read_crossings(cfg, records)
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
    summary = ", ".join(f"{kind} {count}" for kind, count in sorted(kinds.items()))
    return f"{len(crossings)} crossings ({summary})"


if __name__ == "__main__":
    sys.exit(run(DUMP_NAME, check))
