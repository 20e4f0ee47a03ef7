from dtau_model import REG_ID, REG_LINK_STATUS, REG_ORBIT_LEN, REG_STATUS

ORBIT = 16


def build(sc):
    sc.random_crossings(-2, 6 * ORBIT, "sparse")
    sc.configure(orbit_len=ORBIT)
    sc.lock()
    sc.run_to(15, 4)
    sc.reset(5)

    # accesses from the first cycle after reset
    sc.write(REG_ORBIT_LEN, ORBIT)
    sc.wait(1)
    sc.read(REG_ID, expect=0x44544155)
    sc.read(REG_ORBIT_LEN, expect=ORBIT)
    sc.read(REG_STATUS, expect=0)
    sc.read(REG_LINK_STATUS + 4 * 3, expect=0)
    sc.run_to(4 * ORBIT + 10)
    sc.read(REG_STATUS, expect=3)
    sc.end()

    def relocked_after_reset(model):
        first = [x for x in model.crossings if x.lock == 1]
        second = [x for x in model.crossings if x.lock == 2]
        assert first[-1].number == 15
        assert second and second[0].release == sc.release(2 * ORBIT)
        assert all(all(x.lane_valid) for x in second[9:])

    sc.check(relocked_after_reset)
