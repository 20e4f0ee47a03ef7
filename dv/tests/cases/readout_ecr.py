from dtau_model import *  # noqa: F401,F403
from dtau_model.readout_cases import decode, quiet_readout, sent, set_ctrl

ORBIT = 16
NOT_SYNC = 1 << 31


def build(sc):
    quiet_readout(sc)
    sc.random_crossings(-2, 60, "sparse")
    sc.wait_lut_init()
    set_ctrl(sc)
    sc.configure(orbit_len=ORBIT, readout_ctrl=None)
    sc.lock()

    def at(m):
        return sc.local_cycle(m)

    sc.l1a(at(20))
    sc.l1a(at(21))
    sc.at(at(22))
    sc.read(REG_READOUT_EVENT, expect=2)
    sc.read(REG_READOUT_STATUS, mask=NOT_SYNC, expect=NOT_SYNC)
    # an ECR alone
    sc.ecr(at(24))
    sc.at(at(25) - 5)
    sc.read(REG_READOUT_EVENT, expect=0)
    sc.read(REG_READOUT_STATUS, mask=NOT_SYNC, expect=0)
    sc.l1a(at(27))
    sc.l1a(at(28))
    # an ECR in the cycle of an L1A applies first
    sc.ecr(at(30))
    sc.l1a(at(30))
    sc.l1a(at(31))
    sc.at(at(32))
    sc.read(REG_READOUT_EVENT, expect=2)
    sc.read(REG_READOUT_L1A_COUNT, mask=0xFFFF, expect=6)
    sc.at(at(31) + READOUT_LATENCY + 5 * FRAGMENT_WORDS)
    sc.end()

    def event_numbers(model):
        ro = model.readout
        fields = [decode(sent(model, ro.record_of(at(m)))) for m in (20, 21, 27, 28, 30, 31)]
        assert [f["event"] for f in fields] == [0, 1, 0, 1, 0, 1]
        assert [f["not_sync"] for f in fields] == [1, 1, 0, 0, 0, 0]
        assert all(f["links"] is not None and not f["gap"] for f in fields)

    sc.check(event_numbers)
