from dtau_model import REG_EG_THR

EG_THR = 4


def build(sc):
    # maxima 120 and 90 two rows apart: the 90 is owned by the 120 and is no e/gamma seed
    sc.deposit(12, 6, 10, 120)
    sc.deposit(12, 8, 10, 90)
    sc.deposit(12, 7, 10, 5)
    # the same with more neighbours, one of them at the threshold
    sc.deposit(13, 6, 10, 120)
    sc.deposit(13, 8, 10, 90)
    sc.deposit(13, 7, 10, 5)
    sc.deposit(13, 5, 9, 30)
    sc.deposit(13, 6, 11, EG_THR)
    # 200, 180, 160 in one column: the 180 merges into the 200 and the 160 stays a seed
    for row, et in ((4, 200), (6, 180), (8, 160)):
        sc.deposit(14, row, 20, et)
    # two maxima owned by one seed, above and below
    sc.deposit(15, 7, 15, 300)
    sc.deposit(15, 5, 14, 100)
    sc.deposit(15, 9, 16, 150)

    sc.wait_lut_init()
    sc.write(REG_EG_THR, EG_THR)
    sc.commit(0)
    sc.configure(orbit_len=16)
    sc.lock()
    sc.end_after(15)

    def merged_towers_reach_egamma(model):
        eg = model.crossing(12).result.eg_sent
        assert [(c.row, c.col, c.et, c.shape, c.merged) for c in eg] == [(6, 10, 215, 1 << 6, True)]
        eg = model.crossing(13).result.eg_sent
        assert [(c.et, c.shape, c.merged) for c in eg] == [(245, 1 << 0 | 1 << 6, True)]
        eg = model.crossing(14).result.eg_sent
        assert [(c.row, c.et, c.merged) for c in eg] == [(4, 380, True), (8, 160, False)], eg
        eg = model.crossing(15).result.eg_sent
        assert [(c.et, c.merged) for c in eg] == [(550, True)], eg

    sc.check(merged_towers_reach_egamma)
