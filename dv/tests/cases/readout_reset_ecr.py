from dtau_model import *  # noqa: F401,F403
from dtau_model.readout_cases import decode, in_lock, link_words, quiet_readout, sent, set_ctrl

ORBIT = 16


def build(sc):
    quiet_readout(sc)
    sc.random_crossings(-2, 8 * ORBIT, "sparse")
    sc.wait_lut_init()
    set_ctrl(sc)
    sc.configure(orbit_len=ORBIT, readout_ctrl=None)
    sc.lock()

    # synchronised before the reset
    sc.ecr(sc.local_cycle(18))
    for m in (20, 21):
        sc.l1a(sc.local_cycle(m))
    sc.run_to(2 * ORBIT)
    sc.reset(5)

    # configured again before the next BX 0, which locks the block
    set_ctrl(sc)
    sc.configure(orbit_len=ORBIT, readout_ctrl=None)
    orbit = 0
    while sc.bc0_cycle(orbit) <= sc.now + 2:
        orbit += 1
    origin = sc.bc0_cycle(orbit)
    before = [sc.local_cycle(m, origin) for m in (20, 21)]
    ecr = sc.local_cycle(23, origin)
    after = [sc.local_cycle(m, origin) for m in (25, 26)]
    for cycle in before + after:
        sc.l1a(cycle)
    sc.ecr(ecr)
    sc.at(before[0] + READOUT_LATENCY + 4 * FRAGMENT_WORDS + 20)
    sc.read(REG_READOUT_STATUS, mask=1 << 31, expect=0)
    sc.read(REG_READOUT_L1A_COUNT, expect=4 | 4 << 16)
    sc.end()

    def flag_until_the_first_ecr(model):
        ro = model.readout
        crossings = in_lock(model, 2)
        old = [decode(sent(model, ro.record_of(sc.local_cycle(m)))) for m in (20, 21)]
        assert [(f["event"], f["not_sync"]) for f in old] == [(0, 0), (1, 0)]
        fields = [decode(sent(model, ro.record_of(c))) for c in before + after]
        assert [(f["event"], f["not_sync"]) for f in fields] == [(0, 1), (1, 1), (0, 0), (1, 0)]
        for cycle, f in zip(before + after, fields):
            record = ro.record_of(cycle)
            assert record.lock == 2 and f["links"] == link_words(model, crossings[record.number])

    sc.check(flag_until_the_first_ecr)
