#!/usr/bin/env python3
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from dtau_model.config import BUILDS  # noqa: E402
from dtau_model.jets import find_jets  # noqa: E402

DUMP_NAME = "jets.txt"
MAX_REPORTED = 20


class Crossing:
    def __init__(self, index, kind, param, threshold, cfg):
        self.index = index
        self.kind = kind
        self.param = param
        self.threshold = threshold
        self.raw = np.zeros((cfg.grid_rows, cfg.grid_cols), dtype=np.int64)
        self.et = np.zeros_like(self.raw)
        self.valid = np.zeros((cfg.grid_rows, cfg.grid_cols), dtype=bool)
        self.rows = []
        self.jets = []
        self.aborted = False


def read_dump(path):
    cfg = None
    crossings = {}
    ended = False
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        tag = fields[0]
        if tag == "CFG":
            cfg = BUILDS[fields[1]]
        elif tag == "X":
            index = int(fields[1])
            crossings[index] = Crossing(index, fields[2], int(fields[3]), int(fields[4]), cfg)
            current = crossings[index]
        elif tag == "U":
            current.raw[int(fields[1])] = [int(value) for value in fields[2:]]
        elif tag == "E":
            current.et[int(fields[1])] = [int(value) for value in fields[2:]]
        elif tag == "V":
            current.valid[int(fields[1])] = [bit == "1" for bit in fields[2]]
        elif tag == "R":
            crossings[int(fields[1])].rows.append(int(fields[2]))
        elif tag == "J":
            crossings[int(fields[1])].jets.append(tuple(int(value) for value in fields[2:]))
        elif tag == "A":
            crossings[int(fields[1])].aborted = True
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
        cfg = cfg or BUILDS["full"]

    checked = 0
    expected_total = 0
    kinds = {}
    for crossing in crossings.values():
        if crossing.aborted:
            continue
        checked += 1
        name = f"crossing {crossing.index} ({crossing.kind} {crossing.param})"
        if crossing.rows != list(range(cfg.core_rows)):
            errors.append(f"{name}: rows {crossing.rows}")

        # Slot, core row, core column, raw ET, |ieta| bin and window flag
        expected = set()
        for jet in find_jets(cfg, crossing.raw, crossing.et, crossing.valid, crossing.threshold):
            expected.add((jet.eta // (cfg.jet_half + 1), jet.phi, jet.eta, jet.raw_et, jet.ieta_bin,
                          int(jet.q_window)))
        seen = set(crossing.jets)
        expected_total += len(expected)
        kinds[crossing.kind] = kinds.get(crossing.kind, 0) + len(expected)
        if len(seen) != len(crossing.jets):
            errors.append(f"{name}: a jet was seen twice")
        for jet in sorted(expected - seen):
            errors.append(f"{name}: missing jet slot {jet[0]} phi {jet[1]} eta {jet[2]} ET {jet[3]} "
                          f"bin {jet[4]} window flag {jet[5]}")
        for jet in sorted(seen - expected):
            errors.append(f"{name}: extra jet slot {jet[0]} phi {jet[1]} eta {jet[2]} ET {jet[3]} "
                          f"bin {jet[4]} window flag {jet[5]}")

    # Every directed kind that can seed must have produced jets
    for kind in ("KindIsolated", "KindPlateau", "KindRowPair", "KindColPair", "KindGroupEdge",
                 "KindFullPattern", "KindNearMax", "KindFindingI", "KindThreshold", "KindSparse",
                 "KindDense"):
        if kinds.get(kind, 0) == 0:
            errors.append(f"no expected jet from {kind}")
    if checked == 0 or expected_total == 0:
        errors.append("nothing checked")

    for text in errors[:MAX_REPORTED]:
        print(f"MISMATCH {text}")
    print(f"check.py: {checked} crossings, {expected_total} jets expected, {len(errors)} mismatches")
    print("TEST PASSED" if not errors else "TEST FAILED")
    return 0 if not errors else 1


if __name__ == "__main__":
    sys.exit(main())
