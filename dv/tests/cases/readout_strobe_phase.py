from dtau_model import *  # noqa: F401,F403
from dtau_model.lut_errors import check_irq
from dtau_model.readout_cases import decode, quiet_readout, sent, set_ctrl

ORBIT = 16


def build(sc):
    quiet_readout(sc)
    sc.random_crossings(-2, 70, "sparse")
    sc.wait_lut_init()
    set_ctrl(sc)
    sc.configure(orbit_len=ORBIT, readout_ctrl=None)
    sc.lock()
    sc.write(REG_IRQ_ENABLE, 1 << ERR_STROBE)

    sc.l1a(sc.local_cycle(20))
    # L1A and ECR in every phase but 0, one crossing each
    for phase in range(1, CYCLES_PER_BX):
        sc.l1a(sc.local_cycle(20 + phase) + phase)
        sc.ecr(sc.local_cycle(30 + phase) + phase)
    sc.l1a(sc.local_cycle(40))
    sc.at(sc.local_cycle(41))
    sc.read(REG_READOUT_EVENT, expect=2)
    sc.read(REG_READOUT_L1A_COUNT, mask=0xFFFF, expect=2)
    sc.read(REG_READOUT_STATUS, mask=1 << 31, expect=1 << 31)
    sc.read(REG_ERR_STICKY, expect=1 << ERR_STROBE)
    sc.wait(20)
    check_irq(sc, 1)
    sc.wait(10)
    sc.write(REG_ERR_STICKY, 1 << ERR_STROBE)
    sc.read(REG_ERR_STICKY, expect=0)
    sc.at(sc.local_cycle(40) + READOUT_LATENCY + FRAGMENT_WORDS + 20)
    sc.end()

    def ignored(model):
        ro = model.readout
        assert len(ro.strobe_errors) == 2 * (CYCLES_PER_BX - 1)
        assert [r.cycle for r in ro.l1as] == [sc.local_cycle(20), sc.local_cycle(40)]
        fields = [decode(sent(model, r)) for r in ro.l1as]
        assert [(f["event"], f["not_sync"]) for f in fields] == [(0, 1), (1, 1)]

    sc.check(ignored)
