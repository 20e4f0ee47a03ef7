from dtau_model import *  # noqa: F401,F403
from dtau_model.block import AXI_READY
from dtau_model.readout_cases import decode, in_lock, link_words, quiet_readout, sent, set_ctrl

ORBIT = 64
FIRST = 20
SPACING = 8                     # crossings between L1As
COUNT = 48
COUNT_AT = 10                   # fragment whose end the count read meets
CLEAR_AT = 20                   # fragment whose end the marks clear meets


def build(sc):
    quiet_readout(sc)
    sc.random_crossings(-2, FIRST + SPACING * COUNT + 4, "sparse")
    sc.wait_lut_init()
    set_ctrl(sc)
    sc.configure(orbit_len=ORBIT, readout_ctrl=None)
    sc.lock()

    cycles = [sc.local_cycle(FIRST + SPACING * i) for i in range(COUNT)]
    for cycle in cycles:
        sc.l1a(cycle)

    # fragments sent, read in the cycle after the last word of fragment COUNT_AT
    end = cycles[COUNT_AT] + READOUT_LATENCY + FRAGMENT_WORDS - 1
    sc.at(end)
    sc.read(REG_READOUT_L1A_COUNT, expect=(COUNT_AT + 2) | COUNT_AT << 16)

    # marks cleared one cycle before the last word of fragment CLEAR_AT, so P and Q
    # have dropped back to 1 by the edge that sets them
    end = cycles[CLEAR_AT] + READOUT_LATENCY + FRAGMENT_WORDS - 1
    sc.at(end - 1 - AXI_READY)
    sc.write(REG_READOUT_STATUS, 0, taken_at=end - 1)
    sc.at(end + 20)
    sc.read(REG_READOUT_STATUS, expect=1 | 1 << 8 | 1 << 16 | 1 << 24 | 1 << 31)

    sc.at(cycles[-1] + READOUT_LATENCY + FRAGMENT_WORDS + 10)
    # one fragment on the port and at most one more queued behind it
    sc.read(REG_READOUT_STATUS, expect=2 << 16 | 2 << 24 | 1 << 31)
    sc.read(REG_READOUT_L1A_COUNT, expect=COUNT | COUNT << 16)
    sc.read(REG_READOUT_LOSS_COUNT, expect=0)
    sc.end()

    def sustained(model):
        ro = model.readout
        crossings = in_lock(model, 1)
        locked = model.crossing(0, 1).release - sc.latency + 2
        assert all(value == 0 for cycle, value in ro.busy_changes if cycle >= locked)
        assert ro.busy_at(locked) == 0
        for cycle in cycles:
            record = ro.record_of(cycle)
            fragment = record.fragment
            assert fragment.start == cycle + READOUT_LATENCY
            assert fragment.end == fragment.start + FRAGMENT_WORDS - 1
            assert decode(sent(model, record))["links"] == link_words(model, crossings[record.number])
        busy_port = sum(f.end - f.start + 1 for f in ro.fragments)
        span = ro.fragments[-1].end - ro.fragments[0].start + 1
        assert busy_port == COUNT * FRAGMENT_WORDS and span == (COUNT - 1) * SPACING * 10 + FRAGMENT_WORDS

    sc.check(sustained)
