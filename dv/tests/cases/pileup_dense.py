import numpy as np

from dtau_model import *  # noqa: F401,F403
from dtau_model import generators
from dtau_model.frames import ieta_bin

SEED = 31
CROSSINGS = 96
NTT_THR = 10


def random_table(rng):
    table = rng.integers(0, 81, size=(8, 18))
    table[rng.random(table.shape) < 0.1] = 0
    table[rng.random(table.shape) < 0.05] = 255
    return table


def expected_grid(cfg, et, table, ntt_comp):
    out = et.copy()
    for col in range(cfg.grid_cols):
        out[:, col] = np.maximum(et[:, col] - int(table[ntt_comp, ieta_bin(cfg, col)]), 0)
    return out


def build(sc):
    cfg, rng = sc.cfg, sc.rng
    core_towers = cfg.core_rows * cfg.core_cols
    for number in range(-2, CROSSINGS + 12):
        nbin = number % 8
        ntt = core_towers if nbin == 7 else int(rng.integers(32 * nbin, 32 * nbin + 32))
        sc.towers(number, generators.dense_ntt(cfg, rng, ntt, NTT_THR))
    table = random_table(rng)
    built = OKAY if cfg.has_pileup else SLVERR

    # shadow table, read back, commit before lock
    sc.wait_lut_init()
    sc.write(REG_NTT_THR, NTT_THR)
    sc.random_luts(range(10, CROSSINGS + 10))
    writes = [sc.write(WIN_PU_SHADOW + 4 * (32 * b + i), int(table[b, i]), resp=built)
              for b in range(8) for i in range(18)]
    for b, i in ((0, 0), (3, 9), (7, 17)):
        sc.read(WIN_PU_SHADOW + 4 * (32 * b + i), resp=built,
                expect=int(table[b, i]) if cfg.has_pileup else None)
    sc.configure(orbit_len=32)
    sc.commit(0)
    sc.sync()
    sc.lock()
    sc.run_to(40)
    for b, i in ((1, 4), (6, 13)):
        sc.read(WIN_PU_ACTIVE + 4 * (32 * b + i), resp=built,
                expect=int(table[b, i]) if cfg.has_pileup else None)
    sc.end_after(CROSSINGS + 9)

    def subtraction_per_bin(model):
        assert all(op.resp == built for op in writes)
        xings = [x for x in model.crossings if 10 <= x.number < CROSSINGS + 10]
        assert all(all(x.lane_valid) and x.bank == 1 for x in xings)
        assert {x.result.ntt_comp for x in xings} == set(range(8))
        floored_halo = changed_ntt = 0
        for xing in xings:
            result = xing.result
            rows, cols = algorithm.core_range(cfg)
            core = xing.et[rows.start:rows.stop, cols.start:cols.stop]
            assert result.ntt == int(np.count_nonzero(core > NTT_THR))
            if not cfg.has_pileup:
                assert (result.grid == xing.et).all()
                continue
            grid = expected_grid(cfg, xing.et, table, result.ntt_comp)
            assert (result.grid == grid).all(), xing.number
            after = grid[rows.start:rows.stop, cols.start:cols.stop]
            changed_ntt += int(np.count_nonzero(after > NTT_THR)) != result.ntt
            halo = np.ones(grid.shape, dtype=bool)
            halo[rows.start:rows.stop, cols.start:cols.stop] = False
            floored_halo += int(np.count_nonzero(halo & (xing.et > 0) & (grid == 0)))
        if cfg.has_pileup:
            assert changed_ntt > len(xings) // 2 and floored_halo > 0
        assert sum(len(x.result.sent) for x in xings) > 4 * len(xings)

    sc.check(subtraction_per_bin)
