from dtau_model.algorithm import EG_NEIGHBOURS


def ring(sc, number, row, col, seed, value):
    sc.deposit(number, row, col, seed | 5 << 9 | 1 << 12)
    for dr, dc in EG_NEIGHBOURS:
        sc.deposit(number, row + dr, col + dc, value | 7 << 9 | 1 << 12)


def build(sc):
    # column 16 of a full ring is lost to a CRC error
    ring(sc, 12, 8, 15, 200, 30)
    ring(sc, 12, 5, 25, 210, 30)
    sc.inject(16, 12, "crc")
    # a large tower on a bad link would have taken the maximum from the seed
    ring(sc, 14, 8, 15, 200, 30)
    sc.deposit(14, 8, 14, 500)
    sc.inject(14, 14, "crc", word=3)
    # an invalid column two away is outside the 3 x 3 cluster
    ring(sc, 16, 8, 15, 200, 30)
    sc.inject(17, 16, "gap", word=6)
    # the invalid column holds the seed's left neighbours and a framing error
    ring(sc, 18, 9, 20, 250, 30)
    sc.inject(19, 18, "early_sof", word=4)

    sc.wait_lut_init()
    sc.configure(orbit_len=16)
    sc.lock()
    sc.end_after(19)

    def invalid_towers_flagged(model):
        eg = model.crossing(12).result.eg_sent
        assert [(c.col, c.shape, c.et, c.q_cluster) for c in eg] == [
            (25, 0xFF, 450, False), (15, 0x6B, 350, True)], eg
        eg = model.crossing(14).result.eg_sent
        assert [(c.shape, c.et, c.q_cluster, c.hoe) for c in eg] == [(0xD6, 350, True, 5)], eg
        eg = model.crossing(16).result.eg_sent
        tau = model.crossing(16).result.sent
        assert [(c.shape, c.q_cluster) for c in eg] == [(0xFF, False)] and tau[0].q_window
        eg = model.crossing(18).result.eg_sent
        assert [(c.shape, c.et, c.q_cluster) for c in eg] == [(0xD6, 400, True)], eg

    sc.check(invalid_towers_flagged)
