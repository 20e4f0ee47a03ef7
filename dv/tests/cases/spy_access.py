from dtau_model import *  # noqa: F401,F403

ORBIT = 16
PLAYED = 14


def refused_pair(sc, x, refused):
    """A window read and write that must get SLVERR without waiting for the RAM."""
    refused.append(sc.read(spy_addr(x, 5, 3), resp=SLVERR, within=AXI_REFUSED_DONE))
    refused.append(sc.write(spy_addr(x, 6, 2), 0xDEADBEEF, resp=SLVERR, within=AXI_REFUSED_DONE))


def build(sc):
    cfg = sc.cfg
    spy = cfg.has_spy
    ctrl = OKAY if spy else SLVERR
    refused, control = [], []
    sc.random_crossings(-2, 4 * ORBIT, "sparse")
    sc.wait_lut_init()
    sc.configure(orbit_len=ORBIT)

    # capture armed before lock
    control.append(sc.spy_arm())
    sc.read(REG_SPY_CTRL, resp=ctrl, expect=SPY_ARM | SPY_BUSY if spy else None)
    refused_pair(sc, 0, refused)
    refused.append(sc.read(spy_valid_addr(63), resp=SLVERR, within=AXI_REFUSED_DONE))
    sc.sync()
    sc.lock()

    # capture running, with the refused SPY_CTRL writes
    sc.run_to(20, 4)
    refused_pair(sc, 40, refused)
    refused.append(sc.write(REG_SPY_CTRL, SPY_PLAYBACK, resp=SLVERR))
    refused.append(sc.write(REG_SPY_CTRL, SPY_ARM | SPY_PLAYBACK, resp=SLVERR))
    sc.read(REG_SPY_CTRL, resp=ctrl, expect=SPY_ARM | SPY_BUSY if spy else None)
    if spy:
        sc.spy_wait_done(0)
    else:
        sc.run_to(66)
    sc.read(REG_SPY_CTRL, resp=ctrl, expect=SPY_DONE if spy else None)
    served = [sc.write(spy_addr(7, 35, 7), 0x12345678), sc.read(spy_addr(7, 35, 7)),
              sc.write(spy_valid_addr(7, high=True), 0xFFFFFFFF), sc.read(spy_valid_addr(7, high=True))]

    # playback on, then off
    sc.sync()
    start = (sc.now - sc.release(0)) // 10 + 2
    control.append(sc.spy_playback(start))
    sc.run_to(start + 3, 4)
    refused_pair(sc, 7, refused)
    refused.append(sc.write(REG_SPY_CTRL, SPY_ARM, resp=SLVERR))
    sc.read(REG_SPY_CTRL, resp=ctrl, expect=SPY_PLAYBACK | SPY_DONE | SPY_BUSY if spy else None)
    control.append(sc.write(REG_SPY_CTRL, SPY_PLAYBACK))
    control.append(sc.spy_stop(start + PLAYED))
    sc.run_to(start + PLAYED + 3)
    sc.read(REG_SPY_CTRL, resp=ctrl, expect=SPY_DONE if spy else None)
    served.append(sc.read(spy_addr(7, 35, 7)))

    # cancel: the crossings already stored stay, CAPTURE_DONE stays 0
    sc.sync()
    again = (sc.now - sc.release(0)) // 10 + 2
    control.append(sc.spy_arm(again))
    control.append(sc.write_before(again + 5, REG_SPY_CTRL, 0, note="cancel"))
    sc.run_to(again + 7)
    sc.read(REG_SPY_CTRL, resp=ctrl, expect=0 if spy else None)
    served += [sc.read(spy_addr(2, 0, 0)), sc.read(spy_addr(7, 35, 7))]

    # the last refused access bounds the end of the run
    sc.sync()
    control.append(sc.spy_arm((sc.now - sc.release(0)) // 10 + 2))
    refused_pair(sc, 1, refused)
    sc.end()

    def refused_at_once(model):
        assert all(op.resp == SLVERR for op in refused)
        assert all(op.resp == ctrl for op in control)
        if not spy:
            assert all(op.resp == SLVERR for op in served)
            return
        assert all(op.resp == OKAY for op in served)
        reads = [op.seen for op in served if op.kind == "R"]
        assert reads[:3] + reads[4:] == [0x12345678, 0xF, 0x12345678, 0x12345678]
        assert reads[3] == model.crossing(again + 2).lane_payload[0][0]
        captures = [(x.number, x.spy_slot) for x in model.crossings if x.spy_slot is not None]
        assert captures[:SPY_CROSSINGS] == [(n, n) for n in range(SPY_CROSSINGS)]
        assert captures[SPY_CROSSINGS:] == [(again + n, n) for n in range(5)]
        played = [(x.number, x.playback_slot) for x in model.crossings if x.playback_slot is not None]
        assert played == [(start + n, n) for n in range(PLAYED)]

    sc.check(refused_at_once)
