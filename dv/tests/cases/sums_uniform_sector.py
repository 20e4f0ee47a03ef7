import numpy as np

from dtau_model import *  # noqa: F401,F403
from dtau_model.scenario import sums_summary, sums_words

SEED = 17
ORBIT = 16
SUM_THR = 20
SECTORS = (5, 2)              # 200 to 240 degrees, then 80 to 120, where cos changes sign
LEVELS = (37, 200, 511, SUM_THR, SUM_THR + 1, 0)
FIRST = 10                    # first crossing of each bank, counted from its swap


def value(code):
    code &= 0xFFFF
    return code - 0x10000 if code >> 15 else code


def rounded(total):
    half = 1 << 13
    return (total + half) >> 14 if total >= 0 else -((-total + half) >> 14)


def build(sc):
    cfg = sc.cfg
    banks = [sc.region_coefs(sector) for sector in SECTORS]
    swaps = [0]

    def fill(first):
        for offset, level in enumerate(LEVELS):
            sc.towers(first + offset, np.full((cfg.grid_rows, cfg.grid_cols), level, dtype=np.int64))

    sc.wait_lut_init()
    sc.set_sums(sum_thr=SUM_THR, coefs=banks[0])
    for row, word in enumerate(banks[0]):
        sc.read(REG_SUM_COEF + 4 * row, expect=word)
    sc.commit(0)
    sc.configure(orbit_len=ORBIT)
    sc.lock()
    fill(FIRST)

    # second sector in the other bank
    sc.poll(REG_LUT_STATUS, 0, mask=2, ready_by=sc.release(0) + COMMIT_HOLD)
    sc.set_sums(sum_thr=SUM_THR, coefs=banks[1])
    orbit = (sc.sync() - sc.release(0)) // (CYCLES_PER_BX * ORBIT) + 2
    sc.commit(orbit)
    swaps.append(orbit * ORBIT)
    fill(swaps[1] + FIRST)
    sc.end_after(swaps[1] + FIRST + len(LEVELS))

    def uniform_sums(model):
        quadrants = set()
        for period, swap in enumerate(swaps):
            pairs = [(value(word), value(word >> 16)) for word in banks[period]]
            for offset, level in enumerate(LEVELS):
                xing = model.crossing(swap + FIRST + offset)
                found = sums_words(xing)
                summary = sums_summary(xing)
                assert xing.bank == summary["bank"] == 1 - period and not xing.result.jets
                row_sum = cfg.core_cols * level if level > SUM_THR else 0
                ex = rounded(sum(row_sum * c for c, _ in pairs))
                ey = rounded(sum(row_sum * s for _, s in pairs))
                assert (found["et"], found["ex"], found["ey"]) == (
                    cfg.core_rows * row_sum, ex, ey), (xing.number, found)
                assert found["ht"] == found["mhtx"] == found["mhty"] == 0, xing.number
                assert summary["jet_count"] == summary["ht_count"] == 0
                if row_sum:
                    quadrants.add((period, ex > 0, ey > 0))

        # both sectors give nonzero vectors, in different quadrants
        assert quadrants == {(0, False, False), (1, False, True)}, quadrants
        cosines = [value(word) for word in banks[1]]
        assert all(c > 0 for c in cosines[:2]) and all(c < 0 for c in cosines[-2:])

    sc.check(uniform_sums)
