from dtau_model import *  # noqa: F401,F403
from dtau_model.readout_cases import ctrl_word, decode, quiet_readout, sent, set_ctrl

ORBIT = 16
GAP = 1 << 31


def build(sc):
    quiet_readout(sc)
    sc.random_crossings(-2, 60, "sparse")
    sc.wait_lut_init()
    # busy_o high with one fragment queued, so that it shows the occupancy across the enable
    set_ctrl(sc, busy_on=1, busy_off=1)
    sc.configure(orbit_len=ORBIT, readout_ctrl=None)
    sc.lock()

    def at(m):
        return sc.local_cycle(m)

    for m in (20, 22, 24, 26, 28, 29):
        sc.l1a(at(m))
    sc.daq.hold_low(0, at(30))

    # cleared by a write taken in the cycle of the L1A at 22, which it applies to, and set
    # by one taken in the cycle after the L1A at 26, which it does not apply to
    sc.sync()
    sc.at(at(22) - 1)
    sc.write(REG_READOUT_CTRL, ctrl_word(sc, busy_on=1, busy_off=1, enable=False),
             taken_at=at(22))
    sc.at(at(23) + 5)
    sc.read(REG_READOUT_EVENT, expect=2 | GAP)
    sc.sync()
    sc.at(at(26))
    sc.write(REG_READOUT_CTRL, ctrl_word(sc, busy_on=1, busy_off=1), taken_at=at(26) + 1)
    sc.ecr(at(27))
    sc.at(at(27) + 5)
    sc.read(REG_READOUT_EVENT, expect=GAP)
    sc.at(at(30) + 3 * FRAGMENT_WORDS + 40)
    sc.read(REG_READOUT_SKIP_COUNT, expect=3 << 16)
    sc.read(REG_READOUT_L1A_COUNT, expect=6 | 3 << 16)
    sc.read(REG_READOUT_EVENT, expect=2)
    sc.end()

    def gap_after_skipped(model):
        ro = model.readout
        fates = [ro.record_of(at(m)).fate for m in (20, 22, 24, 26, 28, 29)]
        assert fates == ["queued", "skipped", "skipped", "skipped", "queued", "queued"], fates
        fields = [decode(sent(model, ro.record_of(at(m)))) for m in (20, 28, 29)]
        assert [f["gap"] for f in fields] == [0, 1, 0]
        assert [f["event"] for f in fields] == [0, 0, 1]
        assert all(f["links"] is not None for f in fields)
        # busy_o keeps following the queued fragments while ENABLE is 0, and falls only
        # after the last of them has left
        last = ro.record_of(at(29)).fragment.end
        assert ro.busy_at(at(20) + 2) == 0
        assert all(ro.busy_at(c) == 1 for c in range(at(20) + 3, last + 2))
        assert ro.busy_at(last + 2) == 0

    sc.check(gap_after_skipped)
