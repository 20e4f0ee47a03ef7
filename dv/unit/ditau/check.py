#!/usr/bin/env python3
import sys
from pathlib import Path
from types import SimpleNamespace

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from unit_check import run  # noqa: E402
from dtau_model.ditau import NUM_LANES, PairRule, pair_result  # noqa: E402

DUMP_NAME = "ditau.txt"
SOURCE_NAMES = ("none", "own", "below", "above")


def read_dump(records):
    crossings = []
    for fields in records:
        tag = fields[0]
        if tag == "X":
            number, bank, thr, wp_lead, wp_sub, dr2_min, dr2_max = (int(value) for value in fields[1:8])
            used = int(fields[8], 16)
            crossings.append(SimpleNamespace(
                number=number, bank=bank,
                rule=PairRule(thr, wp_lead, wp_sub, dr2_min, dr2_max),
                used=[bool(used >> lane & 1) for lane in range(NUM_LANES)],
                intent=int(fields[9]), name=" ".join(fields[10:]),
                own={}, lanes=[{} for _ in range(NUM_LANES)], seen=None))
        elif tag == "T":
            crossings[-1].own[int(fields[1])] = int(fields[2], 16)
        elif tag == "N":
            crossings[-1].lanes[int(fields[1])][int(fields[2])] = int(fields[3], 16)
        elif tag == "Y":
            crossings[-1].seen = SimpleNamespace(
                valid=fields[1] == "1", lead=int(fields[2], 16), sub=int(fields[3], 16),
                count=int(fields[4]), dr2=int(fields[5]))
    return crossings


def describe(word):
    if word == 0:
        return "0"
    return f"{word:08x} ({SOURCE_NAMES[word & 3]})"


def check(cfg, records, problems):
    crossings = read_dump(records)
    pairs = cfg.num_out // 2
    with_pair = 0
    with_lane_leg = 0
    for xing in crossings:
        own = [xing.own[rank] for rank in range(cfg.num_out)]
        lanes = [[xing.lanes[lane][k] for k in range(pairs)] for lane in range(NUM_LANES)]
        expected = pair_result(cfg, xing.rule, own, lanes, xing.used)
        seen = xing.seen
        where = f"crossing {xing.number} ({xing.name})"

        if xing.intent >= 0 and expected.count != xing.intent:
            problems.append(f"{where}: the case is built for count {xing.intent}, "
                            f"the model gives {expected.count}")
        if seen is None:
            problems.append(f"{where}: no outputs dumped")
            continue
        if not seen.valid:
            problems.append(f"{where}: pair_valid low")
        got = (seen.lead, seen.sub, seen.count, seen.dr2)
        want = (expected.lead, expected.sub, expected.count, expected.dr2)
        if got != want:
            problems.append(
                f"{where}: expected lead {describe(want[0])} sub {describe(want[1])} count {want[2]} "
                f"dr2 {want[3]}, seen lead {describe(got[0])} sub {describe(got[1])} count {got[2]} "
                f"dr2 {got[3]}")
        if expected.count:
            with_pair += 1
            with_lane_leg += (expected.sub & 3) > 1
    return (f"{len(crossings)} crossings, {with_pair} with a pair, "
            f"{with_lane_leg} with a neighbour leg")


if __name__ == "__main__":
    sys.exit(run(DUMP_NAME, check))
