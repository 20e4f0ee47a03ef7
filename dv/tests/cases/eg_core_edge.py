from dtau_model import REG_EG_THR
from dtau_model.algorithm import EG_NEIGHBOURS

EG_THR = 10


def around(sc, number, row, col, seed, neighbours, hoe=0, fine_grain=0):
    sc.deposit(number, row, col, seed | hoe << 9 | fine_grain << 12)
    for index, (dr, dc) in enumerate(EG_NEIGHBOURS):
        sc.deposit(number, row + dr, col + dc, neighbours[index] | (7 - index % 8) << 9)


def build(sc):
    cfg = sc.cfg
    top, bottom = cfg.halo_rows, cfg.grid_rows - cfg.halo_rows - 1
    left, right = cfg.halo_cols, cfg.grid_cols - cfg.halo_cols - 1
    every = [11, 12, 13, 14, 15, 16, 17, 18]
    # the four core corners, every neighbour above the threshold, halo ones included
    around(sc, 12, top, left, 200, every, hoe=7, fine_grain=1)
    around(sc, 12, bottom, right, 210, every, hoe=1)
    around(sc, 13, top, right, 220, every, hoe=3, fine_grain=1)
    around(sc, 13, bottom, left, 230, every)
    # edges: halo neighbours only, core neighbours at the threshold
    around(sc, 14, top, 15, 150, [40, 41, 42, EG_THR, EG_THR, EG_THR, EG_THR, EG_THR])
    around(sc, 14, bottom, 20, 160, [EG_THR] * 5 + [43, 44, 45])
    around(sc, 15, 8, left, 170, [46, EG_THR, EG_THR, 47, EG_THR, 48, EG_THR, EG_THR])
    around(sc, 15, 8, right, 180, [EG_THR, EG_THR, 49, EG_THR, 50, EG_THR, EG_THR, 51])
    # a halo maximum owned by a core seed adds its ET
    sc.deposit(16, top, 10, 300)
    sc.deposit(16, top - 2, 11, 120)
    # halo maxima outside the core are no seeds, even when large
    sc.deposit(17, 1, 20, 400)
    sc.deposit(17, 8, 2, 400)

    sc.wait_lut_init()
    sc.write(REG_EG_THR, EG_THR)
    sc.commit(0)
    sc.configure(orbit_len=16)
    sc.lock()
    sc.end_after(17)

    def halo_neighbours_count(model):
        eg = model.crossing(12).result.eg_sent
        assert sorted((c.phi, c.eta, c.et, c.shape, c.hoe, c.fine_grain) for c in eg) == [
            (0, 0, 200 + sum(every), 0xFF, 7, True), (7, 27, 210 + sum(every), 0xFF, 1, False)]
        eg = model.crossing(14).result.eg_sent
        assert sorted((c.phi, c.shape) for c in eg) == [(0, 0x07), (7, 0xE0)]
        eg = model.crossing(15).result.eg_sent
        assert sorted((c.eta, c.shape) for c in eg) == [(0, 0x29), (27, 0x94)]
        eg = model.crossing(16).result.eg_sent
        assert [(c.et, c.merged) for c in eg] == [(420, True)]
        assert not model.crossing(17).result.eg_sent

    sc.check(halo_neighbours_count)
