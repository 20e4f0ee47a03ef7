from dtau_model import REG_ERR_STICKY, REG_LINK_STATUS, prbs

ORBIT = 16
EARLY = 5      # under test and sending the pattern from before the lock
LATE = 20      # pattern first, LINK_TEST set once it runs


def build(sc):
    sc.random_crossings(-2, 3 * ORBIT + 8, "sparse")
    sc.wait_lut_init()
    sc.wait(20)
    sc.configure(orbit_len=ORBIT)

    # early lane
    prbs.test_write(sc, prbs.REG_LINK_TEST0, 1 << EARLY)
    early_start = sc.now + 30
    sc.at(early_start + 5)
    before_lock = prbs.read_status(sc, EARLY)
    sc.sync()
    sc.lock()

    # late lane
    late_start = sc.release(ORBIT + 2)
    # set once the lane has gone DOWN on three framing errors, away from a BX 0, so
    # no counter of the lane can move around the write
    sc.run_to(ORBIT + 12)
    prbs.test_write(sc, prbs.REG_LINK_TEST0, 1 << EARLY | 1 << LATE)
    set_late = sc.now
    sc.wait(3)
    searching = prbs.read_status(sc, LATE)
    sc.run_to(2 * ORBIT + 4)
    running = [prbs.read_status(sc, lane) for lane in (EARLY, LATE)]
    sc.read(prbs.REG_LINK_TEST0)
    sc.read(REG_LINK_STATUS + 4 * EARLY)
    sc.read(REG_LINK_STATUS + 4 * LATE)
    sc.read(REG_ERR_STICKY)
    end = sc.end_after(3 * ORBIT + 2)
    sc.link_words(EARLY, prbs.stream(early_start, end - early_start))
    sc.link_words(LATE, prbs.stream(late_start, end - late_start, start=1000))

    def checks(model):
        seen = prbs.decoded(before_lock)
        assert seen["state"] == prbs.SEARCH and seen["words"] == 0, seen
        seen = prbs.decoded(searching)
        assert seen["state"] == prbs.SEARCH, seen
        for lane, ops in zip((EARLY, LATE), running):
            seen = prbs.decoded(ops)
            assert seen["state"] == prbs.LOCKED and seen["errors"] == 0, (lane, seen)
            assert seen["losses"] == 0 and seen["words"] > 0, (lane, seen)
        for xing in model.crossings:
            assert not xing.lane_valid[EARLY], xing.number
            if xing.release - 1 > set_late:
                assert not xing.lane_valid[LATE], xing.number
        assert any(x.lane_valid[LATE] for x in model.crossings if x.release < set_late)

    sc.check(checks)
