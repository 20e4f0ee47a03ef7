from dtau_model import REG_LINK_MASK0, REG_LINK_STATUS, REG_STATUS, prbs

ORBIT = 16
LANE = 14                       # leaves test and rejoins
MASKED = 15                     # under test and masked
TEST_FROM = 18
FRAMES_BACK = 46                # first link crossing with good frames again, clear of the widest skew
RESET_AT = 84


def build(sc):
    sc.random_crossings(-2, 8 * ORBIT, "sparse")
    sc.wait_lut_init()
    sc.wait(20)
    sc.configure(orbit_len=ORBIT)
    sc.write(REG_LINK_MASK0, 1 << MASKED)
    sc.commit(1)
    sc.sync()
    sc.lock()

    # both lanes under test, the masked one too
    sc.run_to(TEST_FROM - 2)
    prbs.test_write(sc, prbs.REG_LINK_TEST0, 1 << LANE | 1 << MASKED)
    first = sc.header_cycle(LANE, TEST_FROM)
    back = sc.header_cycle(LANE, FRAMES_BACK)
    sc.link_words(LANE, prbs.stream(first, back - first))
    masked_first = sc.header_cycle(MASKED, TEST_FROM)
    sc.run_to(TEST_FROM + 6)
    locked = [prbs.read_status(sc, lane) for lane in (LANE, MASKED)]

    # a relock leaves the test bits, the checkers and their counts alone
    sc.sync()
    relock_at = (sc.now - sc.link_origin) // 10 + 1
    sc.run_to(relock_at, 3)
    sc.relock()
    sc.run_to(relock_at + 3)
    after_relock = prbs.read_status(sc, LANE)
    sc.read(prbs.REG_LINK_TEST0, expect=1 << LANE | 1 << MASKED)

    # the lane leaves test before its frames come back
    sc.run_to(FRAMES_BACK - 3)
    prbs.test_write(sc, prbs.REG_LINK_TEST0, 1 << MASKED)
    sc.run_to(FRAMES_BACK + ORBIT + 10)
    sc.read(REG_LINK_STATUS + 4 * LANE)
    sc.read(REG_LINK_STATUS + 4 * MASKED)

    # reset in mid-test, with traffic and an access in the first cycle after it
    sc.run_to(RESET_AT - 4)
    prbs.test_write(sc, prbs.REG_OUT_TEST, 1 << 2)
    sc.run_to(RESET_AT, 4)
    sc.sync()
    sc.reset(5)
    after_reset = [sc.read(prbs.REG_LINK_TEST0, expect=0), sc.read(prbs.REG_OUT_TEST, expect=0)]
    after_reset += prbs.read_status(sc, MASKED)
    sc.run_to(RESET_AT + 2 * ORBIT)
    sc.read(REG_STATUS, expect=3)
    end = sc.end()
    sc.link_words(MASKED, prbs.stream(masked_first, end - masked_first, start=5000))

    def recovery(model):
        for ops in locked:
            assert prbs.decoded(ops)["state"] == prbs.LOCKED, prbs.decoded(ops)
        before, later = prbs.decoded(locked[0]), prbs.decoded(after_relock)
        assert later["state"] == prbs.LOCKED and later["words"] > before["words"]
        assert later["errors"] == 0 and later["losses"] == 0
        assert [op.data for op in after_reset[2:]] == [0, 0, 0, 0]
        frames_back = sc.release(FRAMES_BACK)
        bound = sc.release(FRAMES_BACK + ORBIT + 8)
        valid = [x.release for x in model.crossings if x.lane_valid[LANE]]
        again = min(r for r in valid if r >= frames_back)
        print(f"lane {LANE}: frames good from release {frames_back}, valid again at {again}, "
              f"bound {bound}")
        assert again <= bound
        assert not [r for r in valid if sc.release(TEST_FROM) <= r < frames_back]
        assert not any(x.lane_valid[MASKED] for x in model.crossings
                       if x.release > sc.release(ORBIT))

    sc.check(recovery)
