import numpy as np

from dtau_model import *  # noqa: F401,F403
from dtau_model import generators
from dtau_model.frames import ieta_bin

SEED = 37
ORBIT = 16
NTT_THR = 12


def load_table(sc, table, resp):
    return [sc.write(WIN_PU_SHADOW + 4 * (32 * b + i), int(table[b, i]), resp=resp)
            for b in range(8) for i in range(18)]


def build(sc):
    cfg, rng = sc.cfg, sc.rng
    built = OKAY if cfg.has_pileup else SLVERR
    first = rng.integers(0, 120, size=(8, 18))
    second = (first + rng.integers(20, 120, size=first.shape)) % 256

    # first table active from crossing 0
    sc.wait_lut_init()
    sc.write(REG_NTT_THR, NTT_THR)
    writes = load_table(sc, first, built)
    sc.configure(orbit_len=ORBIT)
    sc.commit(0)
    sc.sync()
    sc.lock()

    # second table into the shadow bank under traffic, then a commit at a later orbit
    sc.run_to(12)
    writes += load_table(sc, second, built)
    sc.sync()
    swap_orbit = (sc.now - sc.release(0)) // (10 * ORBIT) + 2
    swap = swap_orbit * ORBIT
    sc.commit(swap_orbit)
    refused = sc.write(WIN_PU_SHADOW + 4 * 5, 1, resp=SLVERR)
    for number in range(-2, swap + 3 * ORBIT):
        grid = generators.empty(cfg)
        if number >= swap - 2 * ORBIT:
            nbin = int(rng.integers(0, 8))
            ntt = cfg.core_rows * cfg.core_cols if nbin == 7 else int(rng.integers(32 * nbin,
                                                                                    32 * nbin + 32))
            grid = generators.dense_ntt(cfg, rng, ntt, NTT_THR)
        sc.towers(number, grid)
    sc.run_to(swap + 8)
    sc.read(REG_LUT_STATUS, mask=0x6, expect=0)
    for b, i in ((2, 3), (7, 17)):
        sc.read(WIN_PU_ACTIVE + 4 * (32 * b + i), resp=built,
                expect=int(second[b, i]) if cfg.has_pileup else None)
        sc.read(WIN_PU_SHADOW + 4 * (32 * b + i), resp=built,
                expect=int(first[b, i]) if cfg.has_pileup else None)
    sc.end_after(swap + 2 * ORBIT)

    def one_bank_per_crossing(model):
        assert all(op.resp == built for op in writes) and refused.resp == SLVERR
        tables = {1: first, 0: second}
        xings = [x for x in model.crossings if swap - 2 * ORBIT <= x.number < swap + 2 * ORBIT]
        assert all(all(x.lane_valid) for x in xings)
        telling = 0
        for xing in xings:
            assert xing.bank == (0 if xing.number >= swap else 1)
            if not cfg.has_pileup:
                assert (xing.result.grid == xing.et).all()
                continue
            grids = {}
            for bank, table in tables.items():
                row = [int(table[xing.result.ntt_comp, ieta_bin(cfg, c)]) for c in range(cfg.grid_cols)]
                grids[bank] = np.maximum(xing.et - np.array(row), 0)
            assert (xing.result.grid == grids[xing.bank]).all(), xing.number
            telling += not (grids[0] == grids[1]).all()
        assert telling == len(xings) or not cfg.has_pileup

    sc.check(one_bank_per_crossing)
