#!/usr/bin/env python3
import sys
from pathlib import Path
from types import SimpleNamespace

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from unit_check import require, run  # noqa: E402
from dtau_model.sums import coef_word, jet_sums  # noqa: E402

DUMP_NAME = "jet_sums.txt"
SHOW_DELAY = 9  # pair 0 at R + 46, sums strobe at R + 55
KINDS = ("empty", "threshold", "unit coefficients", "ties", "maximum", "random")
HALF = 1 << 13
COEF_MINUS_TWO = -(1 << 15)


def read_dump(records):
    crossings = []
    pair_cycles = []
    shown = []
    for fields in records:
        tag = fields[0]
        if tag == "X":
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
    return crossings, pair_cycles, shown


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


def check(cfg, records, errors):
    crossings, pair_cycles, shown = read_dump(records)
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
    require(counts, needed, errors)
    summary = ", ".join(f"{key} {value}" for key, value in counts.items())
    return f"{len(crossings)} crossings, {summary}"


if __name__ == "__main__":
    sys.exit(run(DUMP_NAME, check))
