from dtau_model import *  # noqa: F401,F403
from dtau_model.scenario import jet_words, sums_summary, sums_words

SEED = 19
ORBIT = 16
PLUS, MINUS, ZERO, LOWEST = 0x4000, 0xC000, 0x0000, 0x8000
COS_CODES = (PLUS, MINUS, ZERO, LOWEST, LOWEST, PLUS, ZERO, MINUS)
SIN_CODES = (LOWEST, ZERO, PLUS, MINUS, PLUS, LOWEST, MINUS, ZERO)
CROSSINGS = range(10, 26)
HALO_TOWERS = ((2, 10, 300), (13, 20, 250), (6, 1, 400), (9, 34, 511))


def value(code):
    return code - 0x10000 if code >> 15 else code


def build(sc):
    cfg = sc.cfg
    rng = sc.rng
    assert {value(c) for c in COS_CODES} == {1 << 14, -(1 << 14), 0, -(1 << 15)}

    # one tower in every core row, with different ETs and columns
    placed = {}
    for number in CROSSINGS:
        ets = rng.choice(511, size=cfg.core_rows, replace=False) + 1
        if number == CROSSINGS[0]:
            ets[:] = 511 - rng.permutation(cfg.core_rows)
        cols = rng.integers(cfg.halo_cols, cfg.grid_cols - cfg.halo_cols, size=cfg.core_rows)
        placed[number] = [(row, int(col), int(et)) for row, (col, et) in enumerate(zip(cols, ets))]
        for row, col, et in placed[number]:
            sc.deposit(number, row + cfg.halo_rows, col, et)
        if number % 2:
            for row, col, et in HALO_TOWERS:
                sc.deposit(number, row, col, et)

    sc.wait_lut_init()
    sc.set_sums(coefs=[c | s << 16 for c, s in zip(COS_CODES, SIN_CODES)], commit=0)
    sc.configure(orbit_len=ORBIT)
    sc.lock()
    sc.end_after(CROSSINGS[-1])

    def exact_row_products(model):
        for number, towers in placed.items():
            xing = model.crossing(number)
            found = sums_words(xing)
            summary = sums_summary(xing)
            ex = sum(et * value(COS_CODES[row]) for row, _, et in towers) >> 14
            ey = sum(et * value(SIN_CODES[row]) for row, _, et in towers) >> 14
            assert (found["et"], found["ex"], found["ey"]) == (
                sum(et for _, _, et in towers), ex, ey), number

            jets = jet_words(cfg, xing)
            assert jets and all(j.cal_et for j in jets)
            mhtx = sum(j.cal_et * value(COS_CODES[j.phi]) for j in jets) >> 14
            mhty = sum(j.cal_et * value(SIN_CODES[j.phi]) for j in jets) >> 14
            assert (found["ht"], found["mhtx"], found["mhty"]) == (
                sum(j.cal_et for j in jets), mhtx, mhty), number
            assert summary["jet_count"] == summary["ht_count"] == len(jets), number

    sc.check(exact_row_products)
