import pathlib
import sys
import zlib

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

from dtau_model import FULL, MIN, REDUCED, algorithm, frames, jets, secded  # noqa: E402
from dtau_model.block import Crossing  # noqa: E402
from dtau_model.config import *  # noqa: E402,F401,F403


def grid(cfg, towers=()):
    et = np.zeros((cfg.grid_rows, cfg.grid_cols), dtype=np.int64)
    for row, col, value in towers:
        et[row, col] = value
    return et


def all_valid(cfg):
    return np.ones((cfg.grid_rows, cfg.grid_cols), dtype=bool)


def seeds(found):
    return [(jet.row, jet.col) for jet in found]


def process(cfg, et, jet_lut=None, jet_thr=0, lut_ready=True, valid=None):
    valid = all_valid(cfg) if valid is None else valid
    return algorithm.process(cfg, et, valid, 0, 0, np.full(cfg.cal_words, CAL_DEFAULT),
                             np.zeros(cfg.iso_words, dtype=np.int64),
                             np.zeros((8, cfg.pileup_bins), dtype=np.int64), lut_ready,
                             jet_thr=jet_thr, jet_lut=jet_lut)


# SEEDS

def test_plateau_gives_one_seed_at_its_first_tower():
    et = grid(FULL)
    et[5:8, 10:13] = 20
    found = jets.find_jets(FULL, et, et, all_valid(FULL), 0)
    assert seeds(found) == [(5, 10)]
    assert (found[0].phi, found[0].eta, found[0].raw_et) == (1, 6, 180)


def test_equal_towers_outside_each_window():
    et = grid(FULL, [(4, 4, 30), (4, 9, 30)])
    found = jets.find_jets(FULL, et, et, all_valid(FULL), 0)
    assert seeds(found) == [(4, 4), (4, 9)] and [jet.raw_et for jet in found] == [30, 30]

    # a third tower one column closer sits in both windows and ties with the first
    et[4, 8] = 30
    found = jets.find_jets(FULL, et, et, all_valid(FULL), 0)
    assert seeds(found) == [(4, 4)] and found[0].raw_et == 60


def test_halo_tower_beats_core_tower():
    # halo row 3 comes earlier than core row 4, so a tie there suppresses the core tower
    et = grid(FULL, [(4, 10, 50), (3, 12, 60)])
    assert jets.find_jets(FULL, et, et, all_valid(FULL), 0) == []
    et = grid(FULL, [(4, 10, 50), (3, 11, 50)])
    assert jets.find_jets(FULL, et, et, all_valid(FULL), 0) == []

    # halo row 12 comes later, so a tie there keeps the seed
    et = grid(FULL, [(11, 10, 50), (12, 10, 50)])
    found = jets.find_jets(FULL, et, et, all_valid(FULL), 0)
    assert seeds(found) == [(11, 10)] and found[0].raw_et == 100
    et = grid(FULL, [(11, 10, 50), (15, 14, 51)])
    assert jets.find_jets(FULL, et, et, all_valid(FULL), 0) == []


def test_threshold_is_strict_and_nine_bits():
    et = grid(FULL, [(6, 12, 40)])
    assert seeds(jets.find_jets(FULL, et, et, all_valid(FULL), 39)) == [(6, 12)]
    assert jets.find_jets(FULL, et, et, all_valid(FULL), 40) == []
    assert seeds(jets.find_jets(FULL, et, et, all_valid(FULL), 0x200 | 39)) == [(6, 12)]


def test_i_shape_in_reduced_build():
    # An I of ETs 5 (top bar and stem) and 6 (bottom bar) in the 6 x 8 grid:
    #   row 1: cols 2-4 = 5, rows 2-3: col 3 = 5, row 4: cols 2-4 = 6
    # The top bar seeds at its first tower. The bottom bar beats the stem above it and
    # seeds at its first tower too, three rows down.
    towers = [(1, c, 5) for c in (2, 3, 4)] + [(2, 3, 5), (3, 3, 5)]
    towers += [(4, c, 6) for c in (2, 3, 4)]
    et = grid(REDUCED, towers)
    found = jets.find_jets(REDUCED, et, et, all_valid(REDUCED), 0)
    assert seeds(found) == [(1, 2), (4, 2)]
    assert [(jet.phi, jet.eta, jet.raw_et) for jet in found] == [(0, 1, 15), (3, 1, 17)]
    sent, overflow = jets.sort_jets(REDUCED, found)
    assert [(jet.phi, jet.eta) for jet in sent] == [(3, 1), (0, 1)] and overflow == 0


def test_twelve_jets_full_build():
    towers = []
    for index, (row, col) in enumerate((r, c) for r in (4, 9) for c in range(4, 32, 5)):
        towers.append((row, col, 100 + 10 * ((index * 7) % 12)))
    et = grid(FULL, towers)
    result = process(FULL, et)
    assert seeds(result.jets) == [(r, c) for r, c, _ in towers]
    assert len(result.jet_sent) == 12 and result.jet_sort_overflow == 0
    expected = sorted(towers, key=lambda t: (-t[2], t[0], t[1]))
    assert [(j.row, j.col, j.raw_et) for j in result.jet_sent] == expected
    assert [j.cal_et for j in result.jet_sent] == [t[2] for t in expected]

    # one group of five core columns holds at most one seed of a row
    for row in (4, 9):
        groups = [(jet.col - FULL.halo_cols) // (FULL.jet_half + 1)
                  for jet in result.jets if jet.row == row]
        assert groups == list(range(6))


def test_six_jets_overflow_in_reduced_build():
    towers = [(row, col, 4 + 2 * row + col) for row in (1, 3) for col in (1, 3, 5)]
    et = grid(REDUCED, towers)
    result = process(REDUCED, et)
    assert len(result.jets) == 6 and len(result.jet_sent) == 4 and result.jet_sort_overflow == 2
    assert [j.raw_et for j in result.jet_sent] == [15, 13, 11, 11]
    assert [(j.row, j.col) for j in result.jet_sent][2:] == [(1, 5), (3, 1)]


def test_seed_on_raw_sum_on_subtracted():
    raw = grid(FULL, [(6, 10, 40), (6, 12, 41)])
    subtracted = grid(FULL, [(6, 10, 35), (6, 12, 10)])
    found = jets.find_jets(FULL, raw, subtracted, all_valid(FULL), 0)
    assert seeds(found) == [(6, 12)] and found[0].raw_et == 45


def test_invalid_towers_add_nothing_and_flag_the_window():
    et = grid(FULL, [(8, 20, 100), (8, 24, 30), (8, 25, 400)])
    valid = all_valid(FULL)
    valid[:, 25] = False
    found = jets.find_jets(FULL, et, et, valid, 0)
    assert seeds(found) == [(8, 20)]
    assert found[0].raw_et == 130 and not found[0].q_window
    valid[:, 24] = False
    found = jets.find_jets(FULL, et, et, valid, 0)
    assert found[0].raw_et == 100 and found[0].q_window


def test_raw_et_is_exact_in_the_largest_window():
    # the 40 towers ahead of the seed must be lower, so they hold 510
    et = grid(FULL)
    et[4:13, 16:25] = 510
    et[9:13, 16:25] = 511
    et[8, 20:25] = 511
    found = jets.find_jets(FULL, et, et, all_valid(FULL), 0)
    assert seeds(found) == [(8, 20)] and found[0].raw_et == 41 * 511 + 40 * 510


# CALIBRATION

def test_compressed_jet_et_steps():
    assert [jets.compress_jet_et(x) for x in (0, 9, 10, 99, 100, 3999, 4000, 41391)] == [
        0, 0, 1, 8, 9, 30, 31, 31]


def test_default_word_and_code():
    assert JET_DEFAULT == 0x40100
    assert secded.encode(JET_DEFAULT, 20) == 0x1012013
    assert FULL.jet_words == 256 and REDUCED.jet_words == 64


def test_lut_address_and_factor_half():
    # column 20 is |ieta| bin 2, raw ET 140 compresses to 11, so word {2, 5}, odd factor
    et = grid(FULL, [(6, 20, 140)])
    table = np.full(FULL.jet_words, JET_DEFAULT, dtype=np.int64)
    table[2 << 4 | 5] = 128 | 512 << 10
    [jet] = process(FULL, et, jet_lut=table).jet_sent
    assert (jet.ieta_bin, jet.comp_et, jet.lut_addr, jet.factor) == (2, 11, 0x25, 512)
    assert jet.cal_et == 280 and not jet.q_lut

    # raw ET 120 compresses to 10, the even factor of the same word
    [jet] = process(FULL, grid(FULL, [(6, 20, 120)]), jet_lut=table).jet_sent
    assert (jet.lut_addr, jet.factor, jet.cal_et) == (0x25, 128, 60)


def test_calibrated_et_saturates_at_13_bits():
    et = np.zeros((FULL.grid_rows, FULL.grid_cols), dtype=np.int64)
    et[4:13, 10:19] = 200
    table = np.full(FULL.jet_words, 1023 | 1023 << 10, dtype=np.int64)
    [jet] = process(FULL, et, jet_lut=table).jet_sent
    assert (jet.row, jet.col, jet.raw_et, jet.factor) == (4, 10, 5000, 1023)
    assert jet.cal_et == JET_CAL_MAX


def test_lookup_before_init_uses_factor_256():
    table = np.zeros(FULL.jet_words, dtype=np.int64)
    [jet] = process(FULL, grid(FULL, [(6, 20, 130)]), jet_lut=table, lut_ready=False).jet_sent
    assert jet.factor == 256 and jet.cal_et == 130 and jet.q_lut


def test_min_build_finds_the_same_jets():
    et = grid(MIN, [(6, 20, 130), (10, 8, 90)])
    assert seeds(process(MIN, et).jets) == seeds(process(FULL, et).jets) == [(6, 20), (10, 8)]


# FRAMES

def test_jet_frames():
    et = grid(FULL, [(4, 4, 300), (9, 30, 200)])
    valid = all_valid(FULL)
    valid[:, 34] = False
    result = process(FULL, et, valid=valid)
    result.jet_lut_flags = 0b110011
    xing = Crossing(1, 0, 0, 0, 0, 1, True, [], [], [True] * 35 + [False])
    out = frames.jet_frames(FULL, xing, result)
    assert len(out) == 2
    for index, words in enumerate(out):
        header = words[0]
        assert header >> 22 & 3 == 2 and header >> 13 & 1 == index and header >> 18 & 1 == 0
        assert header >> 19 & 1 == 1 and header >> 20 & 1 == 1 and header >> 21 & 1 == 1
        assert header >> 12 & 1 == 1 and header >> 14 & 0xF == 0x7 and header >> 24 == 0
        assert words[1] == 0xFFFFFFFF
        assert words[9] == zlib.crc32(b"".join(w.to_bytes(4, "little") for w in words[:9]))
    assert out[0][2] == 1 << 31 | 300 << 18 | 0 << 13 | 0 << 10
    assert out[0][3] == 1 << 31 | 200 << 18 | 26 << 13 | 5 << 10 | 1 << 8
    assert out[0][4:8] == [0] * 4 and out[1][2:8] == [0] * 6
    assert out[0][8] == 2
    assert out[1][8] == 0b110011 | 1 << 6 | 1 << 7


def test_jet_frames_split_and_overflow_in_reduced_build():
    towers = [(row, col, 4 + 2 * row + col) for row in (1, 3) for col in (1, 3, 5)]
    result = process(REDUCED, grid(REDUCED, towers))
    xing = Crossing(1, 0, 0, 5, 0, 0, True, [], [], [True] * 4)
    out = frames.jet_frames(REDUCED, xing, result)
    words = [out[0][2], out[0][3], out[1][2], out[1][3]]
    assert [w >> 18 & 0x1FFF for w in words] == [15, 13, 11, 11]
    assert out[0][4:8] == [0] * 4 and out[1][4:8] == [0] * 4
    assert all(words[0] >> 18 & 1 for words in out)
    assert out[0][8] == 6 | 2 << 14


if __name__ == "__main__":
    from dtau_model import selftest  # noqa: E402

    sys.exit(selftest.run(globals()))
