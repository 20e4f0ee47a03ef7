#!/usr/bin/env python3
import struct
import sys
import zlib
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from unit_check import run  # noqa: E402

DUMP_NAME = "frames.txt"
KIND_SUMS = 3

# Summary places of the jet LUT and pile-up events, from the event flags
# {pu_ded, pu_sec, iso_ded, iso_sec, cal_ded, cal_sec}
EVENT_BITS = {0: 0, 1: 1, 4: 4, 5: 5}


def signed_word(value):
    return value & 0xFFFFFFFF


def expected_frame(num_links, crossing):
    (bx, bc0, bank, lut_ready, link_valid, seeds, sort_over, early, late,
     et, ex, ey, ht, mhtx, mhty, ht_count, region, playback) = crossing
    link_valid &= (1 << num_links) - 1
    invalid = num_links - bin(link_valid).count("1")

    header = bx & 0xFFF
    header |= bc0 << 12
    header |= ((link_valid >> 32) & 0xF) << 14
    header |= int(sort_over != 0) << 18
    header |= bank << 19
    header |= lut_ready << 20
    header |= int(invalid != 0) << 21
    header |= KIND_SUMS << 22
    header |= (region << 25) | (playback << 31)

    events = early | late
    summary = sum(((events >> flag) & 1) << place for flag, place in EVENT_BITS.items())
    summary |= bank << 6
    summary |= invalid << 7
    summary |= seeds << 13
    summary |= ht_count << 20

    words = [header, link_valid & 0xFFFFFFFF, et, signed_word(ex), signed_word(ey),
             ht, signed_word(mhtx), signed_word(mhty), summary]
    words.append(zlib.crc32(struct.pack("<9I", *words)))
    return words


def read_dump(records):
    crossings = []
    frames = []
    current = []
    for fields in records:
        if fields[0] == "X":
            values = [int(field, 16) if position in (4, 7, 8) else int(field)
                      for position, field in enumerate(fields[1:])]
            if not values[-1]:
                crossings.append(values[:-1])
        elif fields[0] == "O":
            sof, data = int(fields[1]), int(fields[2], 16)
            if sof and current:
                frames.append(current)
                current = []
            current.append((sof, data))
        elif fields[0] == "A":
            current = []
    if current:
        frames.append(current)
    return crossings, frames


def check(cfg, records, errors):
    crossings, frames = read_dump(records)
    if not crossings:
        errors.append("no crossing ran without a reset")
    elif len(frames) != len(crossings):
        errors.append(f"{len(frames)} whole frames for {len(crossings)} crossings")
    else:
        signs = set()
        for number, (crossing, got) in enumerate(zip(crossings, frames)):
            want = expected_frame(cfg.num_links, crossing)
            signs.update(value < 0 for value in (crossing[10], crossing[11], crossing[13], crossing[14]))
            if len(got) != len(want):
                errors.append(f"frame {number}: {len(got)} words")
                continue
            for index, (sof, data) in enumerate(got):
                if sof != int(index == 0) or data != want[index]:
                    errors.append(f"frame {number} word {index}: expected {want[index]:08x} "
                                  f"sof {int(index == 0)}, seen {data:08x} sof {sof}")
        if signs != {False, True}:
            errors.append("the sums never took both signs")
    return f"{len(crossings)} frames"


if __name__ == "__main__":
    sys.exit(run(DUMP_NAME, check))
