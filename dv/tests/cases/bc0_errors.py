from dtau_model import REG_ERR_STICKY

ORBIT = 16


def build(sc):
    sc.random_crossings(-2, 6 * ORBIT, "sparse")
    sc.configure(orbit_len=ORBIT)
    sc.lock()

    # misplaced in the second orbit
    sc.extra_bc0(sc.bc0_cycle(1) + 57)
    sc.at(sc.bc0_cycle(1) + 100)
    sc.read(REG_ERR_STICKY, expect=1)
    sc.write(REG_ERR_STICKY, 1)
    sc.read(REG_ERR_STICKY, expect=0)

    # missing in the fourth
    sc.miss_bc0(3)
    sc.at(sc.bc0_cycle(3) + 30)
    sc.read(REG_ERR_STICKY, expect=1)
    sc.write(REG_ERR_STICKY, 1)
    sc.read(REG_ERR_STICKY, expect=0)
    sc.run_to(5 * ORBIT)
    sc.end()

    def schedule_unchanged(model):
        assert all(x.lock == 1 for x in model.crossings)
        numbers = [x.number for x in model.crossings]
        assert numbers == list(range(len(numbers)))
        assert all(all(x.lane_valid) for x in model.crossings[9:])

    sc.check(schedule_unchanged)
