import numpy as np

from dtau_model import *  # noqa: F401,F403
from dtau_model.scenario import jet_factors, jet_summary, jet_words

SEED = 11
HALF = 4
SEED_ROW = 8
LARGE_COL = 18     # |ieta| bin 0, factor 1023 on every word it uses
SMALL_COL = 22     # |ieta| bin 4, factor 50 on the word of the largest jet
# The greatest raw ET a jet can reach. Every tower of the window at 511 would make the
# earlier ones equal to the seed, which then is no seed, so those 40 stay at 510.
GREATEST = 40 * 510 + 41 * 511
# raw ET -> calibrated ET with factor 1023: just below, exactly at and just above 8191
EDGES = {2049: 8187, 2050: 8191, 2051: 8191}


def greatest_jet(cfg, col):
    grid = np.full((cfg.grid_rows, cfg.grid_cols), 511, dtype=np.int64)
    grid[SEED_ROW - HALF:SEED_ROW, col - HALF:col + HALF + 1] = 510
    grid[SEED_ROW, col - HALF:col] = 510
    return grid


def build(sc):
    cfg = sc.cfg
    sc.towers(12, np.full((cfg.grid_rows, cfg.grid_cols), 511, dtype=np.int64))
    sc.towers(13, greatest_jet(cfg, LARGE_COL))
    sc.towers(14, greatest_jet(cfg, SMALL_COL))
    for number, raw in zip((15, 16, 17), EDGES):
        for col in (LARGE_COL, LARGE_COL + 1):
            sc.deposit(number, SEED_ROW, col, 511)
            sc.deposit(number, SEED_ROW + 1, col, 511)
        sc.deposit(number, SEED_ROW + 2, LARGE_COL, raw - 4 * 511)

    # bin 0: even half of word 14 (2000 to 2399) and odd half of word 15 (4000 and above)
    sc.wait_lut_init()
    sc.load_lut("jet", {14: jet_factors(1023, 1), 15: jet_factors(1, 1023),
                        4 << 4 | 15: jet_factors(1, 50)})
    sc.commit(0)
    sc.configure(orbit_len=16)
    sc.lock()
    sc.end_after(18)

    def exact_raw_and_saturated_calibration(model):
        plateau = model.crossing(12)
        assert jet_summary(plateau)["count"] == 0 and not jet_words(cfg, plateau)
        for number, col, cal in ((13, LARGE_COL, 8191), (14, SMALL_COL, GREATEST * 50 >> 8)):
            xing = model.crossing(number)
            assert jet_summary(xing)["count"] == 1
            assert [(j.phi, j.eta, j.cal_et) for j in jet_words(cfg, xing)] == [
                (SEED_ROW - cfg.halo_rows, col - cfg.halo_cols, cal)], number
            assert [j.raw_et for j in xing.result.jet_sent] == [GREATEST]
        assert GREATEST * 50 >> 8 == 8076
        for number, (raw, cal) in zip((15, 16, 17), EDGES.items()):
            xing = model.crossing(number)
            assert [j.raw_et for j in xing.result.jet_sent] == [raw]
            assert [j.cal_et for j in jet_words(cfg, xing)] == [cal], number

    sc.check(exact_raw_and_saturated_calibration)
