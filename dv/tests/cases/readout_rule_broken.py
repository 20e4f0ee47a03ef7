from dtau_model import *  # noqa: F401,F403
from dtau_model.lut_errors import check_irq
from dtau_model.readout_cases import decode, quiet_readout, sent, set_ctrl

ORBIT = 16
FIRST = 20


def build(sc):
    cfg = sc.cfg
    quiet_readout(sc)
    sc.random_crossings(-2, FIRST + 120, "sparse")
    sc.wait_lut_init()
    set_ctrl(sc)
    sc.configure(orbit_len=ORBIT, readout_ctrl=None)
    sc.lock()
    sc.write(REG_IRQ_ENABLE, 1 << ERR_L1A_LOST)

    # Fd + 1 L1As in a row whatever busy_o says, with the DAQ not ready: Fp with data,
    # the rest truncated up to Fd, and the last one lost
    count = cfg.descriptors + 1
    cycles = [sc.local_cycle(FIRST + i) for i in range(count)]
    for cycle in cycles:
        sc.l1a(cycle)
    held = cycles[-1] + 20
    sc.daq.hold_low(0, held)
    sc.at(cycles[-1] + 10)
    sc.read(REG_READOUT_EVENT, expect=count | 1 << 31)
    sc.read(REG_READOUT_LOSS_COUNT, expect=(cfg.descriptors - cfg.payload_slots) | 1 << 16)
    sc.read(REG_ERR_STICKY, expect=1 << ERR_L1A_LOST)
    lost_irq = sc.now + 20
    sc.at(lost_irq)
    check_irq(sc, 1)

    # two L1As once the queue has drained: the gap flag on the first only
    drained = held + cfg.payload_slots * FRAGMENT_WORDS + cfg.descriptors * 5 + 100
    after = [sc.local_cycle((drained - sc.bc0_origin) // CYCLES_PER_BX + i) for i in (0, 1)]
    for cycle in after:
        sc.l1a(cycle)
    sc.at(after[-1] + 10)
    sc.read(REG_READOUT_EVENT, expect=count + 2)
    sc.write(REG_ERR_STICKY, 1 << ERR_L1A_LOST)
    sc.read(REG_ERR_STICKY, expect=0)
    sc.at(after[-1] + 2 * FRAGMENT_WORDS + 40)
    sc.end()

    def truncated_lost_and_gap(model):
        ro = model.readout
        fates = [ro.record_of(c).fate for c in cycles]
        assert fates == ["queued"] * cfg.descriptors + ["lost"], fates
        kinds = [decode(sent(model, ro.record_of(c))) for c in cycles[:-1]]
        assert all(k["links"] is not None for k in kinds[:cfg.payload_slots])
        assert all(k["truncated"] and not k["no_data"] and k["links"] is None
                   for k in kinds[cfg.payload_slots:])
        assert not any(k["gap"] for k in kinds)
        assert [k["event"] for k in kinds] == list(range(count - 1))
        first, second = (decode(sent(model, ro.record_of(c))) for c in after)
        assert first["gap"] and not second["gap"]
        assert (first["event"], second["event"]) == (count, count + 1)
        assert first["links"] is not None and second["links"] is not None
        assert ro.busy_at(cycles[cfg.payload_slots - cfg.busy_reaction - 1] + 3) == 1

    sc.check(truncated_lost_and_gap)
