import importlib.util
import pathlib
import sys
import zlib

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

from dtau_model import FULL, MIN, REDUCED, Scenario, algorithm, frames  # noqa: E402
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


def test_merge_chain_keeps_last_seed():
    et = grid(FULL, [(4, 10, 200), (6, 10, 180), (8, 10, 160), (5, 10, 20)])
    result = run(FULL, et)
    by_row = {m.row: m for m in result.maxima}
    assert by_row[6].owner is by_row[4]
    assert by_row[8].survives and by_row[4].survives
    sent = [(c.row, c.raw_et, c.merged, c.shape) for c in result.sent]
    assert sent == [(4, 200 + 20 + 180, True, 2), (8, 160, False, 0)]
    assert result.unmerged == 0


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
