import numpy as np

SEED_ROW, SEED_COL = 8, 15
# seed ET over a uniform grid: window sum 8191 + (seed - 271)
SEEDS = {12: (511, 510), 13: (271, 180), 14: (272, 180), 15: (270, 180)}


def build(sc):
    cfg = sc.cfg
    for number, (seed, level) in SEEDS.items():
        grid = np.full((cfg.grid_rows, cfg.grid_cols), level, dtype=np.int64)
        grid[SEED_ROW, SEED_COL] = seed
        sc.towers(number, grid)
    sc.wait_lut_init()
    sc.configure(orbit_len=16)
    sc.lock()
    sc.end_after(15)

    def isolation_sums(model):
        expected = {12: 8191, 13: 8191 - 271 - 180, 14: 8191, 15: 8190 - 270 - 180}
        for number, iso in expected.items():
            sent = model.crossing(number).result.sent
            assert len(sent) == 1 and sent[0].iso == iso, (number, sent)
        assert model.crossing(12).result.ntt_comp == 7

    sc.check(isolation_sums)
