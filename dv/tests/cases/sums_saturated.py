import numpy as np

from dtau_model import *  # noqa: F401,F403
from dtau_model.scenario import jet_words, sums_summary, sums_words

SEED = 41
ORBIT = 16
LOWEST, HIGHEST = 0x8000, 0x7FFF
# (C, S) codes of every core row in the first and second bank
BANKS = ((LOWEST, HIGHEST), (HIGHEST, LOWEST))
SUM_THRS = (0, 510)
SEED_ROWS = (4, 9)
SEED_COLS = (4, 9, 14, 19, 24, 29)
OFFSETS = (10, 11, 12)        # all-511 grid, twelve saturated jets, all-511 grid again


def value(code):
    return code - 0x10000 if code >> 15 else code


def rounded(total):
    half = 1 << 13
    return (total + half) >> 14 if total >= 0 else -((-total + half) >> 14)


def twelve_jets(cfg):
    # Every other tower at 510 keeps the twelve 511 seeds the only maxima of their windows.
    grid = np.full((cfg.grid_rows, cfg.grid_cols), 510, dtype=np.int64)
    for row in SEED_ROWS:
        grid[row, list(SEED_COLS)] = 511
    return grid


def build(sc):
    cfg = sc.cfg
    swaps = []
    full = np.full((cfg.grid_rows, cfg.grid_cols), 511, dtype=np.int64)

    sc.wait_lut_init()
    sc.configure(orbit_len=ORBIT)
    sc.lock()
    for (cos_code, sin_code), threshold in zip(BANKS, SUM_THRS):
        sc.set_sums(sum_thr=threshold, coefs=[cos_code | sin_code << 16] * cfg.core_rows)
        now = sc.sync()
        orbit = max(0, (now - sc.release(0)) // (CYCLES_PER_BX * ORBIT) + 1)
        if sc.release(orbit * ORBIT) - now < 30:
            orbit += 1
        sc.commit(orbit)
        swaps.append(orbit * ORBIT)
        for offset, grid in zip(OFFSETS, (full, twelve_jets(cfg), full)):
            sc.towers(swaps[-1] + offset, grid)
        sc.poll(REG_LUT_STATUS, 0, mask=2, ready_by=sc.release(swaps[-1]) + COMMIT_HOLD)
        sc.sync()
    sc.end_after(swaps[-1] + OFFSETS[-1])

    def largest_sums(model):
        row_sum = cfg.core_cols * 511
        assert row_sum == 14308
        for (cos_code, sin_code), swap in zip(BANKS, swaps):
            c, s = value(cos_code), value(sin_code)
            for offset in (OFFSETS[0], OFFSETS[2]):
                xing = model.crossing(swap + offset)
                found = sums_words(xing)
                assert not xing.result.jets
                total = cfg.core_rows * row_sum
                assert (found["et"], found["ex"], found["ey"]) == (
                    total, rounded(total * c), rounded(total * s)), xing.number
                assert found["ht"] == found["mhtx"] == found["mhty"] == 0
                assert sums_summary(xing)["jet_count"] == 0

            # twelve jets of raw ET 80 x 510 + 511, each calibrated to 8191
            xing = model.crossing(swap + OFFSETS[1])
            found = sums_words(xing)
            summary = sums_summary(xing)
            jets = jet_words(cfg, xing)
            assert len(jets) == 12 and all(j.cal_et == 8191 for j in jets)
            assert all(j.raw_et == 80 * 510 + 511 for j in xing.result.jet_sent)
            towers = cfg.core_rows * cfg.core_cols * 510 + 12
            entering = towers if swap == swaps[0] else 12 * 511
            assert (found["et"], found["ex"], found["ey"]) == (
                entering, rounded(entering * c), rounded(entering * s)), xing.number
            ht = 12 * 8191
            assert (found["ht"], found["mhtx"], found["mhty"]) == (
                ht, rounded(ht * c), rounded(ht * s)), xing.number
            assert summary["jet_count"] == summary["ht_count"] == 12

        # extremes of every field: 17-bit ET, and vector sums near the 19-bit limits
        first = sums_words(model.crossing(swaps[0] + OFFSETS[0]))
        assert first["et"] == 114464 and first["ex"] == -228928
        jets = sums_words(model.crossing(swaps[1] + OFFSETS[1]))
        assert jets["mhtx"] == rounded(98292 * HIGHEST) and jets["mhty"] == -196584

    sc.check(largest_sums)
