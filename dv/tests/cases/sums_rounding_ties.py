import math

import numpy as np

from dtau_model import *  # noqa: F401,F403
from dtau_model.frames import ieta_bin
from dtau_model.scenario import jet_factors, jet_words, sums_words

SEED = 59
ORBIT = 16
HALF = 1 << 13
# rows 0 to 3: +-0.5, +-1.5, just below and just above +-0.5
SPECIAL = ((0x2000, 0xE000), (0x6000, 0xA000), (0x1FFF, 0xE001), (0x2001, 0xDFFF))
# rows 4 to 7 straddle phi = 90 degrees, so cos takes both signs
ANGLES = (82.5, 87.5, 92.5, 97.5)
SECTOR_COLS = (6, 12, 18, 24)
JET_COL = 20
JET_FACTOR = 180              # a lone tower of 10 calibrates to 7


def value(code):
    return code - 0x10000 if code >> 15 else code


def rounded(total):
    return (total + HALF) >> 14 if total >= 0 else -((-total + HALF) >> 14)


def coef(x):
    return int(math.floor(abs(x) * (1 << 14) + 0.5)) * (1 if x >= 0 else -1) & 0xFFFF


def tie_search(rng, weights, sign):
    """Tower ETs of rows 4 to 7 whose weighted sum is an exact tie of the given sign."""
    draws = rng.integers(1, 512, size=(400000, len(weights)))
    totals = draws @ np.array(weights, dtype=np.int64)
    hits = np.nonzero((totals % (1 << 14) == HALF) & (np.sign(totals) == sign))[0]
    assert len(hits), sign
    return [int(e) for e in draws[hits[0]]]


def build(sc):
    cfg = sc.cfg
    rng = sc.rng
    codes = list(SPECIAL) + [(coef(math.cos(math.radians(a))), coef(math.sin(math.radians(a))))
                             for a in ANGLES]
    cos_weights = [value(c) for c, _ in codes[4:]]
    sin_weights = [value(s) for _, s in codes[4:]]

    # (core row, column, ET) of every tower, by crossing
    towers = {
        10: [(0, 9, 1)],                        # +0.5 and -0.5
        11: [(0, 9, 3)],                        # +1.5 and -1.5
        12: [(1, 15, 1)],                       # +1.5 and -1.5 again, from the row of 1.5
        13: [(1, 15, 3)],                       # +4.5 and -4.5
        14: [(2, 22, 1)],                       # 0.49994 and -0.49994 give 0
        15: [(3, 28, 1)],                       # 0.50006 and -0.50006 give 1 and -1
        16: [(0, col, 511) for col in range(cfg.halo_cols, cfg.grid_cols - cfg.halo_cols - 1)]
            + [(0, cfg.grid_cols - cfg.halo_cols - 1, 510)],  # row sum 14,307
        20: [(0, JET_COL, 10)],                 # jet of 7: 3.5 and -3.5, towers exact
    }
    for number, weights, sign in ((17, cos_weights, 1), (18, cos_weights, -1), (19, sin_weights, 1)):
        ets = tie_search(rng, weights, sign)
        towers[number] = [(4 + index, col, et) for index, (col, et) in enumerate(zip(SECTOR_COLS, ets))]
    for number, placed in towers.items():
        for row, col, et in placed:
            sc.deposit(number, row + cfg.halo_rows, col, et)

    sc.wait_lut_init()
    sc.set_sums(coefs=[c | s << 16 for c, s in codes])
    # compressed jet ET 1 reads the odd half of word 0 of the column's bin
    sc.load_lut("jet", {ieta_bin(cfg, JET_COL) << 4: jet_factors(CAL_DEFAULT, JET_FACTOR)})
    sc.commit(0)
    sc.configure(orbit_len=ORBIT)
    sc.lock()
    sc.end_after(max(towers))

    def ties_away_from_zero(model):
        ties = {"tower": set(), "jet": set()}
        for number, placed in towers.items():
            xing = model.crossing(number)
            found = sums_words(xing)
            rows = [0] * cfg.core_rows
            for row, _, et in placed:
                rows[row] += et
            exact = [sum(t * value(code[axis]) for t, code in zip(rows, codes)) for axis in (0, 1)]
            assert (found["et"], found["ex"], found["ey"]) == (
                sum(rows), rounded(exact[0]), rounded(exact[1])), number

            jets = jet_words(cfg, xing)
            jet_exact = [sum(j.cal_et * value(codes[j.phi][axis]) for j in jets) for axis in (0, 1)]
            assert (found["ht"], found["mhtx"], found["mhty"]) == (
                sum(j.cal_et for j in jets), rounded(jet_exact[0]), rounded(jet_exact[1])), number
            for kind, sums in (("tower", exact), ("jet", jet_exact)):
                for total in sums:
                    if total % (1 << 14) == HALF:
                        ties[kind].add((number, total > 0))

        # hand-worked values of the rounding rule
        def fields(number, *names):
            found = sums_words(model.crossing(number))
            return [found[name] for name in names]

        vectors = ("ex", "ey", "mhtx", "mhty")
        assert fields(10, *vectors) == [1, -1, 1, -1]
        assert fields(13, "ex", "ey") == [5, -5]
        assert fields(14, "ex", "ey") == [0, 0]
        assert fields(15, "ex", "ey") == [1, -1]
        assert fields(16, "et", "ex", "ey") == [14307, 7154, -7154]
        assert fields(20, "et", "ex", "ey", "ht", "mhtx", "mhty") == [10, 5, -5, 7, 4, -4]
        for kind in ties:
            assert {sign for _, sign in ties[kind]} == {True, False}, kind
        assert {17, 18, 19} <= {number for number, _ in ties["tower"]}

    sc.check(ties_away_from_zero)
