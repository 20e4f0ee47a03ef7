from dtau_model import REG_DROP_COUNT, REG_ERR_STICKY, REG_IRQ_ENABLE, REG_LINK_STATUS

ORBIT = 16


def build(sc):
    sc.set_skew(5, 3)
    sc.random_crossings(-2, 3 * ORBIT, "sparse", deposits=(0, 4), halo=False)
    sc.towers(18, [[0] * sc.cfg.grid_cols] * sc.cfg.grid_rows)
    for col in (9, 13, 17, 21, 25):
        sc.deposit(18, 6, col, 40 + col)
    sc.configure(orbit_len=ORBIT)
    sc.lock()

    # one cause per sticky bit
    sc.inject(1, 12, "crc", word=3, bit=20)
    sc.inject(2, 13, "gap", word=6)
    sc.inject(3, 14, "id")
    sc.inject(4, 15, "bx")
    sc.slip(5, 14, 1)
    sc.slip(5, 18, -1)
    sc.extra_bc0(sc.bc0_cycle(1) + 33)

    sc.run_to(26)
    sc.read(REG_ERR_STICKY, expect=0x17F)
    sc.read(REG_DROP_COUNT, expect=1)
    sc.write(REG_IRQ_ENABLE, 0x1FF)
    sc.read(REG_IRQ_ENABLE, expect=0x1FF)
    sc.write(REG_ERR_STICKY, 0x0FF)
    sc.read(REG_ERR_STICKY, expect=0x100)
    sc.write(REG_ERR_STICKY, 0x100)
    sc.read(REG_ERR_STICKY, expect=0)
    sc.read(REG_LINK_STATUS + 4 * 1, expect=2 | 1 << 4)
    sc.write(REG_LINK_STATUS + 4 * 1, 0)
    sc.read(REG_LINK_STATUS + 4 * 1, expect=2)
    sc.read(REG_LINK_STATUS + 4 * 3, expect=2 | 1 << 28)
    sc.end()

    def one_crossing_each(model):
        assert not model.crossing(12).lane_valid[1] and model.crossing(13).lane_valid[1]
        assert model.crossing(16).lane_class[5] is None

    sc.check(one_crossing_each)
