from dtau_model import *  # noqa: F401,F403

SEED = 3
ORBIT = 16
MASKED = (3, 33)
STOPPED = 10
ALL_DOWN = (50, 56)


def build(sc):
    cfg = sc.cfg
    sc.random_crossings(-2, 100, "sparse", deposits=(6, 12))
    sc.stop_link(STOPPED, 20, word=5, until=30)
    for link in range(cfg.num_links):
        sc.stop_link(link, ALL_DOWN[0], until=ALL_DOWN[1])

    sc.wait_lut_init()
    mask = sum(1 << link for link in MASKED)
    sc.write(REG_LINK_MASK0, mask & 0xFFFFFFFF)
    sc.write(REG_LINK_MASK1, mask >> 32)
    sc.write(REG_EG_THR, 3)
    sc.commit(0)
    sc.configure(orbit_len=ORBIT)
    sc.lock()
    sc.end_after(96)

    def invalid_links_on_egamma(model):
        flagged = 0
        for xing in model.crossings:
            if xing.frames is None:
                continue
            header, mask, summary = xing.frames[2][0], xing.frames[2][1], xing.frames[3][8]
            invalid = cfg.num_links - sum(xing.lane_valid)
            assert summary >> 7 & 0x3F == invalid and header >> 21 & 1 == int(invalid > 0)
            assert mask == xing.frames[0][1] and xing.frames[3][0] >> 13 & 1
            for link in MASKED:
                assert not xing.lane_valid[link]
            if ALL_DOWN[0] <= xing.number < ALL_DOWN[1]:
                assert not any(xing.lane_valid) and not xing.result.eg_sent
            flagged += sum(1 for c in xing.result.eg_sent if c.q_cluster)
        assert not model.crossing(25).lane_valid[STOPPED]
        assert all(model.crossing(90).lane_valid[k] for k in range(cfg.num_links)
                   if k not in MASKED)
        assert flagged > 20, flagged

    sc.check(invalid_links_on_egamma)
