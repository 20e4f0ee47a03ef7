import importlib.util
import pathlib
import sys
import zlib

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

from dtau_model.ring import generate  # noqa: E402
from dtau_model import FULL, MIN, REDUCED, Scenario, algorithm, frames, generators, secded  # noqa: E402
from dtau_model.algorithm import Candidate  # noqa: E402
from dtau_model.config import *  # noqa: E402,F401,F403

CASES = HERE.parent / "tests" / "cases"


def bitwise_crc32(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0xEDB88320 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def grid(cfg, towers=()):
    et = np.zeros((cfg.grid_rows, cfg.grid_cols), dtype=np.int64)
    for row, col, value in towers:
        et[row, col] = value
    return et


def run(cfg, et, seed_thr=0, cal=None, lut_ready=True):
    cal = np.full(cfg.cal_words, 256) if cal is None else cal
    iso = np.zeros(cfg.iso_words, dtype=np.int64)
    pileup = np.zeros((8, cfg.pileup_bins), dtype=np.int64)
    valid = np.ones(et.shape, dtype=bool)
    return algorithm.process(cfg, et, valid, seed_thr, 0, cal, iso, pileup, lut_ready)


# SECDED

def test_secded_widths_and_default():
    assert [secded.code_bits(bits) for bits in (8, 10, 18)] == [13, 15, 24]
    assert secded.encode(256, 10) == 0x2112
    assert secded.encode(0, 18) == 0 and secded.encode(0, 8) == 0


def test_secded_check_bits_cover_their_positions():
    for bits in (8, 10, 18):
        width = secded.code_bits(bits)
        for index, position in enumerate(secded.data_positions(bits)):
            code = secded.encode(1 << index, bits)
            checks = [k for k in range(5) if code >> (1 << k) & 1]
            assert sum(1 << k for k in checks) == position
            assert code >> position & 1 and bin(code).count("1") % 2 == 0
            assert position < width


def test_secded_every_single_and_double_error():
    rng = np.random.default_rng(3)
    for bits in (8, 10, 18):
        width = secded.code_bits(bits)
        for data in [0, (1 << bits) - 1] + [int(v) for v in rng.integers(0, 1 << bits, 6)]:
            code = secded.encode(data, bits)
            assert secded.decode(code, bits) == (data, secded.OK)
            for i in range(width):
                assert secded.decode(code ^ 1 << i, bits) == (data, secded.CORRECTED)
                for j in range(i + 1, width):
                    assert secded.decode(code ^ 1 << i ^ 1 << j, bits)[1] == secded.UNCORRECTABLE


def test_secded_syndrome_beyond_the_word():
    # 13-bit word: odd parity with syndrome 13, 14 or 15 names no bit
    assert secded.decode(1 | 1 << 5 | 1 << 8, 8)[1] == secded.UNCORRECTABLE
    assert secded.decode(1 << 3 | 1 << 4 | 1 << 8, 8)[1] == secded.UNCORRECTABLE


# CRC

def test_crc_known_vectors():
    assert bitwise_crc32(b"123456789") == 0xCBF43926
    assert zlib.crc32(b"123456789") == 0xCBF43926
    assert frames.crc32_words([]) == 0
    assert frames.crc32_words([0x34333231, 0x38373635]) == bitwise_crc32(b"12345678")


def test_frame_crc_is_little_endian():
    words = frames.input_frame(frames.header_word(0, 7), list(range(1, 17)))
    data = b"".join(w.to_bytes(4, "little") for w in words[:9])
    assert words[9] == bitwise_crc32(data)
    assert words[0] == 7 << 13 | 1 << 12
    assert words[1] == 1 | 2 << 16


def test_tower_mapping():
    assert frames.tower_position(FULL, 5, 9) == (9, 5)
    assert frames.tower_position(REDUCED, 1, 0) == (0, 2)
    assert frames.tower_position(REDUCED, 1, 11) == (5, 3)
    assert [frames.ieta(FULL, c) for c in (0, 17, 18, 35)] == [-18, -1, 1, 18]
    assert frames.ieta_bin(FULL, 4) == 13


# ALGORITHM

def test_compressed_et_edges():
    assert algorithm.compress_et(7) == 0
    assert algorithm.compress_et(8) == 1
    assert algorithm.compress_et(519) == 14
    assert algorithm.compress_et(520) == 15
    assert algorithm.compress_et(4095) == 15


def test_plateau_two_by_two_gives_one_maximum():
    for rows, cols in (((3, 4), (10, 11)), ((6, 7), (3, 4)), ((11, 12), (31, 32))):
        et = grid(FULL, [(r, c, 50) for r in rows for c in cols])
        maxima = algorithm.find_maxima(FULL, et)
        assert [(m.row, m.col) for m in maxima] == [(rows[0], cols[0])]


def test_u_shape_gives_two_maxima():
    et = grid(FULL, [(7, c, 40) for c in (10, 11, 12)] + [(6, 10, 40), (6, 12, 40)])
    assert [(m.row, m.col) for m in algorithm.find_maxima(FULL, et)] == [(6, 10), (6, 12)]


def test_no_adjacent_maxima_in_random_grids():
    rng = np.random.default_rng(5)
    for _ in range(50):
        et = rng.integers(0, 4, size=(16, 36))
        maxima = algorithm.find_maxima(FULL, et)
        spots = {(m.row, m.col) for m in maxima}
        for row, col in spots:
            for dr in (-1, 0, 1):
                for dc in (-1, 0, 1):
                    if (dr or dc):
                        assert (row + dr, col + dc) not in spots


def one_at_a_time(cfg, maxima):
    survivors = []
    outcome = {}
    for maximum in sorted(maxima, key=algorithm.Maximum.rank_key):
        owner = next((h for h in survivors if algorithm.in_merge_window(cfg, maximum, h)), None)
        outcome[(maximum.row, maximum.col)] = None if owner is None else (owner.row, owner.col)
        if owner is None:
            survivors.append(maximum)
    return outcome


def bounded(maxima):
    return {(m.row, m.col): None if m.survives else (m.owner.row, m.owner.col) for m in maxima}


def longest_chain(cfg, maxima):
    ordered = sorted(maxima, key=algorithm.Maximum.rank_key)
    depth = []
    for index, maximum in enumerate(ordered):
        depth.append(1 + max((depth[higher] for higher in range(index)
                              if algorithm.in_merge_window(cfg, maximum, ordered[higher])), default=0))
    return max(depth, default=0)


def zigzag(length, top=200, step=10, col=10):
    return [(4 + 2 * (index % 2), col + index, top - step * index) for index in range(length)]


def test_merge_chain_keeps_last_seed():
    et = grid(FULL, [(4, 10, 200), (6, 10, 180), (8, 10, 160), (5, 10, 20)])
    result = run(FULL, et)
    by_row = {m.row: m for m in result.maxima}
    assert by_row[6].owner is by_row[4]
    assert by_row[8].survives and by_row[4].survives
    assert [by_row[row].decided_pass for row in (4, 6, 8)] == [1, 2, 3]
    sent = [(c.row, c.raw_et, c.merged, c.shape) for c in result.sent]
    assert sent == [(4, 200 + 20 + 180, True, 2), (8, 160, False, 0)]
    assert result.unmerged == 0
    assert bounded(result.maxima) == one_at_a_time(FULL, result.maxima)


def test_chain_of_six_matches_one_at_a_time():
    result = run(FULL, grid(FULL, zigzag(6)))
    assert longest_chain(FULL, result.maxima) == 6
    assert [m.decided_pass for m in result.maxima] == [1, 2, 3, 4, 5, 6]
    assert bounded(result.maxima) == one_at_a_time(FULL, result.maxima)
    assert [c.raw_et for c in result.sent] == [200 + 190, 180 + 170, 160 + 150]


def test_long_chain_keeps_extra_seed():
    # 200 down to 130 alternating between rows 4 and 6; one at a time would veto the 130
    result = run(FULL, grid(FULL, zigzag(8)))
    assert longest_chain(FULL, result.maxima) == 8
    reference = one_at_a_time(FULL, result.maxima)
    assert reference[(6, 17)] == (4, 16)
    outcome = bounded(result.maxima)
    assert outcome[(6, 17)] is None
    assert {k: v for k, v in outcome.items() if k != (6, 17)} == {
        k: v for k, v in reference.items() if k != (6, 17)}
    sent = [(c.row, c.col, c.raw_et, c.merged) for c in result.sent]
    assert sent == [(4, 10, 390, True), (4, 12, 350, True), (4, 14, 310, True),
                    (4, 16, 140, False), (6, 17, 130, False)]
    assert result.seeds == 5 and result.unmerged == 0
    assert sum(c.raw_et for c in result.sent) == sum(et for _, _, et in zigzag(8))


def test_undecided_after_six_survive():
    result = run(FULL, grid(FULL, zigzag(9)))
    passes = {(m.row, m.col): m.decided_pass for m in result.maxima}
    assert [passes[(row, col)] for row, col, _ in zigzag(9)] == [1, 2, 3, 4, 5, 6, None, None, None]
    assert all(m.survives for m in result.maxima if m.decided_pass is None)
    assert result.seeds == 6

    # The 100 is vetoed in pass 2 by the 135 but owned by the 140, which ranks higher and only
    # becomes a survivor after the last pass.
    towers = zigzag(7) + [(8, 17, 135), (6, 17, 100)]
    result = run(FULL, grid(FULL, towers))
    by_spot = {(m.row, m.col): m for m in result.maxima}
    assert by_spot[(6, 17)].decided_pass == 2 and by_spot[(4, 16)].decided_pass is None
    assert by_spot[(6, 17)].owner is by_spot[(4, 16)]
    assert bounded(result.maxima) == one_at_a_time(FULL, result.maxima)
    sent = {(c.row, c.col): (c.raw_et, c.merged) for c in result.sent}
    assert sent[(4, 16)] == (240, True) and sent[(8, 17)] == (135, False)


def test_bounded_passes_against_one_at_a_time():
    rng = np.random.default_rng(3)
    long_chains = differing = 0
    for _ in range(200):
        et = grid(FULL)
        for row in range(1, 15, 2):
            for col in range(1 + int(rng.integers(0, 2)), 35, 2):
                if rng.random() < 0.9:
                    et[min(row + int(rng.integers(0, 2)), 14), col] = max(1, 500 - 12 * col
                                                                        + int(rng.integers(0, 20)))
        result = run(FULL, et)
        reference = one_at_a_time(FULL, result.maxima)
        outcome = bounded(result.maxima)
        if longest_chain(FULL, result.maxima) <= 6:
            assert outcome == reference
            continue
        long_chains += 1
        differing += outcome != reference
        assert all(outcome[spot] is None for spot, owner in reference.items() if owner is None)
        for maximum in result.maxima:
            if not maximum.survives:
                assert maximum.owner.survives
                assert algorithm.in_merge_window(FULL, maximum, maximum.owner)
    assert long_chains > 0 and differing > 0


def test_merge_owner_is_highest_survivor():
    # 100 sits in the windows of both 150 and 120, and 150 ranks higher
    et = grid(FULL, [(6, 10, 150), (8, 11, 100), (10, 12, 120)])
    result = run(FULL, et)
    by_row = {m.row: m for m in result.maxima}
    assert by_row[8].owner is by_row[6]
    assert by_row[10].survives
    assert [c.raw_et for c in result.sent] == [250, 120]


def test_halo_owner_counts_unmerged():
    et = grid(FULL, [(2, 15, 250), (4, 16, 100)])
    result = run(FULL, et)
    assert result.seeds == 0 and result.unmerged == 1
    result = run(FULL, et, seed_thr=100)
    assert result.unmerged == 0


def test_merging_is_a_partition():
    rng = np.random.default_rng(9)
    for _ in range(30):
        et = rng.integers(0, 300, size=(16, 36)) * (rng.random((16, 36)) < 0.5)
        result = run(FULL, et)
        owners = {}
        for m in result.maxima:
            if m.owner is not None:
                assert m.owner.survives
                owners.setdefault(id(m), []).append(m.owner)
        assert all(len(o) == 1 for o in owners.values())
        assert result.seeds == len(result.sent) + result.presort_overflow + result.sort_overflow


def test_neighbor_tie_order():
    et = grid(FULL, [(6, 10, 90), (5, 10, 30), (7, 10, 30), (6, 9, 30), (6, 11, 30)])
    cand = run(FULL, et).sent[0]
    assert cand.neighbor == (5, 10) and cand.shape == 0
    et = grid(FULL, [(6, 10, 90), (6, 9, 31), (6, 11, 31)])
    cand = run(FULL, et).sent[0]
    assert cand.neighbor == (6, 9) and cand.shape == 1


def test_isolation_saturates():
    et = np.full((16, 36), 510)
    et[8, 15] = 511
    cand = run(FULL, et).sent[0]
    assert cand.iso == 8191 and cand.raw_et == 1021
    et = np.full((16, 36), 180)
    et[8, 15] = 271
    assert run(FULL, et).sent[0].iso == 8191 - 271 - 180


def test_sort_order_has_no_ties():
    cands = [Candidate(0, 0, phi, eta, 0, (0, 0), 0, False, 0, 0, False, False, cal_et=et)
             for phi, eta, et in ((3, 5, 100), (1, 9, 100), (1, 2, 100), (0, 0, 90), (7, 1, 120))]
    order = sorted(cands, key=lambda c: (-c.cal_et, c.phi, c.eta))
    assert [(c.cal_et, c.phi, c.eta) for c in order] == [
        (120, 7, 1), (100, 1, 2), (100, 1, 9), (100, 3, 5), (90, 0, 0)]


def test_row_presort_and_sort_overflow():
    towers = [(6, col, 100 + col) for col in (5, 8, 11, 14, 17, 20)]
    result = run(FULL, grid(FULL, towers))
    assert result.presort_overflow == 2 and sorted(c.col for c in result.kept) == [11, 14, 17, 20]
    towers = [(row, col + 2 * (row % 2), 50 + row + col)
              for row in (4, 5, 8, 9) for col in (5, 10, 15, 20)]
    result = run(FULL, grid(FULL, towers))
    assert result.seeds == 16 and result.sort_overflow == 4 and len(result.sent) == 12


def test_calibration_factor_zero_is_a_valid_candidate():
    cal = np.full(FULL.cal_words, 256)
    cal[:] = 0
    cand = run(FULL, grid(FULL, [(6, 10, 100)]), cal=cal).sent[0]
    assert cand.cal_et == 0
    assert frames.candidate_word(cand) >> 31 == 1


def test_lut_not_ready_clears_isolation_bits():
    cand = run(FULL, grid(FULL, [(6, 10, 100)]), lut_ready=False).sent[0]
    assert cand.iso == 0 and cand.q_lut and not cand.tight and not cand.loose
    cand = run(FULL, grid(FULL, [(6, 10, 100)])).sent[0]
    assert cand.tight and cand.loose and not cand.q_lut


def test_reduced_build_window():
    et = grid(REDUCED, [(2, 3, 9), (2, 4, 4), (1, 3, 2), (0, 0, 15)])
    cand = run(REDUCED, et).sent[0]
    assert (cand.phi, cand.eta, cand.raw_et, cand.iso) == (1, 2, 13, 2)


# PILE-UP SUBTRACTION

def test_pileup_floors_every_tower_including_halo():
    et = grid(FULL, [(0, 0, 5), (15, 35, 30), (8, 15, 100), (8, 16, 3)])
    pileup = np.zeros((8, 18), dtype=np.int64)
    pileup[0, :] = 10
    iso = np.zeros(FULL.iso_words, dtype=np.int64)
    valid = np.ones(et.shape, dtype=bool)
    result = algorithm.process(FULL, et, valid, 0, 0, np.full(1024, 256), iso, pileup, True)
    assert result.grid[0, 0] == 0 and result.grid[15, 35] == 20
    assert result.grid[8, 15] == 90 and result.grid[8, 16] == 0
    assert [c.raw_et for c in result.sent] == [90]


def test_pileup_bin_and_ieta_bin():
    pileup = np.zeros((8, 18), dtype=np.int64)
    pileup[2, :] = np.arange(18)
    pileup[3, :] = 200
    et = np.full((16, 36), 50)
    valid = np.ones(et.shape, dtype=bool)
    iso = np.zeros(FULL.iso_words, dtype=np.int64)
    # every core tower above a threshold of 40 gives nTT 224, bin 7 (all zero)
    result = algorithm.process(FULL, et, valid, 0, 40, np.full(1024, 256), iso, pileup, True)
    assert result.ntt_comp == 7 and (result.grid == 50).all()
    # 70 core towers above the threshold give bin 2, subtracted by |ieta| bin
    et = np.full((16, 36), 20)
    et[4:7, 4:28] = 50
    result = algorithm.process(FULL, et, valid, 0, 40, np.full(1024, 256), iso, pileup, True)
    assert result.ntt == 72 and result.ntt_comp == 2
    for col in range(36):
        assert result.grid[0, col] == 20 - frames.ieta_bin(FULL, col)


def test_pileup_ntt_before_subtraction_and_after_gating():
    pileup = np.full((8, 18), 200, dtype=np.int64)
    et = np.full((16, 36), 100)
    valid = np.ones(et.shape, dtype=bool)
    valid[:, 10] = False
    iso = np.zeros(FULL.iso_words, dtype=np.int64)
    result = algorithm.process(FULL, et, valid, 0, 50, np.full(1024, 256), iso, pileup, True)
    assert result.ntt == 224 - 8 and result.ntt_comp == 6
    assert (result.grid == 0).all() and result.seeds == 0


def test_pileup_zero_before_init_and_absent_in_min():
    pileup = np.full((8, 18), 30, dtype=np.int64)
    et = grid(FULL, [(8, 15, 100)])
    valid = np.ones(et.shape, dtype=bool)
    iso = np.zeros(FULL.iso_words, dtype=np.int64)
    cal = np.full(1024, 256)
    assert algorithm.process(FULL, et, valid, 0, 0, cal, iso, pileup, False).grid[8, 15] == 100
    assert algorithm.process(MIN, et, valid, 0, 0, cal, iso, pileup, True).grid[8, 15] == 100
    assert algorithm.process(FULL, et, valid, 0, 0, cal, iso, pileup, True).grid[8, 15] == 70


# E/GAMMA

def eg_run(cfg, et, valid=None, hoe=None, fine_grain=None, eg_thr=0, shape_lut=None,
           hoe_lut=None, seed_thr=0, lut_ready=True):
    valid = np.ones(et.shape, dtype=bool) if valid is None else valid
    return algorithm.process(cfg, et, valid, seed_thr, 0, np.full(cfg.cal_words, 256),
                             np.zeros(cfg.iso_words, dtype=np.int64),
                             np.zeros((8, cfg.pileup_bins), dtype=np.int64), lut_ready,
                             hoe=hoe, fine_grain=fine_grain, eg_thr=eg_thr,
                             shape_lut=shape_lut, hoe_lut=hoe_lut)


def test_secded_e_gamma_widths():
    assert [secded.code_bits(bits) for bits in (32, 16)] == [39, 22]
    assert secded.encode(0, 32) == 0 and secded.encode(0, 16) == 0
    rng = np.random.default_rng(5)
    for bits in (32, 16):
        width = secded.code_bits(bits)
        for data in [(1 << bits) - 1] + [int(v) for v in rng.integers(0, 1 << bits, 3)]:
            code = secded.encode(data, bits)
            assert code < 1 << width and secded.decode(code, bits) == (data, secded.OK)
            for i in range(width):
                assert secded.decode(code ^ 1 << i, bits) == (data, secded.CORRECTED)
                for j in range(i + 1, width):
                    assert secded.decode(code ^ 1 << i ^ 1 << j, bits)[1] == secded.UNCORRECTABLE


def test_eg_lut_sizes():
    assert (FULL.eg_shape_words, FULL.eg_hoe_words) == (2048, 256)
    assert (MIN.eg_shape_words, MIN.eg_hoe_words) == (2048, 256)
    assert (REDUCED.eg_shape_words, REDUCED.eg_hoe_words) == (512, 64)
    assert caps_value(MIN) >> 2 & 1 and caps_value(REDUCED) >> 2 & 1


def test_eg_vetoed_maximum_is_merged():
    # finding G: the 90 two rows below is owned by the 120 and must reach the e/gamma word
    et = grid(FULL, [(6, 10, 120), (8, 10, 90), (7, 10, 5)])
    result = eg_run(FULL, et)
    assert result.seeds == 1 and len(result.eg_sent) == 1
    cand = result.eg_sent[0]
    assert (cand.et, cand.shape, cand.merged) == (215, 1 << 6, True)
    assert result.sent[0].raw_et == 215
    word = frames.eg_candidate_word(cand)
    assert word >> 19 & 0xFFF == 215 and word >> 7 & 1
    cand = eg_run(FULL, et, eg_thr=5).eg_sent[0]
    assert (cand.et, cand.shape, cand.merged) == (210, 0, True)


def test_eg_every_neighbour_pattern():
    offsets = algorithm.EG_NEIGHBOURS
    for pattern in range(256):
        towers = [(8, 15, 100)]
        for index, (dr, dc) in enumerate(offsets):
            towers.append((8 + dr, 15 + dc, 21 + index if pattern >> index & 1 else 20))
        cand = eg_run(FULL, grid(FULL, towers), eg_thr=20).eg_sent[0]
        expected = 100 + sum(21 + i for i in range(8) if pattern >> i & 1)
        assert (cand.shape, cand.et) == (pattern, expected), pattern


def test_eg_threshold_is_strict():
    et = grid(FULL, [(8, 15, 100), (8, 16, 40)])
    assert eg_run(FULL, et, eg_thr=39).eg_sent[0].shape == 1 << 4
    assert eg_run(FULL, et, eg_thr=40).eg_sent[0].shape == 0
    assert eg_run(FULL, et, eg_thr=0).eg_sent[0].et == 140
    # an ET-0 neighbour is never included
    assert eg_run(FULL, grid(FULL, [(8, 15, 100)]), eg_thr=0).eg_sent[0].shape == 0


def test_eg_saturation():
    et = grid(FULL, [(8, 15, 511)])
    for index, (dr, dc) in enumerate(algorithm.EG_NEIGHBOURS):
        et[8 + dr, 15 + dc] = 510 if index < 4 else 511
    cand = eg_run(FULL, et).eg_sent[0]
    assert cand.shape == 0xFF and cand.et == 4095
    et[8, 15 + 1] = 0
    et[8 - 1, 15 - 1] = 0
    assert eg_run(FULL, et).eg_sent[0].et == 511 + 3 * 510 + 3 * 511


def test_eg_seed_fields_and_invalid_cluster():
    et = grid(FULL, [(4, 4, 100), (3, 3, 30), (4, 5, 30)])
    hoe = grid(FULL, [(4, 4, 6), (3, 3, 7)])
    fine = grid(FULL, [(4, 4, 1)])
    valid = np.ones(et.shape, dtype=bool)
    cand = eg_run(FULL, et, valid=valid, hoe=hoe, fine_grain=fine).eg_sent[0]
    # core corner seed takes its halo neighbour (3, 3)
    assert (cand.phi, cand.eta, cand.hoe, cand.fine_grain) == (0, 0, 6, True)
    assert cand.shape == 1 << 0 | 1 << 4 and cand.et == 160 and not cand.q_cluster
    valid[:, 3] = False
    cand = eg_run(FULL, et, valid=valid, hoe=hoe, fine_grain=fine).eg_sent[0]
    assert cand.shape == 1 << 4 and cand.et == 130 and cand.q_cluster
    valid[:, 3] = True
    valid[:, 6] = False
    assert not eg_run(FULL, et, valid=valid).eg_sent[0].q_cluster


def test_eg_lookup_addresses_and_bits():
    shape = 0b10110101
    towers = [(8, 15, 60)]
    for index, (dr, dc) in enumerate(algorithm.EG_NEIGHBOURS):
        if shape >> index & 1:
            towers.append((8 + dr, 15 + dc, 8))
    et = grid(FULL, towers)
    hoe = grid(FULL, [(8, 15, 5)])
    fine = grid(FULL, [(8, 15, 1)])
    # |ieta| of column 15 is 3, bin 2; ET 60 + 5 x 8 = 100 compresses to 10
    shape_lut = np.zeros(2048, dtype=np.int64)
    hoe_lut = np.zeros(256, dtype=np.int64)
    shape_lut[2 << 7 | 10 << 3 | 0b101] = 1 << 0b10101
    hoe_lut[2 << 4 | 10] = 1 << 11
    cand = eg_run(FULL, et, hoe=hoe, fine_grain=fine, shape_lut=shape_lut,
                  hoe_lut=hoe_lut).eg_sent[0]
    assert cand.et == 100 and (cand.shape_addr, cand.shape_bit) == (341, 21)
    assert (cand.hoe_addr, cand.hoe_bit) == (42, 11)
    assert cand.shape_pass and cand.hoe_pass and not cand.q_lut
    cand = eg_run(FULL, et, hoe=hoe, fine_grain=fine, shape_lut=0xFFFFFFFF ^ shape_lut,
                  hoe_lut=0xFFFF ^ hoe_lut).eg_sent[0]
    assert not cand.shape_pass and not cand.hoe_pass
    cand = eg_run(FULL, et, hoe=hoe, fine_grain=fine, shape_lut=shape_lut, hoe_lut=hoe_lut,
                  lut_ready=False).eg_sent[0]
    assert not cand.shape_pass and not cand.hoe_pass and cand.q_lut


def test_eg_sort_and_conservation_on_random_grids():
    rng = np.random.default_rng(11)
    for cfg in (FULL, REDUCED):
        for trial in range(60):
            et = generators.dense(cfg, rng) & cfg.et_mask
            if trial % 2:
                et[:, ::3] = 0  # sparser columns give merge chains
            valid = rng.random(et.shape) > 0.05
            thr = int(rng.integers(0, 30 if cfg is FULL else 8))
            result = eg_run(cfg, et, valid=valid, eg_thr=thr,
                            seed_thr=int(rng.integers(0, 5)))
            grid_et = result.grid
            assert result.seeds == len(result.eg_sent) + result.presort_overflow \
                + result.eg_sort_overflow
            assert result.eg_sort_overflow == result.sort_overflow
            assert len(result.eg_kept) == len(result.kept)
            keys = [(-c.et, c.phi, c.eta) for c in result.eg_sent]
            assert keys == sorted(keys) and len(set(keys)) == len(keys)
            if result.eg_sent and result.eg_sort_overflow:
                floor = min(c.et for c in result.eg_sent)
                assert all(c.et <= floor for c in result.eg_kept if c not in result.eg_sent)
            for cand in result.eg_kept:
                r, c = cand.row, cand.col
                seed = next(m for m in result.maxima if (m.row, m.col) == (r, c))
                owned = [m for m in result.maxima if m.owner is seed]
                total = grid_et[r, c] + sum(m.et for m in owned)
                shape = 0
                for index, (dr, dc) in enumerate(algorithm.EG_NEIGHBOURS):
                    if grid_et[r + dr, c + dc] > thr:
                        total += grid_et[r + dr, c + dc]
                        shape |= 1 << index
                    assert (r + dr, c + dc) not in {(m.row, m.col) for m in owned}
                assert (cand.et, cand.shape) == (min(total, 4095), shape)
                assert cand.merged == bool(owned)
                assert cand.q_cluster == (not valid[r - 1:r + 2, c - 1:c + 2].all())


def test_eg_frames():
    from dtau_model.block import Crossing
    et = grid(FULL, [(6, 10, 120), (8, 10, 90), (7, 10, 5), (10, 20, 300)])
    hoe = grid(FULL, [(10, 20, 3)])
    fine = grid(FULL, [(10, 20, 1)])
    result = eg_run(FULL, et, hoe=hoe, fine_grain=fine)
    result.eg_lut_flags = 0b100101
    xing = Crossing(1, 0, 0, 0, 0, 1, True, [], [], [True] * 35 + [False])
    out = frames.output_frames(FULL, xing, result)
    assert len(out) == 4
    for link in range(4):
        header = out[link][0]
        assert header >> 22 == int(link >= 2) and header >> 13 & 1 == link % 2
        assert header >> 19 & 1 == 1 and header >> 21 & 1 == 1 and header >> 12 & 1 == 1
        assert out[link][9] == zlib.crc32(b"".join(w.to_bytes(4, "little") for w in out[link][:9]))
    assert out[2][1] == out[0][1] == 0xFFFFFFFF and out[2][0] & 0xF << 14 == 0x7 << 14
    first, second = out[2][2], out[2][3]
    assert first == (1 << 31 | 300 << 19 | 16 << 14 | 6 << 11 | 1 << 5)
    assert second == (1 << 31 | 215 << 19 | 6 << 14 | 2 << 11 | 1 << 7)
    assert out[2][4:8] == [0] * 4 and out[3][2:8] == [0] * 6
    assert out[2][8] == 2 and out[3][8] == 0b100101 | 1 << 6 | 1 << 7


def test_eg_reduced_frames_split():
    towers = [(row, 1 + 2 * k, 3 + row + 2 * k) for row in (1, 4) for k in range(3)]
    result = eg_run(REDUCED, grid(REDUCED, towers))
    assert len(result.eg_sent) == 4 and result.presort_overflow == 2
    from dtau_model.block import Crossing
    xing = Crossing(1, 0, 0, 5, 0, 0, True, [], [], [True] * 4)
    out = frames.output_frames(REDUCED, xing, result)
    words = [out[2][2], out[2][3], out[3][2], out[3][3]]
    assert [w >> 19 & 0xFFF for w in words] == [c.et for c in result.eg_sent]
    assert out[2][4:8] == [0] * 4 and out[3][4:8] == [0] * 4


def test_capture_lut_code_split():
    from dtau_model.lut_errors import capture_field
    assert capture_field(0, 3, 29) == 3 << 29
    assert capture_field(0, 4, 29) == 1 << 25
    assert capture_field(0, 2, 29) == 2 << 29


def small_scenario(build="full", seed=1):
    sc = Scenario(build, seed)
    sc.wait_lut_init()
    sc.configure(orbit_len=16)
    return sc


def test_pileup_bank_follows_tag_and_window_rules():
    sc = small_scenario()
    table = {32 * b + i: 10 + b for b in range(8) for i in range(18)}
    sc.load_lut("pu", table)
    refused = [sc.write(WIN_PU_SHADOW + 4 * 18, 1), sc.write(WIN_PU_ACTIVE, 1),
               sc.write(WIN_PU_SHADOW + 4 * 8 * 32, 1)]
    sc.lock()
    sc.commit(1)
    pending = sc.write(WIN_PU_SHADOW, 3)
    for number in range(10, 24):
        sc.deposit(number, 8, 15, 100)
    sc.run_to(16 + 8)
    active = sc.read(WIN_PU_ACTIVE + 4 * (32 * 7 + 17))
    shadow = sc.read(WIN_PU_SHADOW + 4 * (32 * 7 + 17))
    sc.end_after(23)
    model = sc.finish()
    assert [op.resp for op in refused] == [SLVERR] * 3 and pending.resp == SLVERR
    assert (active.seen, shadow.seen) == (17, 0)
    for number in range(10, 24):
        xing = model.crossing(number)
        assert xing.bank == int(number >= 16)
        assert xing.result.sent[0].raw_et == (100 if number < 16 else 90)

    sc = small_scenario("min")
    ops = [sc.write(WIN_PU_SHADOW, 1), sc.read(WIN_PU_SHADOW), sc.read(WIN_PU_ACTIVE)]
    sc.end()
    sc.finish()
    assert [op.resp for op in ops] == [SLVERR] * 3


def test_eg_registers_windows_and_commit():
    sc = small_scenario()
    sc.write(REG_EG_THR, 40)
    sc.load_lut("shape", {312: 1, 341: 0xFFFFFFFF})
    sc.load_lut("hoe", {39: 1 << 11, 42: 0xFFFFFFFF})
    refused = [sc.write(WIN_EG_SHAPE_ACTIVE, 1), sc.write(WIN_EG_HOE_ACTIVE, 1),
               sc.read(WIN_EG_HOE_SHADOW + 4 * 256), sc.read(WIN_EG_HOE_ACTIVE + 4 * 256)]
    hoe_read = sc.read(WIN_EG_HOE_SHADOW + 4 * 42)
    sc.lock()
    sc.commit(1)
    pending = [sc.write(REG_EG_THR, 3), sc.write(WIN_EG_SHAPE_SHADOW, 3),
               sc.write(WIN_EG_HOE_SHADOW, 3)]
    for number in range(10, 24):
        sc.deposit(number, 8, 15, 60 | 5 << 9 | 1 << 12)
        sc.deposit(number, 8, 16, 40)
    sc.run_to(16 + 8)
    active = [sc.read(WIN_EG_SHAPE_ACTIVE + 4 * 341), sc.read(REG_EG_THR)]
    sc.end_after(23)
    model = sc.finish()
    assert [op.resp for op in refused] == [SLVERR] * 4
    assert [op.resp for op in pending] == [SLVERR] * 3 and hoe_read.seen == 0xFFFF
    assert [op.seen for op in active] == [0xFFFFFFFF, 0]
    for number in range(10, 24):
        cand = model.crossing(number).result.eg_sent[0]
        if number < 16:
            assert (cand.et, cand.shape, cand.shape_pass, cand.hoe_pass) == (100, 1 << 4, False, False)
        else:
            # EG_THR 40 excludes the 40; ET 60 compresses to 7
            assert (cand.et, cand.shape, cand.hoe, cand.fine_grain) == (60, 0, 5, True)
            assert (cand.shape_addr, cand.hoe_addr) == (312, 39)
            assert cand.shape_pass and cand.hoe_pass


# SCRUB SCHEDULE AND WINDOW ACCESSES

def scrub_found(accesses, upset_entries, stop=20):
    """Cycles in which the scrubber of pile-up bank 1 finds single-bit upsets made in
    cycle 5 at the given entries of replica 0, with no lookup and pairs from cycle 8."""
    from types import SimpleNamespace
    from dtau_model import scrub
    upsets = [SimpleNamespace(lut=scrub.PILEUP, bank=1, cycle=5, replica=0, addr=entry,
                              single=True) for entry in upset_entries]
    schedule = scrub.Schedule(FULL, 0, [], upsets, accesses, stop)
    worlds = schedule.results[(scrub.PILEUP, 1)].worlds
    assert len(worlds) == 1
    return [f.cycle for f in worlds[0].found], worlds[0].issued


def test_window_access_waits_out_a_pair_without_write_back():
    from dtau_model import scrub
    write = (scrub.PILEUP, 1, 32 * 7 + 5, True)
    # no access: entry 1 is read by the pair at 10
    assert scrub_found([], [1]) == ([10], ())
    # arriving at 9, the second cycle of the clean pair at 8, the write is issued at 10
    # and the pair of entry 1 moves to 11
    assert scrub_found([(9, 9) + write], [1]) == ([11], (0,))
    # arriving at 10 it is issued at once, with the same result
    assert scrub_found([(10, 10) + write], [1]) == ([11], (0,))


def test_window_access_queued_behind_a_write():
    from dtau_model import scrub
    first = (9, 9, scrub.PILEUP, 1, 32 * 7 + 5, True)
    # BVALID of the first write rises at 12, so the second arrives at 13 however early its
    # handshake, is issued there, and the pair of entry 2 moves to 14
    second = (11, 11, scrub.PILEUP, 1, 32 * 7 + 6, True)
    assert scrub_found([first, second], [1, 2]) == ([11, 14], (0, 1))
    # behind a read RVALID rises at 13, so the second arrives at 14, the second cycle of
    # the pair of entry 2, and is issued at 15, where it delays the pair of entry 3
    read = (9, 9, scrub.PILEUP, 1, 32 * 7 + 5, False)
    assert scrub_found([read, second], [1, 2, 3]) == ([11, 13, 16], (0, 1))


def test_window_response_follows_the_issue():
    sc = small_scenario()
    sc.sync()
    write = sc.write(WIN_PU_SHADOW + 4 * 3, 7)
    read = sc.read(WIN_PU_SHADOW + 4 * 3)
    register = sc.read(REG_ID)
    sc.end(200)
    sc.finish()
    # issued at the arrival at the earliest, BVALID two cycles and RVALID three cycles on
    handshake = write.handshake[0]
    assert write.handshake == (handshake, handshake)
    assert write.end[0] == handshake + 4
    assert read.handshake[0] == handshake + 6 and read.end[0] == handshake + 11
    assert register.handshake[0] == handshake + 13


# RELOCK

def test_relock_acts_one_edge_after_its_handshake():
    sc = small_scenario()
    sc.sync()
    t0 = sc.lock()
    sc.at(t0 + 1)
    relock = sc.relock()
    sc.end(100)
    model = sc.finish()
    assert relock.handshake == (t0 + 2, t0 + 2)
    # locked reads 1 up to t0 + 3, so busy_o rises in t0 + 5
    rises = [cycle for cycle, value in model.readout.busy_changes if value and cycle > t0]
    assert rises[0] == t0 + 5


def test_relock_before_a_release_stops_it_one_cycle_later():
    last = {}
    for offset in (2, 1):
        sc = small_scenario()
        sc.lock()
        sc.run_to(20, -offset - 1)
        sc.write(REG_CTRL, 1, note="relock", taken_at=sc.release(20) - offset)
        sc.end_after(24)
        model = sc.finish()
        last[offset] = max(x.number for x in model.crossings if x.lock == 1)
    assert last == {2: 19, 1: 20}


def test_relock_while_unlocked_puts_an_aligning_lane_down():
    from dtau_model import exchange as ex
    sc = small_scenario()
    sc.neighbour("below")
    sc.lock()

    # The lock drops at R(35), and crossing 32, a BX 0, is judged after it, so both lanes
    # of the neighbour below are ALIGNING again while unlocked.
    sc.run_to(34, 3)
    sc.relock()
    sc.hold_bc0(sc.release(60))
    sc.run_to(40, 6)
    before = [sc.read(ex.status_reg(lane), mask=3) for lane in (0, 1)]
    sc.sync()
    sc.relock()
    sc.run_to(46)
    after = [sc.read(ex.status_reg(lane), mask=3) for lane in (0, 1)]
    sc.end(40)
    model = sc.finish()
    assert max(x.number for x in model.crossings if x.lock == 1) == 34
    assert [op.seen & 3 for op in before] == [ex.ALIGNING] * 2
    assert [op.seen & 3 for op in after] == [ex.DOWN] * 2
    assert all((lane.good, lane.bad) == (0, 0) for lane in model.exch_lanes)


# SPY AND PLAYBACK

def spy_ops(sc):
    return [op for op in sc.stim.axi if op.addr & ADDR_MASK >= WIN_SPY or op.addr == REG_SPY_CTRL]


def test_spy_capture_stores_released_words():
    sc = small_scenario()
    sc.random_crossings(-2, 90, "sparse")
    sc.write(REG_LINK_MASK0, 1 << 4)
    sc.commit(0)
    sc.lock()
    sc.inject(2, 15, "crc", word=3, bit=1)
    sc.inject(3, 16, "bx")
    sc.spy_arm(12)
    ctrl = sc.read(REG_SPY_CTRL)
    sc.spy_wait_done(12)
    done = sc.read(REG_SPY_CTRL)
    crc_word = sc.read(spy_addr(3, 2, 2))
    masked = sc.read(spy_addr(5, 4, 0))
    validity = [sc.read(spy_valid_addr(3)), sc.read(spy_valid_addr(3, high=True))]
    sc.end()
    model = sc.finish()
    assert (ctrl.seen, done.seen) == (SPY_ARM | SPY_BUSY, SPY_DONE)
    slots = [(x.number, x.spy_slot) for x in model.crossings if x.spy_slot is not None]
    assert slots == [(12 + n, n) for n in range(SPY_CROSSINGS)]
    xing = model.crossing(15)
    assert xing.lane_class[2] == "crc" and crc_word.seen == xing.lane_payload[2][2]
    assert masked.seen == model.crossing(17).lane_payload[4][0]
    mask = (1 << 36) - 1 & ~(1 << 4) & ~(1 << 2)
    assert [op.seen for op in validity] == [mask & 0xFFFFFFFF, mask >> 32]


def test_spy_unaligned_lane_reads_its_write_pointer():
    sc = small_scenario()
    sc.random_crossings(-2, 90, "sparse")
    sc.set_skew(5, ANCHOR_AGE_MAX + 3)
    sc.inject(5, 13, "gap", word=9, hold=True)
    sc.stop_link(6, -2, until=14)
    sc.lock()
    sc.spy_arm(12)
    sc.spy_wait_done(12)
    sc.end()
    model = sc.finish()
    for number in range(12, 16):
        xing = model.crossing(number)
        first = xing.release - ANCHOR_AGE_MAX
        assert xing.lane_state[5] == 0 and xing.lane_state[6] == 0
        for link in (5, 6):
            pins = [int(w) for w in sc.stim.data[first + 1:first + 9, link]]
            assert xing.lane_payload[link] == pins, (number, link)
    gap = sc.header_cycle(5, 13) + 9
    assert not sc.stim.valid[gap, 5] and sc.stim.data[gap, 5] != 0
    assert any(gap == model.crossing(n).release - ANCHOR_AGE_MAX + 1 + w
               for n in range(12, 16) for w in range(8))
    assert model.crossing(16).lane_state[6] == 1


def test_spy_words_after_relock():
    sc = small_scenario()
    sc.random_crossings(-2, 60, "sparse")
    sc.set_skew(0, 20)
    sc.slip(0, 25, 18)
    sc.lock()
    sc.run_to(20)
    sc.relock()
    sc.run_to(40)
    sc.end()
    model = sc.finish()
    # Link 0 leaves the window before the relock, so it stays DOWN and a relock leaves
    # its read pointer where the first BX 0 loaded it.
    relocked = [x for x in model.crossings if x.lock == 2]
    assert relocked and all(x.lane_state[0] == 0 for x in relocked)
    assert all(x.lane_state[1] != 0 for x in relocked)
    for xing in relocked:
        first = xing.release - 20
        pins = [int(w) for w in sc.stim.data[first + 1:first + 9, 0]]
        assert xing.lane_payload[0] == pins and any(pins), xing.number


def test_axi_ready_follows_valid():
    sc = small_scenario()
    sc.sync()
    issued = sc.wait(7)
    write = sc.write(REG_SEED_THR, 5)
    read = sc.read(REG_SEED_THR)
    sc.sync()
    sc.reset(4)
    queued = sc.read(REG_ID)
    sc.end(40)
    model = sc.finish()
    assert write.handshake == (issued + 1, issued + 1)
    assert read.handshake[0] == issued + 4 and read.handshake[1] > read.handshake[0]
    assert queued.handshake == (model.reset_release + 3, model.reset_release + 3)


def test_spy_playback_wraps_and_keeps_real_links():
    sc = small_scenario()
    sc.lock()
    sc.spy_arm(12)
    sc.spy_wait_done(12)
    sc.write(spy_valid_addr(1), 1 << 20)
    sc.write(spy_valid_addr(1, high=True), 0)
    for word in range(8):
        sc.write(spy_addr(1, 20, word), 0x00C80000 if word == 3 else 0)
    sc.sync()
    start = (sc.now - sc.release(0)) // 10 + 2
    sc.spy_playback(start)
    sc.spy_playback(start + 30)
    sc.spy_stop(start + 66)
    sc.run_to(start + 68)
    busy = sc.read(REG_SPY_CTRL)
    sc.end_after(start + 68)
    model = sc.finish()
    played = [(x.number, x.playback_slot) for x in model.crossings if x.playback_slot is not None]
    assert played == [(start + n, n % 64) for n in range(66)]
    for number in (start + 1, start + 65):
        xing = model.crossing(number)
        assert xing.link_valid_mask == 1 << 20 and all(s == 2 for s in xing.lane_state)
        assert [(c.row, c.col, c.raw_et) for c in xing.result.sent] == [(7, 20, 200)]
    assert busy.seen & (SPY_PLAYBACK | SPY_BUSY) == 0


def test_spy_refused_writes_and_busy_window():
    sc = small_scenario()
    sc.spy_arm()
    ops = [sc.write(REG_SPY_CTRL, SPY_ARM | SPY_PLAYBACK), sc.write(REG_SPY_CTRL, SPY_PLAYBACK),
           sc.write(REG_SPY_CTRL, SPY_ARM), sc.read(spy_addr(0, 0, 0)),
           sc.write(spy_addr(0, 0, 0), 1), sc.read(REG_SPY_CTRL)]
    sc.lock()
    sc.end()
    sc.finish()
    assert [op.resp for op in ops] == [SLVERR, SLVERR, OKAY, SLVERR, SLVERR, OKAY]
    assert ops[-1].seen == SPY_ARM | SPY_BUSY

    sc = small_scenario("min")
    ops = [sc.write(REG_SPY_CTRL, SPY_ARM), sc.read(REG_SPY_CTRL), sc.read(spy_addr(0, 0, 0)),
           sc.write(spy_valid_addr(63), 0)]
    sc.end()
    sc.finish()
    assert [op.resp for op in ops] == [SLVERR] * 4


def test_spy_cancel_and_reset_go_idle():
    sc = small_scenario()
    sc.lock()
    sc.spy_arm(12)
    sc.write_before(17, REG_SPY_CTRL, 0)
    sc.run_to(20)
    idle = sc.read(REG_SPY_CTRL)
    kept = sc.read(spy_addr(4, 0, 0))
    sc.spy_arm(40)
    sc.run_to(44, 5)
    sc.reset(4)
    sc.hold_bc0(sc.now + INIT_MAX_CYCLES + 10)
    after = sc.read(REG_SPY_CTRL)
    lost = sc.read(spy_addr(4, 0, 0))
    kept_again = sc.read(spy_addr(2, 0, 0))
    sc.end()
    model = sc.finish()
    slots = [(x.number, x.spy_slot) for x in model.crossings if x.spy_slot is not None]
    assert slots == [(12 + n, n) for n in range(5)] + [(40 + n, n) for n in range(5)]
    assert (idle.seen, after.seen) == (0, 0)
    assert kept.mask == 0xFFFFFFFF and lost.mask == 0 and kept_again.mask == 0xFFFFFFFF


def test_spy_reset_leaves_the_slots_of_eleven_cycles_unknown():
    # capture from crossing 12, so crossing n goes to RAM crossing n - 12
    cuts = {}
    for number, offset in ((16, 1), (17, 0), (75, 10), (75, 11)):
        sc = small_scenario()
        sc.lock()
        sc.spy_arm(12)
        sc.run_to(number, offset)
        sc.reset(4)
        sc.end(40)
        model = sc.finish()
        assert [cycle for cycle, _ in model.spy_cuts] == [sc.release(number) + offset]
        cuts[number, offset] = model.spy_cuts[0][1]
    assert cuts == {(16, 1): [4], (17, 0): [4, 5], (75, 10): [63], (75, 11): []}


# JET SCENARIO HELPERS

def test_jet_factor_word_and_window():
    from dtau_model.scenario import jet_factors
    assert jet_factors(256, 256) == JET_DEFAULT == 0x40100
    assert jet_factors(1023, 1) == 0x7FF and jet_factors(1024, 3) == 3 << 10
    assert Scenario._window(WIN_JET_SHADOW) and Scenario._window(WIN_JET_ACTIVE + 0xFFC)
    assert not Scenario._window(WIN_JET_ACTIVE + 0x1000)
    sc = small_scenario()
    sc.load_lut("jet", {5: 0x12345})
    op = sc.axi[-1]
    assert (op.addr, op.data) == (WIN_JET_SHADOW + 20, 0x12345)


def test_jet_addresses_by_hand():
    sc = Scenario("full", 1)
    sc.deposit(12, 8, 20, 100)
    sc.deposit(13, 8, 20, 100)
    sc.deposit(13, 4, 4, 240)
    sc.deposit(13, 11, 10, 30)
    # 100 and 240 compress to 9 and 15, odd halves of word 4 in bin 2 and word 7 in bin 13
    assert sc.jet_addresses([12, 13], jet_thr=30) == {2 << 4 | 4: [1], 13 << 4 | 7: [1]}
    assert list(sc.jet_addresses([12, 13], jet_thr=30)) == [36, 215]
    assert sc.jet_addresses([13])[7 << 4 | 1] == [1]
    assert sc.jet_addresses([13], jet_thr=100) == {215: [1]}


def test_strip_towers_shared_by_neighbours():
    towers = [(0, 10, 7), (6, 20, 60), (8, 21, 62), (11, 30, 9), (16, 5, 3)]
    ours, theirs = Scenario("full", 1), Scenario("full", 1)
    ours.deposit_strip(12, towers, 0)
    theirs.deposit_strip(12, towers, 1)
    a, b = ours.content[12], theirs.content[12]
    assert (a[8:, :] == b[:8, :]).all()
    assert a[4, 10] == 7 and a[10, 20] == 60 and a[12, 21] == 62 and a[15, 30] == 9
    assert b[2, 20] == 60 and b[4, 21] == 62 and b[12, 5] == 3
    assert a.sum() == 7 + 60 + 62 + 9 and b.sum() == 60 + 62 + 9 + 3


class FakeCrossing:
    def __init__(self, jets, count=None, flags=0, mask=(1 << 36) - 1, per_link=6):
        self.frames = [[0] * 10 for _ in range(6)]
        for link in (4, 5):
            header = 2 << 22 | (link - 4) << 13 | (mask >> 32) << 14
            words = [header, mask & 0xFFFFFFFF] + [0] * 8
            for slot, word in enumerate(jets[per_link * (link - 4):per_link * (link - 3)]):
                words[2 + slot] = word
            self.frames[link] = words
        self.frames[4][8] = len(jets) if count is None else count
        self.frames[5][8] = flags


def test_jet_words_and_summary_decode():
    from dtau_model.scenario import jet_summary, jet_words
    word = 1 << 31 | 8191 << 18 | 27 << 13 | 7 << 10 | 1 << 9
    xing = FakeCrossing([word] * 7, flags=1 | 1 << 5 | 1 << 6 | 3 << 7, mask=(1 << 36) - 1 - 8)
    found = jet_words(FULL, xing)
    assert len(found) == 7 and (found[6].cal_et, found[6].eta, found[6].phi) == (8191, 27, 7)
    assert found[0].q_lut and not found[0].q_window
    summary = jet_summary(xing)
    assert (summary["count"], summary["lut_sec"], summary["pileup_ded"], summary["bank"],
            summary["invalid"]) == (7, 1, 1, 1, 3)
    assert summary["mask"] == (1 << 36) - 1 - 8
    for bad in ([0, word], [word | 1]):
        try:
            jet_words(FULL, FakeCrossing(bad))
        except AssertionError:
            continue
        raise AssertionError(f"jet words {bad} decoded")
    assert len(jet_words(REDUCED, FakeCrossing([word] * 3, per_link=2))) == 3
    try:
        jet_words(REDUCED, FakeCrossing([word] * 3, per_link=3))
    except AssertionError:
        return
    raise AssertionError("a third jet word on a reduced link decoded")


# CASES

def test_cases_generate():
    for path in sorted(CASES.glob("*.py")):
        spec = importlib.util.spec_from_file_location(path.stem, path)
        module = importlib.util.module_from_spec(spec)
        spec.loader.exec_module(module)
        # A ring case builds three regions at once
        if path.stem.startswith("ring_") or path.stem.endswith("_ring"):
            for build in ("full", "min"):
                ring = generate(module.build, build, getattr(module, "SEED", 1))
                for region in ring.regions:
                    assert region.drive_lines()[-1].endswith("END")
            continue
        for build in ("full", "min"):
            scenario = Scenario(build, getattr(module, "SEED", 1))
            module.build(scenario)
            try:
                scenario.finish()
            except AssertionError as error:
                raise AssertionError(f"{path.stem} ({build}): {error}") from error
            assert scenario.drive_lines()[-1].endswith("END")


if __name__ == "__main__":
    from dtau_model import selftest  # noqa: E402

    sys.exit(selftest.run(globals()))
