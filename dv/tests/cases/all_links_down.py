from dtau_model import REG_ERR_STICKY, REG_LINK_STATUS, REG_STATUS


def build(sc):
    for link in range(sc.cfg.num_links):
        sc.link_off(link)
    sc.configure(orbit_len=16)
    sc.lock()
    sc.run_to(40, 5)
    sc.read(REG_STATUS, expect=3)
    sc.read(REG_LINK_STATUS, expect=4)
    sc.read(REG_LINK_STATUS + 4 * (sc.cfg.num_links - 1), expect=4)
    sc.read(REG_ERR_STICKY, expect=1 << 5)
    sc.run_to(44)
    sc.end()

    def nothing_valid(model):
        assert model.crossings
        for xing in model.crossings:
            assert not any(xing.lane_valid) and xing.result.seeds == 0
            if xing.frames:
                assert xing.frames[1][8] >> 7 & 0x3F == 36

    sc.check(nothing_valid)
