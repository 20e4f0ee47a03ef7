from dataclasses import dataclass

import numpy as np

from .config import JET_CAL_MAX, JET_COMP_TABLE, JET_FACTOR_BITS, JET_THR_BITS
from .frames import ieta_bin


@dataclass
class Jet:
    row: int          # grid row of the seed
    col: int          # grid column of the seed
    phi: int          # core row
    eta: int          # core column
    raw_et: int       # window sum of E, 16 bits
    q_window: bool
    ieta_bin: int
    comp_et: int
    lut_addr: int = 0
    factor: int = 0
    cal_et: int = 0
    q_lut: bool = False

    def rank_key(self):
        return (-self.raw_et, self.phi, self.eta)


def compress_jet_et(value):
    return sum(1 for step in JET_COMP_TABLE if step <= value)


def is_jet_seed(cfg, raw, row, col, threshold):
    half = cfg.jet_half
    centre = int(raw[row, col])
    if centre <= threshold:
        return False
    for other_row in range(row - half, row + half + 1):
        for other_col in range(col - half, col + half + 1):
            if other_row == row and other_col == col:
                continue
            other = int(raw[other_row, other_col])
            earlier = other_row < row or (other_row == row and other_col < col)
            if earlier and not centre > other:
                return False
            if not earlier and not centre >= other:
                return False
    return True


def find_jets(cfg, raw, et, valid, threshold):
    """Jets of one crossing, in row-major order of their seeds.

    raw is the tower ET after validity gating and before pile-up subtraction
    (U), et the same after subtraction (E) and valid the tower validity, all
    [grid_rows][grid_cols]. threshold is the JET_THR of the crossing's bank,
    of which the low 9 bits are compared. Each Jet gives the seed position as
    grid row and column and as core phi and eta index, the raw ET (the exact
    sum of E over the window, invalid towers adding 0), the window quality
    flag, the |ieta| bin of the seed column and the compressed jet ET. The
    calibration fields are left at 0 for calibrate_jets.
    """
    threshold = int(threshold) & ((1 << JET_THR_BITS) - 1)
    raw = np.where(valid, raw, 0).astype(np.int64)
    et = np.where(valid, et, 0).astype(np.int64)
    half = cfg.jet_half
    jets = []
    for row in range(cfg.halo_rows, cfg.grid_rows - cfg.halo_rows):
        for col in range(cfg.halo_cols, cfg.grid_cols - cfg.halo_cols):
            if not is_jet_seed(cfg, raw, row, col, threshold):
                continue
            rows = slice(row - half, row + half + 1)
            cols = slice(col - half, col + half + 1)
            raw_et = int(et[rows, cols].sum())
            jets.append(Jet(row=row, col=col, phi=row - cfg.halo_rows, eta=col - cfg.halo_cols,
                            raw_et=raw_et, q_window=not bool(valid[rows, cols].all()),
                            ieta_bin=ieta_bin(cfg, col), comp_et=compress_jet_et(raw_et)))
    return jets


# SORT AND CALIBRATION

def sort_jets(cfg, jets):
    ordered = sorted(jets, key=Jet.rank_key)
    return ordered[:cfg.num_out], len(ordered) - min(len(ordered), cfg.num_out)


def jet_lut_addr(jet):
    return jet.ieta_bin << 4 | jet.comp_et >> 1


def jet_factor(word, comp_et):
    return int(word) >> (JET_FACTOR_BITS * (comp_et & 1)) & ((1 << JET_FACTOR_BITS) - 1)


def calibrate_jets(sent, jet_lut, lut_ready, default_factor):
    """Fill the calibration fields of the sent jets from the crossing's bank.

    Without init the factor is default_factor and the LUT flag is set. The
    flags of uncorrectable words and pile-up entries are applied later, where
    the LUT errors are known.
    """
    for jet in sent:
        jet.lut_addr = jet_lut_addr(jet)
        jet.q_lut = not lut_ready
        jet.factor = jet_factor(jet_lut[jet.lut_addr], jet.comp_et) if lut_ready else default_factor
        jet.cal_et = min((jet.raw_et * jet.factor) >> 8, JET_CAL_MAX)
