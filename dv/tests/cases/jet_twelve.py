from dtau_model import *  # noqa: F401,F403
from dtau_model.scenario import jet_summary, jet_words

SEED = 7
ROWS = (4, 9)                      # core rows 0 and 5
COLS = (4, 9, 14, 19, 24, 29)      # one seed in each group of five core columns
SHARED = (6, 6)                    # inside the windows of the four seeds around it
SHARED_ET = 10


def build(sc):
    cfg = sc.cfg
    rng = sc.rng
    seeds = [(row, col) for row in ROWS for col in COLS]

    # distinct ETs, one pair tied across rows and one tied within a row
    distinct = {spot: 100 + 20 * index for index, spot in enumerate(seeds)}
    distinct[(9, 29)] = distinct[(4, 29)]
    distinct[(4, 24)] = distinct[(4, 14)]
    # all equal, so phi and then eta decide
    equal = {spot: 77 for spot in seeds}
    # random, with a random H/E code and fine grain that jets ignore
    drawn = {spot: int(rng.integers(SHARED_ET + 1, 512)) for spot in seeds}
    contents = {12: distinct, 13: equal, 14: drawn}
    for number, ets in contents.items():
        for (row, col), et in ets.items():
            sc.deposit(number, row, col, et | int(rng.integers(0, 16)) << 9)
        sc.deposit(number, *SHARED, SHARED_ET)

    sc.wait_lut_init()
    sc.write(REG_JET_THR, SHARED_ET)
    sc.commit(0)
    sc.configure(orbit_len=16)
    sc.lock()
    sc.end_after(16)

    def twelve_in_order(model):
        for number, ets in contents.items():
            xing = model.crossing(number)
            found = jet_words(cfg, xing)
            summary = jet_summary(xing)
            assert summary["count"] == 12 and summary["overflow"] == 0
            assert summary["header_overflow"] == 0
            raw = {spot: et + SHARED_ET * int(abs(spot[0] - SHARED[0]) <= 4
                                             and abs(spot[1] - SHARED[1]) <= 4)
                   for spot, et in ets.items()}
            order = sorted(raw, key=lambda spot: (-raw[spot], spot[0], spot[1]))
            assert [(j.phi, j.eta) for j in found] == [(r - 4, c - 4) for r, c in order], number
            assert [j.cal_et for j in found] == [raw[spot] for spot in order], number
            assert [j.raw_et for j in xing.result.jet_sent] == [raw[spot] for spot in order]
            # the tau pre-sort keeps four of the six seeds of a row, which the jet header ignores
            assert xing.frames[0][0] >> 18 & 1
        assert sum(1 for spot in seeds if abs(spot[0] - 6) <= 4 and abs(spot[1] - 6) <= 4) == 4

    sc.check(twelve_in_order)
