from dataclasses import dataclass, field

import numpy as np

from . import jets
from .config import (CAL_DEFAULT, CAL_MAX, COMP_ET_BITS, COMP_ET_TABLE, COMP_NTT_BITS,
                     EG_ET_MAX, EG_SHAPE_BITS, EG_SHAPE_SEL_BITS, ISO_MAX, MERGE_PASSES,
                     JET_DEFAULT, SHAPE_BITS)
from .frames import ieta_bin


UNDECIDED = "undecided"
SURVIVED = "survived"
SUPPRESSED = "suppressed"


@dataclass
class Maximum:
    row: int
    col: int
    et: int
    survives: bool = True
    owner: "Maximum" = None
    state: str = UNDECIDED
    decided_pass: int = None  # None when still undecided after the last pass

    def rank_key(self):
        return (-self.et, self.row, self.col)


@dataclass
class Candidate:
    row: int
    col: int
    phi: int
    eta: int
    seed_et: int
    neighbor: tuple
    raw_et: int
    merged: bool
    shape: int
    iso: int
    q_core: bool
    q_window: bool
    cal_et: int = 0
    cal_addr: int = 0
    iso_addr: int = 0
    tight: bool = False
    loose: bool = False
    q_lut: bool = False
    merged_et: int = 0
    row_rank: int = 0         # pre-sort rank in its row, also its calibration port


# Neighbour i of an e/gamma cluster, as (row, column) offsets
EG_NEIGHBOURS = ((-1, -1), (-1, 0), (-1, 1), (0, -1), (0, 1), (1, -1), (1, 0), (1, 1))


@dataclass
class EgCandidate:
    row: int
    col: int
    phi: int
    eta: int
    et: int
    shape: int
    hoe: int
    fine_grain: bool
    merged: bool
    q_cluster: bool
    shape_addr: int = 0
    shape_bit: int = 0
    hoe_addr: int = 0
    hoe_bit: int = 0
    shape_pass: bool = False
    hoe_pass: bool = False
    q_lut: bool = False


@dataclass
class CrossingResult:
    ntt: int
    ntt_comp: int
    seeds: int
    presort_overflow: int
    sort_overflow: int
    unmerged: int
    kept: list
    sent: list
    maxima: list = field(default_factory=list)
    grid: np.ndarray = None
    lut_flags: int = 0
    eg_kept: list = field(default_factory=list)
    eg_sent: list = field(default_factory=list)
    eg_sort_overflow: int = 0
    eg_lut_flags: int = 0
    jets: list = field(default_factory=list)
    jet_sent: list = field(default_factory=list)
    jet_sort_overflow: int = 0
    jet_lut_flags: int = 0


def compress_et(value):
    return sum(1 for step in COMP_ET_TABLE if step <= value)


def core_range(cfg):
    rows = range(cfg.halo_rows, cfg.grid_rows - cfg.halo_rows)
    cols = range(cfg.halo_cols, cfg.grid_cols - cfg.halo_cols)
    return rows, cols


def count_ntt(cfg, et, valid, threshold):
    rows, cols = core_range(cfg)
    core_et = et[rows.start:rows.stop, cols.start:cols.stop]
    core_valid = valid[rows.start:rows.stop, cols.start:cols.stop]
    ntt = int(np.count_nonzero(core_valid & (core_et > threshold)))
    return ntt, min(ntt >> cfg.ntt_shift, 7)


def subtract_pileup(cfg, et, pileup_row):
    out = et.copy()
    for col in range(cfg.grid_cols):
        out[:, col] = np.maximum(out[:, col] - int(pileup_row[ieta_bin(cfg, col)]), 0)
    return out


# LOCAL MAXIMA

def find_maxima(cfg, et):
    maxima = []
    for row in range(1, cfg.grid_rows - 1):
        for col in range(1, cfg.grid_cols - 1):
            centre = et[row, col]
            if centre <= 0:
                continue
            is_max = True
            for dr in (-1, 0, 1):
                for dc in (-1, 0, 1):
                    if dr == 0 and dc == 0:
                        continue
                    other = et[row + dr, col + dc]
                    earlier = dr == -1 or (dr == 0 and dc == -1)
                    if (earlier and not centre > other) or (not earlier and not centre >= other):
                        is_max = False
            if is_max:
                maxima.append(Maximum(row, col, int(centre)))
    maxima.sort(key=Maximum.rank_key)
    return maxima


# VETO AND MERGE

def in_merge_window(cfg, a, b):
    return abs(a.row - b.row) == cfg.merge_rows and abs(a.col - b.col) <= 1


def resolve_merge(cfg, maxima):
    maxima.sort(key=Maximum.rank_key)
    above = [[higher for higher in range(index) if in_merge_window(cfg, maximum, maxima[higher])]
             for index, maximum in enumerate(maxima)]
    for maximum in maxima:
        maximum.state = UNDECIDED
        maximum.decided_pass = None

    # parallel passes on the states at the start of each pass
    for pass_number in range(1, MERGE_PASSES + 1):
        start = [maximum.state for maximum in maxima]
        for index, maximum in enumerate(maxima):
            if start[index] != UNDECIDED:
                continue
            states = [start[higher] for higher in above[index]]
            if SURVIVED in states:
                maximum.state = SUPPRESSED
            elif all(state == SUPPRESSED for state in states):
                maximum.state = SURVIVED
            else:
                continue
            maximum.decided_pass = pass_number

    for maximum in maxima:
        if maximum.state == UNDECIDED:
            maximum.state = SURVIVED

    # owner from the final survivors
    for maximum in maxima:
        maximum.survives = maximum.state == SURVIVED
        maximum.owner = None
        if not maximum.survives:
            maximum.owner = next(other for other in maxima
                                 if other.state == SURVIVED and in_merge_window(cfg, maximum, other))
    return maxima


def in_core(cfg, row, col):
    rows, cols = core_range(cfg)
    return row in rows and col in cols


# CLUSTERS AND ISOLATION

def build_candidate(cfg, et, valid, seed, merged_list):
    row, col = seed.row, seed.col
    best = None
    for dr, dc in ((-1, 0), (1, 0), (0, -1), (0, 1)):
        value = int(et[row + dr, col + dc])
        if best is None or value > best[2]:
            best = (row + dr, col + dc, value)
    n_row, n_col, n_et = best
    raw = seed.et + n_et + sum(m.et for m in merged_list)
    merged = len(merged_list) > 0
    shape = int(merged) << 1 | int(n_row == row)

    r0, r1 = row - cfg.iso_half_rows, row + cfg.iso_half_rows + 1
    c0, c1 = col - cfg.iso_half_cols, col + cfg.iso_half_cols + 1
    window_sum = int(et[r0:r1, c0:c1].sum())
    iso = ISO_MAX if window_sum > ISO_MAX else window_sum - seed.et - n_et

    return Candidate(
        row=row, col=col, phi=row - cfg.halo_rows, eta=col - cfg.halo_cols,
        seed_et=seed.et, neighbor=(n_row, n_col), raw_et=raw, merged=merged, shape=shape,
        iso=iso, q_core=not bool(valid[row - 1:row + 2, col].all() and valid[row, col - 1:col + 2].all()),
        q_window=not bool(valid[r0:r1, c0:c1].all()), merged_et=sum(m.et for m in merged_list))


# E/GAMMA

def build_eg_candidate(cfg, et, valid, hoe, fine_grain, cand, threshold):
    row, col = cand.row, cand.col
    total = cand.seed_et + cand.merged_et
    shape = 0
    for index, (dr, dc) in enumerate(EG_NEIGHBOURS):
        value = int(et[row + dr, col + dc])
        if value > threshold:
            shape |= 1 << index
            total += value
    return EgCandidate(
        row=row, col=col, phi=cand.phi, eta=cand.eta, et=min(total, EG_ET_MAX), shape=shape,
        hoe=int(hoe[row, col]), fine_grain=bool(fine_grain[row, col]), merged=cand.merged,
        q_cluster=not bool(valid[row - 1:row + 2, col - 1:col + 2].all()))


def eg_addresses(cfg, cand):
    bin_ = ieta_bin(cfg, cand.col)
    comp = compress_et(cand.et)
    high = EG_SHAPE_BITS - EG_SHAPE_SEL_BITS
    cand.shape_addr = bin_ << (COMP_ET_BITS + high) | comp << high | cand.shape >> EG_SHAPE_SEL_BITS
    cand.shape_bit = cand.shape & ((1 << EG_SHAPE_SEL_BITS) - 1)
    cand.hoe_addr = bin_ << COMP_ET_BITS | comp
    cand.hoe_bit = cand.hoe << 1 | int(cand.fine_grain)


# WHOLE CROSSING

def process(cfg, et, valid, seed_thr, ntt_thr, cal_lut, iso_lut, pileup, lut_ready,
            hoe=None, fine_grain=None, eg_thr=0, shape_lut=None, hoe_lut=None, jet_thr=0,
            jet_lut=None):
    """et and valid are the gated grid; the LUT arguments are the bank of the crossing."""
    et = np.where(valid, et, 0).astype(np.int64)
    hoe = np.zeros(et.shape, dtype=np.int64) if hoe is None else np.where(valid, hoe, 0)
    fine_grain = (np.zeros(et.shape, dtype=np.int64) if fine_grain is None
                  else np.where(valid, fine_grain, 0))
    shape_lut = np.zeros(cfg.eg_shape_words, dtype=np.int64) if shape_lut is None else shape_lut
    hoe_lut = np.zeros(cfg.eg_hoe_words, dtype=np.int64) if hoe_lut is None else hoe_lut
    jet_lut = np.full(cfg.jet_words, JET_DEFAULT, dtype=np.int64) if jet_lut is None else jet_lut
    raw = et
    ntt, ntt_comp = count_ntt(cfg, et, valid, ntt_thr)
    if cfg.has_pileup:
        pileup_row = pileup[ntt_comp] if lut_ready else [0] * cfg.pileup_bins
        et = subtract_pileup(cfg, et, pileup_row)

    maxima = resolve_merge(cfg, find_maxima(cfg, et))
    seeds = [m for m in maxima if m.survives and in_core(cfg, m.row, m.col) and m.et > seed_thr]
    seed_ids = {id(s) for s in seeds}
    unmerged = sum(1 for m in maxima
                   if not m.survives and in_core(cfg, m.row, m.col) and m.et > seed_thr
                   and id(m.owner) not in seed_ids)

    candidates = []
    for seed in seeds:
        owned = [m for m in maxima if m.owner is seed]
        candidates.append(build_candidate(cfg, et, valid, seed, owned))

    # row pre-sort
    kept = []
    presort_overflow = 0
    for row in core_range(cfg)[0]:
        in_row = sorted((c for c in candidates if c.row == row), key=lambda c: (-c.seed_et, c.col))
        for rank, cand in enumerate(in_row[:cfg.row_keep]):
            cand.row_rank = rank
        kept.extend(in_row[:cfg.row_keep])
        presort_overflow += max(0, len(in_row) - cfg.row_keep)

    # calibration, from one table or from one table per replica
    for cand in kept:
        bin_ = ieta_bin(cfg, cand.col)
        cand.cal_addr = (bin_ << (COMP_ET_BITS + SHAPE_BITS) | compress_et(cand.raw_et) << SHAPE_BITS
                         | cand.shape)
        table = cal_lut[cand.row_rank] if np.ndim(cal_lut) == 2 else cal_lut
        factor = int(table[cand.cal_addr]) if lut_ready else CAL_DEFAULT
        cand.cal_et = min((cand.raw_et * factor) >> 8, CAL_MAX)

    # sort
    ordered = sorted(kept, key=lambda c: (-c.cal_et, c.phi, c.eta))
    sent = ordered[:cfg.num_out]
    sort_overflow = len(ordered) - len(sent)

    # isolation decision
    for cand in sent:
        bin_ = ieta_bin(cfg, cand.col)
        cand.iso_addr = (bin_ << (COMP_ET_BITS + COMP_NTT_BITS) | compress_et(cand.cal_et) << COMP_NTT_BITS
                         | ntt_comp)
        cand.q_lut = not lut_ready
        if lut_ready:
            word = int(iso_lut[cand.iso_addr])
            cand.tight = cand.iso <= (word >> 9 & 0x1FF)
            cand.loose = cand.iso <= (word & 0x1FF)

    # e/gamma clusters of the kept seeds, sort and identification
    eg_kept = [build_eg_candidate(cfg, et, valid, hoe, fine_grain, cand, eg_thr) for cand in kept]
    eg_sent = sorted(eg_kept, key=lambda c: (-c.et, c.phi, c.eta))[:cfg.num_out]
    for cand in eg_sent:
        eg_addresses(cfg, cand)
        cand.q_lut = not lut_ready
        if lut_ready:
            cand.shape_pass = bool(int(shape_lut[cand.shape_addr]) >> cand.shape_bit & 1)
            cand.hoe_pass = bool(int(hoe_lut[cand.hoe_addr]) >> cand.hoe_bit & 1)

    # jets
    found = jets.find_jets(cfg, raw, et, valid, jet_thr)
    jet_sent, jet_sort_overflow = jets.sort_jets(cfg, found)
    jets.calibrate_jets(jet_sent, jet_lut, lut_ready, CAL_DEFAULT)

    return CrossingResult(ntt=ntt, ntt_comp=ntt_comp, seeds=len(seeds),
                          presort_overflow=presort_overflow, sort_overflow=sort_overflow,
                          unmerged=unmerged, kept=kept, sent=sent, maxima=maxima, grid=et,
                          eg_kept=eg_kept, eg_sent=eg_sent,
                          eg_sort_overflow=len(eg_kept) - len(eg_sent), jets=found,
                          jet_sent=jet_sent, jet_sort_overflow=jet_sort_overflow)
