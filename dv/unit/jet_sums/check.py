#!/usr/bin/env python3
import sys
from pathlib import Path
from types import SimpleNamespace

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from dtau_model.config import BUILDS  # noqa: E402
from dtau_model.sums import coef_word, jet_sums  # noqa: E402

DUMP_NAME = "jet_sums.txt"
SHOW_DELAY = 9  # pair 0 at R + 46, sums strobe at R + 55
MAX_REPORTED = 20
KINDS = ("empty", "threshold", "unit coefficients", "ties", "maximum", "random")
HALF = 1 << 13
COEF_MINUS_TWO = -(1 << 15)


def read_dump(path):
    build = None
    crossings = []
    pair_cycles = []
    shown = []
    ended = False
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        tag = fields[0]
        if tag == "CFG":
            build = fields[1]
        elif tag == "X":
            kind, bank, thr = (int(value) for value in fields[1:4])
            crossings.append(SimpleNamespace(kind=kind, bank=bank, ht_thr=thr, coef={}, jets=[]))
        elif tag == "C":
            row, cos, sin = (int(value) for value in fields[1:4])
            crossings[-1].coef[row] = (cos, sin)
        elif tag == "J":
            rank, et, phi = (int(value) for value in fields[1:4])
            crossings[-1].jets.append(SimpleNamespace(rank=rank, cal_et=et, phi=phi))
        elif tag == "P":
            pair_cycles.append(int(fields[1]))
        elif tag == "S":
            cycle, ht, mhtx, mhty, count = (int(value) for value in fields[1:6])
            shown.append(SimpleNamespace(cycle=cycle, ht=ht, mhtx=mhtx, mhty=mhty, ht_count=count))
        elif tag == "END":
            ended = True
    return build, crossings, pair_cycles, shown, ended


def model_sums(crossing):
    words = [coef_word(*crossing.coef[row]) for row in sorted(crossing.coef)]
    return jet_sums(crossing.jets, crossing.ht_thr, words)


def exercised(crossing, counts, previous):
    """Counts the corner cases a crossing reaches, from its inputs alone."""
    entering = [jet for jet in crossing.jets if jet.cal_et > crossing.ht_thr]
    counts["crossings with jets"] += bool(crossing.jets)
    counts["empty"] += not crossing.jets
    counts["ET at HT_THR"] += any(jet.cal_et == crossing.ht_thr for jet in crossing.jets)
    counts["ET at HT_THR + 1"] += any(jet.cal_et == crossing.ht_thr + 1 for jet in crossing.jets)
    counts["twelve of 8191"] += (len(entering) == 12 and all(jet.cal_et == 8191 for jet in entering))
    for value, key in ((1 << 14, "+1.0"), (-(1 << 14), "-1.0"), (0, "0"), (COEF_MINUS_TWO, "-2.0")):
        counts[f"coefficient {key}"] += any(value in crossing.coef[jet.phi] for jet in entering)
    for axis in range(2):
        total = sum(jet.cal_et * crossing.coef[jet.phi][axis] for jet in entering)
        if total % (2 * HALF) == HALF:
            counts["positive tie" if total > 0 else "negative tie"] += 1
    if previous is not None and previous.bank != crossing.bank:
        counts["bank change"] += 1


def main():
    if len(sys.argv) != 2:
        print("usage: check.py RUN_DIR")
        return 2
    path = Path(sys.argv[1]) / DUMP_NAME
    if not path.is_file():
        print(f"check.py: no dump at {path}")
        print("TEST FAILED")
        return 1

    build, crossings, pair_cycles, shown, ended = read_dump(path)
    cfg = BUILDS[build]
    errors = []
    if not ended:
        errors.append("dump has no END line")
    if not (len(crossings) == len(pair_cycles) == len(shown)):
        errors.append(f"{len(crossings)} crossings, {len(pair_cycles)} pair 0 cycles, "
                      f"{len(shown)} strobes")
    for crossing in crossings:
        if len(crossing.jets) > cfg.num_out:
            errors.append(f"crossing with {len(crossing.jets)} jets, more than {cfg.num_out}")

    counts = dict.fromkeys(("crossings with jets", "empty", "ET at HT_THR", "ET at HT_THR + 1",
                            "twelve of 8191", "coefficient +1.0", "coefficient -1.0",
                            "coefficient 0", "coefficient -2.0", "positive tie", "negative tie",
                            "bank change"), 0)
    previous = None
    for index, (crossing, start, seen) in enumerate(zip(crossings, pair_cycles, shown)):
        name = f"crossing {index} ({KINDS[crossing.kind]}, bank {crossing.bank})"
        if seen.cycle - start != SHOW_DELAY:
            errors.append(f"{name}: strobe {seen.cycle - start} cycles after pair 0, "
                          f"expected {SHOW_DELAY}")
        want = model_sums(crossing)
        for field in ("ht", "mhtx", "mhty", "ht_count"):
            if getattr(seen, field) != getattr(want, field):
                errors.append(f"{name}: {field} {getattr(seen, field)}, "
                              f"expected {getattr(want, field)}")
        exercised(crossing, counts, previous)
        previous = crossing

    needed = list(counts)
    if cfg.num_out < 12:
        needed.remove("twelve of 8191")
    for key in needed:
        if counts[key] == 0:
            errors.append(f"no crossing exercised {key}")

    for text in errors[:MAX_REPORTED]:
        print(f"MISMATCH {text}")
    summary = ", ".join(f"{key} {value}" for key, value in counts.items())
    print(f"check.py: {len(crossings)} crossings, {summary}, {len(errors)} mismatches")
    print("TEST PASSED" if not errors else "TEST FAILED")
    return 0 if not errors else 1


if __name__ == "__main__":
    sys.exit(main())
