from dtau_model import *  # noqa: F401,F403
from dtau_model.block import RESET_INSIDE
from dtau_model.readout_cases import ctrl_word, decode, quiet_readout, sent, set_ctrl

ORBIT = 16
RESET_CYCLES = 6


def build(sc):
    quiet_readout(sc)
    sc.random_crossings(-2, 40, "sparse")
    sc.wait_lut_init()
    set_ctrl(sc)
    sc.configure(orbit_len=ORBIT, readout_ctrl=None)
    sc.lock()

    # reset while a fragment waits for the DAQ in its 11th word
    first = sc.local_cycle(20)
    sc.l1a(first)
    stalled = first + READOUT_LATENCY + 10
    sc.at(stalled + 30)
    sc.stop_bc0()
    start = sc.now
    sc.daq.hold_low(stalled, start + RESET_CYCLES + 1)
    sc.l1a(start + 2)
    sc.ecr(start + 3)
    sc.reset(RESET_CYCLES)
    inside = start + RESET_CYCLES + RESET_INSIDE

    # in the first cycle out of reset an L1A, and a READOUT_CTRL write taken one cycle later,
    # too late for it
    sc.l1a(inside)
    sc.write(REG_READOUT_CTRL, ctrl_word(sc), taken_at=inside + 1)
    sc.l1a(inside + 20)
    sc.at(inside + 20 + READOUT_LATENCY + 20)
    sc.read(REG_READOUT_L1A_COUNT, expect=2 | 1 << 16)
    sc.read(REG_READOUT_SKIP_COUNT, expect=1 | 1 << 16)
    sc.read(REG_READOUT_EVENT, expect=2)
    sc.read(REG_READOUT_STATUS, expect=1 << 30 | 1 << 31 | 1 << 24)
    sc.end(10)

    def abandoned_then_fresh(model):
        ro = model.readout
        before = ro.record_of(first).fragment
        assert before.start == first + READOUT_LATENCY and before.end is None
        shown = [cycle for cycle, fragment, _ in ro.port if fragment is before]
        assert max(shown) == start - 1 and len(shown) == start - before.start
        assert ro.record_of(start + 2) is None
        skipped, queued = ro.record_of(inside), ro.record_of(inside + 20)
        assert (skipped.fate, skipped.event, skipped.not_sync) == ("skipped", 0, True)
        fields = decode(sent(model, queued))
        assert fields["no_data"] and fields["gap"] and fields["not_sync"]
        assert (fields["event"], fields["bx"], fields["orbit"]) == (1, 0, 0)
        assert all(ro.busy_at(c) == 1 for c in range(start, inside + 40))

    sc.check(abandoned_then_fresh)
