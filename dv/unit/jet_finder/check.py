#!/usr/bin/env python3
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from unit_check import grid_row, run  # noqa: E402
from dtau_model.jets import find_jets  # noqa: E402

DUMP_NAME = "jets.txt"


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


def read_crossings(cfg, records):
    crossings = {}
    current = None
    for fields in records:
        tag = fields[0]
        if tag == "X":
            index = int(fields[1])
            current = Crossing(index, fields[2], int(fields[3]), int(fields[4]), cfg)
            crossings[index] = current
        elif tag == "U":
            row, values = grid_row(fields)
            current.raw[row] = values
        elif tag == "E":
            row, values = grid_row(fields)
            current.et[row] = values
        elif tag == "V":
            current.valid[int(fields[1])] = [bit == "1" for bit in fields[2]]
        elif tag == "R":
            crossings[int(fields[1])].rows.append(int(fields[2]))
        elif tag == "J":
            crossings[int(fields[1])].jets.append(tuple(int(value) for value in fields[2:]))
        elif tag == "A":
            crossings[int(fields[1])].aborted = True
    return crossings


def check(cfg, records, errors):
    checked = 0
    expected_total = 0
    kinds = {}
    for crossing in read_crossings(cfg, records).values():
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
    return f"{checked} crossings, {expected_total} jets expected"


if __name__ == "__main__":
    sys.exit(run(DUMP_NAME, check))
