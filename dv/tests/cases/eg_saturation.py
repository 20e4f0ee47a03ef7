from dtau_model.algorithm import EG_NEIGHBOURS

ROW, COL = 8, 15


def ring(sc, number, earlier, later, seed=511):
    """Seed with every neighbour included: earlier neighbours must stay below the seed."""
    earlier = earlier if isinstance(earlier, list) else [earlier] * 4
    sc.deposit(number, ROW, COL, seed)
    for index, (dr, dc) in enumerate(EG_NEIGHBOURS):
        sc.deposit(number, ROW + dr, COL + dc, earlier[index] if index < 4 else later)


def build(sc):
    ring(sc, 12, 385, 511)           # exactly 4095
    ring(sc, 13, [385, 385, 385, 384], 511)    # 4094
    ring(sc, 14, [386, 385, 385, 385], 511)    # 4096, saturated
    ring(sc, 15, 510, 511)           # 4595, saturated
    # 2,911 in the 3 x 3 and four owned maxima of 500 two rows away
    ring(sc, 16, 300, 300)
    for dr in (-2, 2):
        for dc in (-1, 1):
            sc.deposit(16, ROW + dr, COL + dc, 500)

    sc.wait_lut_init()
    sc.configure(orbit_len=16)
    sc.lock()
    sc.end_after(16)

    def saturates_at_4095(model):
        ets = [[c.et for c in model.crossing(n).result.eg_sent] for n in range(12, 17)]
        assert ets == [[4095], [4094], [4095], [4095], [4095]], ets
        cand = model.crossing(16).result.eg_sent[0]
        assert cand.merged and cand.shape == 0xFF
        assert model.crossing(16).result.sent[0].raw_et == 511 + 300 + 2000

    sc.check(saturates_at_4095)
