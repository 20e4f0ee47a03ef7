#!/usr/bin/env python3
import struct
import sys
import zlib
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from unit_check import run  # noqa: E402

DUMP_NAME = "frames.txt"
TAU, EG, JET = 0, 1, 2


def expected_frames(cfg, crossing, cands, kind):
    num_links, num_out = cfg.num_links, cfg.num_out
    (bx, bc0, bank, lut_ready, link_valid, seeds, presort, sort_over, ntt, ntt_comp,
     unmerged, early, late, region, playback) = crossing
    link_valid &= (1 << num_links) - 1
    invalid = num_links - bin(link_valid).count("1")
    events = early | late
    pairs = num_out // 2
    frames = []
    for link in range(2):
        header = (bx & 0xFFF) | (bc0 << 12) | (link << 13)
        header |= ((link_valid >> 32) & 0xF) << 14
        # Jets have no pre-sort, so the pre-sort input never reaches their frames.
        overflow = sort_over != 0 if kind == JET else presort != 0 or sort_over != 0
        header |= int(overflow) << 18
        header |= bank << 19
        header |= lut_ready << 20
        header |= int(invalid != 0) << 21
        header |= kind << 22
        header |= (region << 25) | (playback << 31)
        words = [header, link_valid & 0xFFFFFFFF]
        for index in range(6):
            words.append(cands[index][link] if index < pairs else 0)
        if link == 0:
            summary = seeds | (sort_over << 14)
            if kind != JET:
                summary |= presort << 7
            if kind == TAU:
                summary |= (ntt << 19) | (ntt_comp << 27)
        else:
            summary = events | (bank << 6) | (invalid << 7)
            if kind == TAU:
                summary |= unmerged << 13
        words.append(summary)
        words.append(zlib.crc32(struct.pack("<9I", *words)))
        frames.append(words)
    return frames


def check(cfg, records, errors):
    crossings = []
    seen = [[] for link in range(6)]
    for fields in records:
        if fields[0] == "X":
            values = [int(field, 16) if position in (4, 11, 12) else int(field)
                      for position, field in enumerate(fields[1:])]
            crossings.append((values, {}))
        elif fields[0] == "C":
            crossings[-1][1][int(fields[1])] = (int(fields[2], 16), int(fields[3], 16))
        elif fields[0] == "O":
            seen[int(fields[1])].append((int(fields[2]), int(fields[3], 16)))

    # Links 2 and 3 are the e/gamma framer and links 4 and 5 the jet
    # framer, all on the same inputs.
    for link in range(6):
        words = seen[link]
        if len(words) != 10 * len(crossings):
            errors.append(f"link {link}: {len(words)} words for {len(crossings)} frames")
            continue
        for number, (crossing, cands) in enumerate(crossings):
            want = expected_frames(cfg, crossing, cands, link // 2)[link % 2]
            got = words[10 * number:10 * number + 10]
            for index, (sof, data) in enumerate(got):
                if sof != int(index == 0) or data != want[index]:
                    errors.append(f"frame {number} link {link} word {index}: "
                                  f"expected {want[index]:08x} sof {int(index == 0)}, "
                                  f"seen {data:08x} sof {sof}")
    return f"{len(crossings)} frames"


if __name__ == "__main__":
    sys.exit(run(DUMP_NAME, check))
