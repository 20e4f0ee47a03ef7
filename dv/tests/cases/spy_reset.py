from dtau_model import *  # noqa: F401,F403

SEED = 47
ORBIT = 16
FIRST = 12
CUT = 30                 # capture cut by reset in this crossing
PLAYED = 6               # crossings replayed before the second reset


def crossing_after(sc, margin=2):
    sc.sync()
    return (sc.now - sc.release(0)) // 10 + margin


def reset_and_relock(sc):
    """Resets, keeps bc0_i away until the LUT init pass is surely done, and restores ORBIT_LEN."""
    sc.reset(4)
    sc.hold_bc0(sc.now + INIT_MAX_CYCLES + 10)
    access = sc.read(REG_SPY_CTRL, resp=OKAY if sc.cfg.has_spy else SLVERR,
                     expect=0 if sc.cfg.has_spy else None)
    sc.write(REG_ORBIT_LEN, ORBIT)
    return access


def build(sc):
    cfg = sc.cfg
    spy = cfg.has_spy
    ctrl = OKAY if spy else SLVERR
    sc.random_crossings(-2, 1200, "sparse", deposits=(0, 6))
    sc.wait_lut_init()
    sc.configure(orbit_len=ORBIT)
    sc.lock()

    # reset in mid-capture, an access in the first cycle after it
    sc.spy_arm(FIRST)
    sc.run_to(CUT, 5)
    first_access = reset_and_relock(sc)
    kept = sc.read(spy_addr(3, 9, 2), resp=ctrl)
    sc.wait_lut_init()

    # full capture after the relock, then reset in mid-playback
    start = crossing_after(sc, 12)
    sc.spy_arm(start)
    if spy:
        sc.spy_wait_done(start)
    play = crossing_after(sc)
    sc.spy_playback(play)
    sc.run_to(play + PLAYED - 1, 5)
    second_access = reset_and_relock(sc)
    window_write = sc.write(spy_addr(4, 1, 1), 0x00320064, resp=ctrl)
    sc.read(spy_addr(4, 1, 1), resp=ctrl, expect=0x00320064 if spy else None)
    sc.wait_lut_init()
    after = crossing_after(sc, 3 * ORBIT)
    sc.run_to(after)
    sc.read(REG_STATUS, expect=3)
    sc.end_after(after + 2)

    def idle_after_reset(model):
        assert first_access.resp == ctrl and second_access.resp == ctrl
        assert window_write.resp == ctrl
        locks = {}
        for xing in model.crossings:
            locks.setdefault(xing.lock, []).append(xing)
        assert sorted(locks) == [1, 2, 3]
        assert all(x.playback_slot is None and x.spy_slot is None for x in locks[3])
        assert len(locks[3]) > 2 * ORBIT and all(all(x.lane_valid) for x in locks[3][9:])
        if not spy:
            assert all(x.spy_slot is None and x.playback_slot is None for x in model.crossings)
            return
        cut = [x.spy_slot for x in locks[1] if x.spy_slot is not None]
        assert cut == list(range(CUT - FIRST + 1))
        assert kept.mask == 0xFFFFFFFF and kept.seen == model.crossing(FIRST + 3).lane_payload[9][2]
        played = [x.playback_slot for x in locks[2] if x.playback_slot is not None]
        assert played == list(range(PLAYED))

    sc.check(idle_after_reset)
