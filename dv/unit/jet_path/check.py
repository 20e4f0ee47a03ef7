#!/usr/bin/env python3
import sys
from pathlib import Path
from types import SimpleNamespace

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from unit_check import require, run  # noqa: E402
from dtau_model.config import CAL_DEFAULT, FRAME_WORDS, OUTPUT_OFFSET  # noqa: E402
from dtau_model.frames import jet_frames  # noqa: E402
from dtau_model.jets import Jet, calibrate_jets, compress_jet_et, sort_jets  # noqa: E402

DUMP_NAME = "jet_path.txt"
JET_ROW_OUT = 32  # core row 0 of a crossing enters the jet path at R + 32
JET_WORD_OUT = 46  # calibrated pair k leaves for the energy sums at R + 46 + k
SUMMARY_WORD = 8
KINDS = ("empty", "full row", "most", "ties", "steps", "saturation", "random")


def read_dump(records):
    lut = [{}, {}]
    crossings = []
    row_cycles = []
    words = [[], []]
    drops = []
    pairs = []
    starts = []
    events = [(0, 0, 0)]
    for fields in records:
        tag = fields[0]
        if tag == "L":
            lut[int(fields[1])][int(fields[2])] = int(fields[3], 16)
        elif tag == "X":
            kind, bx, bc0, bank, ready = (int(value) for value in fields[1:6])
            crossings.append(SimpleNamespace(
                kind=kind, bx=bx, bc0=bc0, bank=bank, lut_ready=bool(ready),
                link_valid_mask=int(fields[6], 16), pu_sec=int(fields[7]), pu_ded=int(fields[8]),
                jets=[]))
        elif tag == "J":
            et, phi, eta, ieta_bin, window = (int(value) for value in fields[1:6])
            crossings[-1].jets.append((et, phi, eta, ieta_bin, bool(window)))
        elif tag == "R":
            row_cycles.append(int(fields[1]))
        elif tag == "O":
            words[int(fields[2])].append((int(fields[1]), int(fields[3]), int(fields[4], 16)))
        elif tag == "D":
            drops.append((int(fields[1]), int(fields[2]), int(fields[3])))
        elif tag == "W":
            pairs.append((int(fields[1]), int(fields[2]), int(fields[3], 16), int(fields[4], 16)))
        elif tag == "F":
            starts.append(SimpleNamespace(
                cycle=int(fields[1]), bx=int(fields[2]), bank=int(fields[3]), lut_ready=int(fields[4]),
                seeds=int(fields[5]), link_valid_mask=int(fields[6], 16), pu_sec=int(fields[7]),
                pu_ded=int(fields[8]), overflow=int(fields[9])))
        elif tag == "E":
            events.append((int(fields[1]), int(fields[2]), int(fields[3])))
    sums_ports = SimpleNamespace(pairs=pairs, starts=starts, events=events)
    return lut, crossings, row_cycles, words, drops, sums_ports


def events_at(events, cycle):
    """Jet LUT SEC and DED bits shown in a cycle, from the dumped changes."""
    value = (0, 0)
    for when, sec, ded in events:
        if when > cycle:
            break
        value = (sec, ded)
    return value


def check_sums_ports(cfg, name, index, row_cycle, frames, ports, overflow, crossing, errors):
    """The ports to the energy sums carry the words and crossing info of links 4 and 5."""
    pairs = cfg.num_out // 2
    start = JET_WORD_OUT - JET_ROW_OUT + row_cycle
    seen = [pair for pair in ports.pairs if start <= pair[0] < start + pairs]
    if [pair[0] - start for pair in seen] != list(range(pairs)):
        errors.append(f"{name}: jet pairs to the sums at {[pair[0] - row_cycle for pair in seen]} "
                      f"cycles after row 0")
        return
    for cycle, pair, word0, word1 in seen:
        if pair != cycle - start:
            errors.append(f"{name}: pair index {pair} in the cycle of pair {cycle - start}")
        for link, word in enumerate((word0, word1)):
            if index < len(frames[link]) and word != frames[link][index][1][2 + cycle - start]:
                errors.append(f"{name}: jet word {word:08x} to the sums differs from link {link + 4} "
                              f"word {2 + cycle - start}")

    frame_start = OUTPUT_OFFSET - 1 - JET_ROW_OUT + row_cycle
    info = [item for item in ports.starts if item.cycle == frame_start]
    if len(info) != 1:
        errors.append(f"{name}: no crossing info to the sums at R + {OUTPUT_OFFSET - 1}")
        return
    info = info[0]
    want = (crossing.bx, crossing.bank, int(crossing.lut_ready), len(crossing.jets),
            crossing.link_valid_mask, crossing.pu_sec, crossing.pu_ded, min(overflow, 31))
    got = (info.bx, info.bank, info.lut_ready, info.seeds, info.link_valid_mask, info.pu_sec,
           info.pu_ded, info.overflow)
    if got != want:
        errors.append(f"{name}: crossing info to the sums {got}, expected {want}")
    if index < len(frames[1]):
        summary = frames[1][index][1][SUMMARY_WORD]
        sec, ded = events_at(ports.events, frame_start + SUMMARY_WORD)
        if (sec, ded) != (summary & 1, summary >> 1 & 1):
            errors.append(f"{name}: jet LUT events {sec} {ded} to the sums differ from link 5")


def expected(cfg, lut, crossing):
    jets = [Jet(row=phi + cfg.halo_rows, col=eta + cfg.halo_cols, phi=phi, eta=eta, raw_et=et,
                q_window=window, ieta_bin=ieta_bin, comp_et=compress_jet_et(et))
            for et, phi, eta, ieta_bin, window in crossing.jets]
    sent, overflow = sort_jets(cfg, jets)
    calibrate_jets(sent, lut[crossing.bank], crossing.lut_ready, CAL_DEFAULT)
    for jet in sent:
        jet.q_lut = jet.q_lut or bool(crossing.pu_ded)
    result = SimpleNamespace(jets=jets, jet_sent=sent, jet_sort_overflow=overflow,
                             jet_lut_flags=crossing.pu_sec << 4 | crossing.pu_ded << 5)
    return jet_frames(cfg, crossing, result), overflow, sent


def split_frames(link, stream, errors):
    """Frames of one link as (cycle of word 0, words)."""
    frames = []
    for position, (cycle, sof, data) in enumerate(stream):
        if sof:
            frames.append((cycle, [data]))
        elif not frames:
            errors.append(f"link {link + 4}: valid word before any sof at cycle {cycle}")
        else:
            start, words = frames[-1]
            if cycle != start + len(words):
                errors.append(f"link {link + 4}: gap in the frame of cycle {start}")
            words.append(data)
    for start, words in frames:
        if len(words) != FRAME_WORDS:
            errors.append(f"link {link + 4}: frame of cycle {start} has {len(words)} words")
    return frames


def check(cfg, records, errors):
    lut, crossings, row_cycles, words, drops, sums_ports = read_dump(records)
    frames = [split_frames(link, words[link], errors) for link in range(2)]
    for link in range(2):
        if len(frames[link]) != len(crossings):
            errors.append(f"link {link + 4}: {len(frames[link])} frames for {len(crossings)} crossings")
    if len(row_cycles) != len(crossings) or len(drops) != len(crossings):
        errors.append(f"{len(crossings)} crossings, {len(row_cycles)} row starts, {len(drops)} drop reports")

    names = ["header", "mask"] + [f"jet word {slot}" for slot in range(6)] + ["summary", "CRC"]
    counts = {"jets": 0, "overflow": 0, "saturated": 0, "zero factor": 0, "no init": 0,
              "pile-up DED": 0}
    for index, crossing in enumerate(crossings):
        want, overflow, sent = expected(cfg, lut, crossing)
        counts["jets"] += len(sent)
        counts["overflow"] += overflow > 0
        counts["saturated"] += sum(1 for jet in sent if jet.cal_et == 8191 and crossing.lut_ready)
        counts["zero factor"] += sum(1 for jet in sent if jet.factor == 0 and jet.raw_et > 0)
        counts["no init"] += bool(sent) and not crossing.lut_ready
        counts["pile-up DED"] += bool(sent) and bool(crossing.pu_ded)
        name = f"crossing {index} ({KINDS[crossing.kind]}, BX {crossing.bx})"

        for link in range(2):
            if index >= len(frames[link]):
                break
            start, seen = frames[link][index]
            if index < len(row_cycles) and start - row_cycles[index] != OUTPUT_OFFSET - JET_ROW_OUT:
                errors.append(f"{name}: link {link + 4} word 0 {start - row_cycles[index]} cycles "
                              f"after row 0, expected {OUTPUT_OFFSET - JET_ROW_OUT}")
            for word, (got, exp) in enumerate(zip(seen, want[link])):
                if got != exp:
                    errors.append(f"{name}: link {link + 4} {names[word]} {got:08x}, expected {exp:08x}")

        if index < len(row_cycles):
            check_sums_ports(cfg, name, index, row_cycles[index], frames, sums_ports, overflow,
                             crossing, errors)

        if index < len(drops):
            _, presort, sort = drops[index]
            if presort != 0 or sort != min(overflow, 31):
                errors.append(f"{name}: drop presort {presort} sort {sort}, expected 0 and {overflow}")

    needed = ["jets", "saturated", "zero factor", "no init", "pile-up DED"]
    if cfg.num_out < 12:
        needed.append("overflow")
    require(counts, needed, errors)
    summary = ", ".join(f"{key} {value}" for key, value in counts.items())
    return f"{len(crossings)} crossings, {summary}"


if __name__ == "__main__":
    sys.exit(run(DUMP_NAME, check))
