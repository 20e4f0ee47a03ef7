from dtau_model import *  # noqa: F401,F403
from dtau_model.readout_cases import decode, in_lock, link_words, quiet_readout, sent, set_ctrl

ORBIT = 16
FIRST = 24                      # local crossing of the first L1A


def build(sc):
    cfg = sc.cfg
    depth = cfg.payload_slots
    quiet_readout(sc)
    sc.random_crossings(-2, FIRST + depth + 4, "sparse")
    sc.wait_lut_init()
    set_ctrl(sc)
    sc.configure(orbit_len=ORBIT, readout_ctrl=None)
    sc.lock()

    # one L1A in each of Fp consecutive crossings, the last K of them after busy_o rose
    cycles = [sc.local_cycle(FIRST + i) for i in range(depth)]
    for cycle in cycles:
        sc.l1a(cycle)
    sc.at(cycles[-1] + 24 + 77 * depth)
    sc.read(REG_READOUT_STATUS, expect=(depth - 1) << 16 | (depth - 1) << 24 | 1 << 31)
    sc.read(REG_READOUT_LOSS_COUNT, expect=0)
    sc.read(REG_READOUT_L1A_COUNT, expect=depth | depth << 16)
    sc.end()

    def all_sent_back_to_back(model):
        ro = model.readout
        records = [ro.record_of(cycle) for cycle in cycles]
        fragments = [r.fragment for r in records]
        assert all(f is not None and f.data for f in fragments)
        assert [f.slot for f in fragments] == list(range(depth))
        assert fragments[0].start == cycles[0] + READOUT_LATENCY
        for before, after in zip(fragments, fragments[1:]):
            assert after.start == before.end + 1, (before.end, after.start)
        assert all(f.end - f.start == FRAGMENT_WORDS - 1 for f in fragments)

        # busy_o from the L1A that brings P to BUSY_ON, then K more L1As
        busy_on = cfg.payload_slots - cfg.busy_reaction
        rise = cycles[busy_on - 1] + 3
        assert ro.busy_at(rise - 1) == 0 and ro.busy_at(rise) == 1
        after_rise = [c for c in cycles if c >= rise]
        assert len(after_rise) == cfg.busy_reaction
        assert after_rise[-1] < rise + CYCLES_PER_BX * cfg.busy_reaction

        crossings = in_lock(model, 1)
        for record in records:
            fields = decode(sent(model, record))
            xing = crossings[record.number]
            assert fields["links"] == link_words(model, xing), record.cycle
            assert (fields["bx"], fields["orbit"]) == (xing.bx, xing.orbit)
            assert fields["event"] == records.index(record)

    sc.check(all_sent_back_to_back)
