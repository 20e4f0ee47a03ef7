from dtau_model import *  # noqa: F401,F403


def build(sc):
    sc.wait_lut_init()
    sc.write(WIN_CAL_SHADOW + 4 * 9, 300)
    sc.write(REG_SEED_THR, 12)

    # the configuration group refuses writes while the commit waits for orbit 2
    sc.configure(orbit_len=16)
    sc.lock()
    sc.commit(2)
    sc.write(REG_SEED_THR, 40, resp=SLVERR)
    sc.write(REG_LINK_MASK1, 1, resp=SLVERR)
    sc.write(WIN_CAL_SHADOW + 4 * 9, 100, resp=SLVERR)
    sc.write(WIN_ISO_SHADOW + 4 * 9, 100, resp=SLVERR)
    sc.write(REG_LUT_COMMIT, 3, resp=SLVERR)
    sc.read(REG_SEED_THR, expect=12)
    sc.read(REG_LUT_STATUS, expect=1 | 2)

    # after the swap and its hold the shadow bank takes writes again
    sc.run_to(2 * 16 + 8)
    sc.read(REG_LUT_STATUS, expect=1 | 4)
    sc.read(WIN_CAL_ACTIVE + 4 * 9, expect=300)
    sc.read(REG_SEED_THR, expect=0)
    sc.write(REG_SEED_THR, 40)
    sc.read(REG_SEED_THR, expect=40)
    sc.run_to(2 * 16 + 12)
    sc.end()

    def swap_at_orbit_two(model):
        for xing in model.crossings:
            assert xing.bank == (1 if xing.number >= 32 else 0)

    sc.check(swap_at_orbit_two)
