import importlib.util
import pathlib
import sys
import zlib

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

from dtau_model import FULL, MIN, REDUCED, Scenario, algorithm, frames, secded  # noqa: E402
from dtau_model.algorithm import Candidate  # noqa: E402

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


# CASES

def test_cases_generate():
    for path in sorted(CASES.glob("*.py")):
        spec = importlib.util.spec_from_file_location(path.stem, path)
        module = importlib.util.module_from_spec(spec)
        spec.loader.exec_module(module)
        for build in ("full", "min"):
            scenario = Scenario(build, getattr(module, "SEED", 1))
            module.build(scenario)
            try:
                scenario.finish()
            except AssertionError as error:
                raise AssertionError(f"{path.stem} ({build}): {error}") from error
            assert scenario.drive_lines()[-1].endswith("END")


if __name__ == "__main__":
    failed = 0
    tests = [(name, fn) for name, fn in sorted(globals().items()) if name.startswith("test_")]
    for name, function in tests:
        try:
            function()
            print(f"PASS {name}")
        except Exception as error:  # noqa: BLE001
            failed += 1
            print(f"FAIL {name}: {type(error).__name__}: {error}")
    print(f"{len(tests) - failed} passed, {failed} failed")
    sys.exit(1 if failed else 0)
