import math
import pathlib
import sys
import zlib
from fractions import Fraction
from types import SimpleNamespace

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

from dtau_model import FULL, MIN, REDUCED, Scenario, algorithm, sums  # noqa: E402
from dtau_model.config import *  # noqa: E402,F401,F403
from dtau_model.scenario import sums_summary, sums_words  # noqa: E402

ONE = 0x4000
MINUS_ONE = 0xC000
MINUS_TWO = 0x8000
HALF = 0x2000
MINUS_HALF = 0xE000


def grid(cfg, towers=()):
    et = np.zeros((cfg.grid_rows, cfg.grid_cols), dtype=np.int64)
    for row, col, value in towers:
        et[row, col] = value
    return et


def all_valid(cfg):
    return np.ones((cfg.grid_rows, cfg.grid_cols), dtype=bool)


def coefs(cfg, cos, sin):
    return [sums.coef_word(cos, sin)] * cfg.core_rows


def jet(cal_et, phi):
    return SimpleNamespace(cal_et=cal_et, phi=phi)


# ROUNDING

def test_round_nearest_ties_away_from_zero():
    unit = 1 << 14
    cases = [
        (0, 0), (8191, 0), (8192, 1), (8193, 1), (-8191, 0), (-8192, -1), (-8193, -1),
        (unit, 1), (-unit, -1), (3 * unit + 8192, 4), (-(3 * unit + 8192), -4),
        (2 * unit - 1, 2), (-(unit + 8191), -1), (-(unit + 8192), -2),
    ]
    for value, expected in cases:
        assert sums.round_sum(value) == expected, value


def test_round_against_fractions():
    rng = np.random.default_rng(3)
    for value in rng.integers(-(1 << 34), 1 << 34, size=2000).tolist() + [-1, 1]:
        exact = Fraction(value, 1 << 14)
        magnitude = math.floor(abs(exact) + Fraction(1, 2))
        assert sums.round_sum(value) == (magnitude if exact >= 0 else -magnitude)


# COEFFICIENTS

def test_coefficient_codes():
    assert [sums.coef_value(c) for c in (ONE, MINUS_ONE, MINUS_TWO, 0x7FFF, 0, 0xFFFF)] == [
        16384, -16384, -32768, 32767, 0, -1]
    assert sums.coef_code(1.0) == ONE and sums.coef_code(-1.0) == MINUS_ONE
    assert sums.coef_code(0.5) == HALF and sums.coef_code(-0.5) == MINUS_HALF
    assert sums.coef_code(2.0) == 0x7FFF and sums.coef_code(-2.0) == MINUS_TWO
    # half a code step is a tie and goes away from zero
    assert sums.coef_code(0.5 / 16384) == 1 and sums.coef_code(-0.5 / 16384) == 0xFFFF
    assert sums.coef_code(0.49 / 16384) == 0 and sums.coef_code(-0.49 / 16384) == 0


def test_coefficient_word_layout():
    word = sums.coef_word(MINUS_TWO, ONE)
    assert word == 0x40008000
    assert sums.coef_pair(word) == (-32768, 16384)
    assert sums.coef_pair(0xFFFF0001) == (1, -1)


def test_sector_coefficients():
    step = 2 * math.pi / 72
    words = sums.sector_coefs(FULL, 0.0, step)
    assert len(words) == 8 and words[0] == sums.coef_word(ONE, 0)
    # cos and sin of 5 degrees: 16321.66 and 1427.97 codes
    assert words[1] == sums.coef_word(16322, 1428)
    assert len(sums.sector_coefs(REDUCED, 0.0, step)) == 4
    words = sums.sector_coefs(FULL, math.pi, step)
    assert words[0] == sums.coef_word(MINUS_ONE, 0)


# TOWER SUMS

def test_single_tower():
    et = grid(FULL, [(6, 10, 100)])
    result = sums.tower_sums(FULL, et, all_valid(FULL), 0, coefs(FULL, ONE, MINUS_ONE))
    assert (result.et, result.ex, result.ey) == (100, 100, -100)
    assert result.rows == [0, 0, 100, 0, 0, 0, 0, 0]


def test_most_negative_code_is_minus_two():
    et = grid(FULL, [(6, 10, 100)])
    result = sums.tower_sums(FULL, et, all_valid(FULL), 0, coefs(FULL, MINUS_TWO, 0))
    assert (result.et, result.ex, result.ey) == (100, -200, 0)


def test_coefficient_of_its_own_row():
    words = [sums.coef_word(0, 0)] * 8
    words[3] = sums.coef_word(ONE, HALF)
    words[7] = sums.coef_word(MINUS_HALF, MINUS_ONE)
    et = grid(FULL, [(7, 20, 40), (11, 31, 60), (5, 4, 9)])
    result = sums.tower_sums(FULL, et, all_valid(FULL), 0, words)
    assert result.rows == [0, 9, 0, 40, 0, 0, 0, 60]
    assert (result.et, result.ex, result.ey) == (109, 40 - 30, 20 - 60)


def test_halo_towers_never_count():
    et = grid(FULL, [(3, 10, 200), (12, 10, 200), (6, 3, 200), (6, 32, 200), (0, 0, 511)])
    result = sums.tower_sums(FULL, et, all_valid(FULL), 0, coefs(FULL, ONE, ONE))
    assert (result.et, result.ex, result.ey) == (0, 0, 0)
    et[4, 4] = 1
    et[11, 31] = 2
    result = sums.tower_sums(FULL, et, all_valid(FULL), 0, coefs(FULL, ONE, ONE))
    assert (result.et, result.rows[0], result.rows[7]) == (3, 1, 2)


def test_threshold_is_strict_and_nine_bits():
    et = grid(FULL, [(8, 12, 50), (9, 12, 49), (10, 12, 51)])
    valid = all_valid(FULL)
    words = coefs(FULL, ONE, 0)
    assert sums.tower_sums(FULL, et, valid, 49, words).et == 101
    assert sums.tower_sums(FULL, et, valid, 50, words).et == 51
    assert sums.tower_sums(FULL, et, valid, 51, words).et == 0
    assert sums.tower_sums(FULL, et, valid, 0x200 | 49, words).et == 101
    assert sums.tower_sums(FULL, et, valid, 511, words).et == 0
    assert sums.tower_sums(FULL, grid(FULL, [(8, 12, 1)]), valid, 0, words).et == 1


def test_invalid_tower_adds_zero():
    et = grid(FULL, [(8, 12, 50), (8, 13, 70)])
    valid = all_valid(FULL)
    valid[:, 13] = False
    result = sums.tower_sums(FULL, et, valid, 0, coefs(FULL, ONE, ONE))
    assert (result.et, result.ex, result.ey) == (50, 50, 50)


def test_all_511_grid():
    et = np.full((16, 36), 511, dtype=np.int64)
    valid = all_valid(FULL)
    result = sums.tower_sums(FULL, et, valid, 0, coefs(FULL, MINUS_TWO, 0x7FFF))
    assert result.rows == [14308] * 8 and result.et == 114464
    # -2 x 114464, and 114464 x 32767 / 16384 = 228921.0137
    assert (result.ex, result.ey) == (-228928, 228921)
    result = sums.tower_sums(FULL, et, valid, 0, coefs(FULL, ONE, MINUS_ONE))
    assert (result.ex, result.ey) == (114464, -114464)
    assert sums.tower_sums(FULL, et, valid, 510, coefs(FULL, ONE, 0)).et == 114464
    assert sums.tower_sums(FULL, et, valid, 511, coefs(FULL, ONE, 0)).et == 0


def test_reduced_core_and_threshold():
    et = np.full((6, 8), 15, dtype=np.int64)
    result = sums.tower_sums(REDUCED, et, all_valid(REDUCED), 0, coefs(REDUCED, ONE, MINUS_TWO))
    assert result.rows == [90] * 4 and (result.et, result.ex, result.ey) == (360, 360, -720)
    assert sums.tower_sums(REDUCED, et, all_valid(REDUCED), 15, coefs(REDUCED, ONE, 0)).et == 0


def test_ties_of_both_signs():
    words = [sums.coef_word(0, 0)] * 8
    words[0] = sums.coef_word(HALF, MINUS_HALF)
    result = sums.tower_sums(FULL, grid(FULL, [(4, 10, 1)]), all_valid(FULL), 0, words)
    assert (result.ex, result.ey) == (1, -1)
    result = sums.tower_sums(FULL, grid(FULL, [(4, 10, 3)]), all_valid(FULL), 0, words)
    assert (result.ex, result.ey) == (2, -2)
    # -0.49994 rounds to 0
    words[0] = sums.coef_word(0xE001, 0x1FFF)
    result = sums.tower_sums(FULL, grid(FULL, [(4, 10, 1)]), all_valid(FULL), 0, words)
    assert (result.ex, result.ey) == (0, 0)


def test_vector_sum_is_rounded_once():
    # two rows of 0.25 each make 0.5, which rounds to 1, not 0 + 0
    words = [sums.coef_word(0x1000, 0xF000)] * 8
    et = grid(FULL, [(4, 10, 1), (5, 10, 1)])
    result = sums.tower_sums(FULL, et, all_valid(FULL), 0, words)
    assert (result.ex, result.ey) == (1, -1)


def brute_tower_sums(cfg, et, valid, threshold, words):
    total = 0
    ex = ey = Fraction(0)
    for row in range(cfg.halo_rows, cfg.grid_rows - cfg.halo_rows):
        cos, sin = sums.coef_pair(words[row - cfg.halo_rows])
        for col in range(cfg.halo_cols, cfg.grid_cols - cfg.halo_cols):
            value = int(et[row, col]) if valid[row, col] else 0
            if value > threshold % 512:
                total += value
                ex += Fraction(value * cos, 1 << 14)
                ey += Fraction(value * sin, 1 << 14)

    def nearest(x):
        magnitude = math.floor(abs(x) + Fraction(1, 2))
        return magnitude if x >= 0 else -magnitude

    return total, nearest(ex), nearest(ey)


def test_random_grids_against_brute_force():
    rng = np.random.default_rng(11)
    for cfg in (FULL, REDUCED):
        for _ in range(30):
            shape = (cfg.grid_rows, cfg.grid_cols)
            et = rng.integers(0, cfg.et_mask + 1, size=shape) * (rng.random(shape) < 0.4)
            valid = rng.random(shape) < 0.9
            words = [int(w) for w in rng.integers(0, 1 << 32, size=cfg.core_rows)]
            threshold = int(rng.integers(0, 1024))
            result = sums.tower_sums(cfg, et, valid, threshold, words)
            assert (result.et, result.ex, result.ey) == brute_tower_sums(cfg, et, valid,
                                                                         threshold, words)


# JET SUMS

def test_jet_sums_threshold_and_rows():
    words = [sums.coef_word(0, 0)] * 8
    words[1] = sums.coef_word(ONE, MINUS_ONE)
    words[6] = sums.coef_word(MINUS_TWO, HALF)
    sent = [jet(300, 1), jet(100, 6), jet(99, 1), jet(101, 6)]
    result = sums.jet_sums(sent, 100, words)
    # MHTy is -300 + 50.5, a tie
    assert (result.ht, result.mhtx, result.mhty, result.ht_count) == (401, 300 - 202, -250, 2)
    # equal to the threshold stays out, and the threshold has 13 bits
    assert sums.jet_sums(sent, 0x2000 | 100, words).ht_count == 2
    assert sums.jet_sums(sent, 300, words).ht == 0
    assert sums.jet_sums(sent, 0, words).ht == 600


def test_jet_sums_extremes():
    sent = [jet(8191, phi % 8) for phi in range(12)]
    result = sums.jet_sums(sent, 0, coefs(FULL, MINUS_TWO, 0x7FFF))
    assert (result.ht, result.mhtx, result.ht_count) == (98292, -196584, 12)
    # 98292 x 32767 / 16384 = 196578.0007
    assert result.mhty == 196578
    assert sums.jet_sums(sent, 8190, coefs(FULL, ONE, 0)).ht_count == 12
    assert sums.jet_sums(sent, 8191, coefs(FULL, ONE, 0)).ht_count == 0


def test_jet_ties_of_both_signs():
    words = [sums.coef_word(0, 0)] * 8
    words[2] = sums.coef_word(HALF, MINUS_HALF)
    result = sums.jet_sums([jet(5, 2)], 0, words)
    assert (result.mhtx, result.mhty) == (3, -3)
    result = sums.jet_sums([jet(5, 2), jet(1, 2)], 0, words)
    assert (result.mhtx, result.mhty) == (3, -3)


def test_no_jet_gives_zero_sums():
    assert sums.jet_sums([], 0, coefs(FULL, ONE, ONE)) == sums.JetSums(0, 0, 0, 0)


def test_jet_sums_from_a_processed_crossing():
    et = grid(FULL, [(5, 10, 60), (9, 20, 30), (11, 30, 8)])
    valid = all_valid(FULL)
    result = algorithm.process(FULL, et, valid, 0, 0, np.full(FULL.cal_words, CAL_DEFAULT),
                               np.zeros(FULL.iso_words, dtype=np.int64),
                               np.zeros((8, FULL.pileup_bins), dtype=np.int64), True)
    assert [(j.phi, j.cal_et) for j in result.jet_sent] == [(1, 60), (5, 30), (7, 8)]
    words = [sums.coef_word(ONE * (i + 1) // 8, 0) for i in range(8)]
    found = sums.jet_sums(result.jet_sent, 8, words)
    # 60 x 2/8 + 30 x 6/8
    assert (found.ht, found.mhtx, found.mhty, found.ht_count) == (90, 15 + 23, 0, 2)


# FRAME

def frame_inputs(jet_count=5):
    mask = ((1 << 36) - 1) & ~(1 << 33)
    xing = SimpleNamespace(bx=0, bank=1, lut_ready=True, link_valid_mask=mask)
    result = SimpleNamespace(jets=[None] * jet_count, jet_sort_overflow=0, jet_lut_flags=0x22)
    return xing, result


def test_sums_frame_words():
    xing, result = frame_inputs()
    tower = sums.TowerSums(114464, -1, 228921, [])
    jets_ = sums.JetSums(98292, -196584, 0, 3)
    words = sums.sums_frame(FULL, xing, result, tower, jets_)
    assert words[0] == 0x00FB5000
    assert words[1] == 0xFFFFFFFF
    assert words[2:8] == [114464, 0xFFFFFFFF, 228921, 98292, 0xFFFD0018, 0]
    assert words[8] == 0x0030A0E2
    data = b"".join(w.to_bytes(4, "little") for w in words[:9])
    assert words[9] == zlib.crc32(data)


def test_sums_frame_header_fields():
    xing = SimpleNamespace(bx=37, bank=0, lut_ready=False, link_valid_mask=(1 << 36) - 1)
    result = SimpleNamespace(jets=[], jet_sort_overflow=2, jet_lut_flags=0)
    zero = sums.TowerSums(0, 0, 0, [])
    words = sums.sums_frame(FULL, xing, result, zero, sums.JetSums(0, 0, 0, 0))
    assert words[0] == 37 | 0xF << 14 | 1 << 18 | 3 << 22
    assert words[2:9] == [0] * 7

    # reduced build: four links, no mask bits in the header
    xing = SimpleNamespace(bx=1, bank=1, lut_ready=True, link_valid_mask=0b1011)
    words = sums.sums_frame(REDUCED, xing, result, zero, sums.JetSums(0, 0, 0, 0))
    assert words[0] == 1 | 1 << 18 | 1 << 19 | 1 << 20 | 1 << 21 | 3 << 22
    assert words[1] == 0b1011 and words[8] == 1 << 6 | 1 << 7


def test_sums_summary_matches_jet_link_five():
    et = grid(MIN, [(5, 10, 60), (9, 20, 30)])
    valid = all_valid(MIN)
    valid[:, 7] = False
    result = algorithm.process(MIN, et, valid, 0, 0, np.full(MIN.cal_words, CAL_DEFAULT),
                               np.zeros(MIN.iso_words, dtype=np.int64),
                               np.zeros((8, MIN.pileup_bins), dtype=np.int64), True)
    result.jet_lut_flags = 0x11
    xing = SimpleNamespace(bx=5, bank=1, lut_ready=True,
                           link_valid_mask=((1 << 36) - 1) & ~(1 << 3))
    from dtau_model import frames
    jet_links = frames.jet_frames(MIN, xing, result)
    tower, jet_sums = sums.crossing_sums(MIN, result.grid, valid, result, 0, 40,
                                         coefs(MIN, ONE, 0))
    words = sums.sums_frame(MIN, xing, result, tower, jet_sums)
    assert words[8] & 0x1FFF == jet_links[1][8]
    assert words[8] >> 13 == 2 | 1 << 7
    assert words[0] ^ jet_links[0][0] == 1 << 22
    assert words[1] == jet_links[0][1]


# BLOCK

def small_scenario(build="full"):
    sc = Scenario(build, 1)
    sc.wait_lut_init()
    sc.configure(orbit_len=16)
    return sc


def test_sums_registers():
    sc = small_scenario()
    caps = sc.read(REG_CAPS, mask=1 << 4)
    ops = sc.set_sums(0xFFFFFFFF, 0xFFFFFFFF, {0: 0xFFFFFFFF, 7: 0x8000C000})
    reads = [sc.read(REG_SUM_THR), sc.read(REG_HT_THR), sc.read(REG_SUM_COEF),
             sc.read(REG_SUM_COEF + 4 * 7), sc.read(REG_SUM_COEF + 4)]
    # the word after the last row is READOUT_CTRL, where 1 is an L1A_LAT below its range
    after = [sc.read(REG_SUM_COEF + 4 * 8), sc.write(REG_SUM_COEF + 4 * 8, 1)]
    unmapped = [sc.read(REG_SUM_COEF + 2), sc.read(0x2C)]
    sc.commit(5)
    refused = [sc.write(REG_SUM_THR, 1), sc.write(REG_HT_THR, 1), sc.write(REG_SUM_COEF, 1)]
    kept = sc.read(REG_SUM_COEF)
    sc.end()
    sc.finish()
    assert caps.seen & 1 << 4 and all(op.resp == OKAY for op in ops)
    assert [op.seen for op in reads] == [0x1FF, 0x1FFF, 0xFFFFFFFF, 0x8000C000, 0]
    assert REG_SUM_COEF + 4 * 8 == REG_READOUT_CTRL
    assert after[0].resp == OKAY and after[0].seen >> 4 & 0x3FF != 0 and after[1].resp == SLVERR
    assert [op.resp for op in unmapped] == [SLVERR] * 2
    assert [op.resp for op in refused] == [SLVERR] * 3 and kept.seen == 0xFFFFFFFF


def test_sums_link_follows_the_bank_of_each_crossing():
    sc = small_scenario("min")
    first = sc.region_coefs(0)
    sc.set_sums(sum_thr=10, ht_thr=25, coefs=first, commit=0)
    sc.lock()
    for number in range(10, 40):
        sc.deposit(number, 6, 12, 40)
        sc.deposit(number, 9, 20, 10)
        sc.deposit(number, 11, 30, 30)
    sc.run_to(8)
    sc.set_sums(sum_thr=0, ht_thr=0, coefs=[sums.coef_word(MINUS_TWO, ONE)] * 8, commit=2)
    sc.end_after(39)
    model = sc.finish()
    for number in range(10, 40):
        xing = model.crossing(number)
        words = xing.frames[SUMS_LINK]
        start = xing.release + SUMS_OFFSET
        assert [model.outputs[start + w][SUMS_LINK] for w in range(10)] == [
            (word, int(w == 0)) for w, word in enumerate(words)]
        assert model.outputs[start - 1].get(SUMS_LINK, (0, 0))[1] == 0
        if number < 32:
            # rows 2 and 7 enter, 10 stays out; jets of 40 and 30 against 25
            cos2, sin2 = sums.coef_pair(first[2])
            cos7, sin7 = sums.coef_pair(first[7])
            ex = round_away(Fraction(40 * cos2 + 30 * cos7, 1 << 14))
            ey = round_away(Fraction(40 * sin2 + 30 * sin7, 1 << 14))
            assert words[2:8] == [70, ex & 0xFFFFFFFF, ey & 0xFFFFFFFF, 70,
                                  ex & 0xFFFFFFFF, ey & 0xFFFFFFFF], number
            assert words[8] >> 13 == 3 | 2 << 7 and xing.bank == 1
            assert sums_words(xing) == dict(et=70, ex=ex, ey=ey, ht=70, mhtx=ex, mhty=ey)
            summary = sums_summary(xing)
            assert (summary["jet_count"], summary["ht_count"], summary["bank"]) == (3, 2, 1)
        else:
            assert words[2:8] == [80, -160 & 0xFFFFFFFF, 80, 80, -160 & 0xFFFFFFFF, 80], number
            assert words[8] >> 13 == 3 | 3 << 7 and xing.bank == 0


def round_away(value):
    magnitude = math.floor(abs(value) + Fraction(1, 2))
    return magnitude if value >= 0 else -magnitude

if __name__ == "__main__":
    from dtau_model import selftest  # noqa: E402

    sys.exit(selftest.run(globals()))
