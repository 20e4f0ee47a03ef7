import math
from dataclasses import dataclass

import numpy as np

from .config import (COEF_BITS, COEF_FRAC_BITS, FRAME_WORDS, HT_COUNT_MAX, HT_THR_BITS,
                     JET_CAL_MAX, KIND_SUMS, SUM_THR_BITS)
from .frames import crc32_words, frame_header


@dataclass
class TowerSums:
    et: int
    ex: int
    ey: int
    rows: list        # T(i) of every core row


@dataclass
class JetSums:
    ht: int
    mhtx: int
    mhty: int
    ht_count: int


# COEFFICIENTS

def coef_value(code):
    """Signed value of a 16-bit coefficient code, in units of 2^-14."""
    code = int(code) & ((1 << COEF_BITS) - 1)
    return code - (1 << COEF_BITS) if code >> (COEF_BITS - 1) else code


def coef_code(value):
    """16-bit code of a real coefficient.

    value x 2^14 is rounded to the nearest integer with ties away from zero and
    then clamped to the code range, so +1.0 gives 0x4000 and -1.0 gives 0xC000.
    """
    scaled = abs(value) * (1 << COEF_FRAC_BITS)
    magnitude = math.floor(scaled + 0.5)
    signed = -magnitude if value < 0 else magnitude
    low, high = -(1 << (COEF_BITS - 1)), (1 << (COEF_BITS - 1)) - 1
    return min(max(signed, low), high) & ((1 << COEF_BITS) - 1)


def coef_word(cos_code, sin_code):
    """SUM_COEF register word: C(i) in [15:0], S(i) in [31:16]."""
    mask = (1 << COEF_BITS) - 1
    return int(cos_code) & mask | (int(sin_code) & mask) << COEF_BITS


def coef_pair(word):
    """(C, S) as signed integers of a SUM_COEF register word."""
    return coef_value(word), coef_value(int(word) >> COEF_BITS)


def sector_coefs(cfg, first_phi, step):
    """Register words of a region whose core row i sits at phi first_phi + i x step (radians)."""
    words = []
    for row in range(cfg.core_rows):
        phi = first_phi + row * step
        words.append(coef_word(coef_code(math.cos(phi)), coef_code(math.sin(phi))))
    return words


# ROUNDING

def round_sum(value):
    """Nearest integer of a sum with 14 fraction bits, ties away from zero."""
    half = 1 << (COEF_FRAC_BITS - 1)
    if value >= 0:
        return (value + half) >> COEF_FRAC_BITS
    return -((-value + half) >> COEF_FRAC_BITS)


# SUMS

def tower_sums(cfg, et, valid, sum_thr, coefs):
    """Tower sums of one crossing.

    et is the grid E after validity gating and pile-up subtraction, valid the tower
    validity and coefs the SUM_COEF register words of the crossing's bank, one per
    core row. Only core towers above the low 9 bits of sum_thr enter.
    """
    threshold = int(sum_thr) & ((1 << SUM_THR_BITS) - 1)
    et = np.where(valid, et, 0).astype(np.int64)
    rows = []
    for row in range(cfg.halo_rows, cfg.grid_rows - cfg.halo_rows):
        line = et[row, cfg.halo_cols:cfg.grid_cols - cfg.halo_cols]
        rows.append(int(line[line > threshold].sum()))
    pairs = [coef_pair(word) for word in coefs]
    ex = sum(total * pairs[i][0] for i, total in enumerate(rows))
    ey = sum(total * pairs[i][1] for i, total in enumerate(rows))
    return TowerSums(sum(rows), round_sum(ex), round_sum(ey), rows)


def jet_sums(sent, ht_thr, coefs):
    """Jet sums over the sent jets, each giving its calibrated ET and seed phi index."""
    threshold = int(ht_thr) & ((1 << HT_THR_BITS) - 1)
    pairs = [coef_pair(word) for word in coefs]
    ht = mhtx = mhty = count = 0
    for jet in sent:
        value = int(jet.cal_et) & JET_CAL_MAX
        if value <= threshold:
            continue
        ht += value
        mhtx += value * pairs[jet.phi][0]
        mhty += value * pairs[jet.phi][1]
        count += 1
    return JetSums(ht, round_sum(mhtx), round_sum(mhty), count)


# FRAME

def sums_frame(cfg, xing, result, tower, jet):
    """Link 6 frame of a crossing.

    xing gives bx, bank, lut_ready and link_valid_mask, result the jet count, jet sort
    overflow and jet LUT flags, tower and jet the sums.
    """
    mask = xing.link_valid_mask
    invalid = cfg.num_links - bin(mask).count("1")
    header = frame_header(cfg, xing, 0, result.jet_sort_overflow > 0, KIND_SUMS)
    words = [header, mask & 0xFFFFFFFF]
    for value in (tower.et, tower.ex, tower.ey, jet.ht, jet.mhtx, jet.mhty):
        words.append(int(value) & 0xFFFFFFFF)
    summary = (result.jet_lut_flags & 0x3F | xing.bank << 6 | invalid << 7
               | min(len(result.jets), HT_COUNT_MAX) << 13 | min(jet.ht_count, HT_COUNT_MAX) << 20)
    words.append(summary)
    words.append(crc32_words(words))
    assert len(words) == FRAME_WORDS
    return words


def crossing_sums(cfg, et, valid, result, sum_thr, ht_thr, coefs):
    """Tower and jet sums of a processed crossing from its bank's registers."""
    return tower_sums(cfg, et, valid, sum_thr, coefs), jet_sums(result.jet_sent, ht_thr, coefs)
