from dtau_model import REG_CTRL, REG_RELEASE_LAT, REG_STATUS

ORBIT = 16


def build(sc):
    sc.skew = [min(age, 32) for age in sc.skew]
    sc.random_crossings(-2, 4 * ORBIT + 10, "sparse")
    sc.configure(orbit_len=ORBIT)
    sc.lock()

    # relock in the middle of crossing 22 with a release latency two cycles longer
    sc.run_to(20)
    sc.write(REG_RELEASE_LAT, 66)
    sc.run_to(22, 3)
    sc.relock()
    sc.run_to(22, 16)
    sc.read(REG_STATUS, expect=0)
    sc.at(sc.release(22) + 19)
    sc.write(REG_CTRL, 1)
    sc.run_to(3 * ORBIT + 4)
    sc.read(REG_STATUS, expect=3)
    sc.end()

    def lanes_realign(model):
        first = [x.number for x in model.crossings if x.lock == 1]
        assert max(first) == 22, max(first)
        second = [x for x in model.crossings if x.lock == 2]
        assert second and second[0].release == sc.release(2 * ORBIT) + 2
        assert not any(any(x.lane_valid) for x in second[:9])
        assert all(all(x.lane_valid) for x in second[9:])

    sc.check(lanes_realign)
