from dtau_model import *  # noqa: F401,F403
from dtau_model.readout_cases import decode, in_lock, link_words, quiet_readout, sent, set_ctrl

ORBIT = 16
RELOCK = 36                     # first crossing not released by the first lock


def build(sc):
    quiet_readout(sc)
    sc.random_crossings(-2, 5 * ORBIT, "sparse")
    sc.wait_lut_init()
    set_ctrl(sc)
    sc.configure(orbit_len=ORBIT, readout_ctrl=None)
    sc.lock()

    # a fragment still queued across the relock, the DAQ not ready until after it
    queued = sc.local_cycle(30)
    sc.l1a(queued)
    sc.write_before(RELOCK, REG_CTRL, 1, note="relock")
    drop = sc.release(RELOCK)
    orbit = 0
    while sc.bc0_cycle(orbit) <= drop + 2:
        orbit += 1
    lock2 = sc.bc0_cycle(orbit)
    assert lock2 - drop > 40, "no room for strobes between the relock and bc0_i"
    # unlocked: no phase, so any cycle counts; the lock cycle itself is not locked either
    between = [drop + 7, drop + 18]
    for cycle in between + [lock2]:
        sc.l1a(cycle)
    after = lock2 + CYCLES_PER_BX * 20
    sc.l1a(after)
    sc.daq.hold_low(0, lock2 + 60)
    sc.at(after + READOUT_LATENCY + 2 * FRAGMENT_WORDS + 40)
    sc.read(REG_ERR_STICKY, mask=1 << ERR_STROBE, expect=0)
    sc.read(REG_READOUT_SKIP_COUNT, expect=3)
    sc.end()

    def no_data_while_unlocked(model):
        ro = model.readout
        first = ro.record_of(queued)
        fields = decode(sent(model, first))
        assert first.lock == 1 and fields["links"] == link_words(model, in_lock(model, 1)[first.number])
        assert first.fragment.end > drop
        for cycle in between + [lock2]:
            record = ro.record_of(cycle)
            assert record.lock is None
            fields = decode(sent(model, record))
            assert fields["no_data"] and (fields["bx"], fields["orbit"]) == (0, 0)
        record = ro.record_of(after)
        assert record.lock == 2
        fields = decode(sent(model, record))
        assert fields["links"] == link_words(model, in_lock(model, 2)[record.number])
        # busy_o high from the cycle after the drop to two cycles after the new lock
        assert ro.busy_at(drop) == 0 and ro.busy_at(drop + 1) == 1
        assert ro.busy_at(lock2 + 1) == 1 and ro.busy_at(lock2 + 2) == 0
        assert [e for e in ro.strobe_errors] == []

    sc.check(no_data_while_unlocked)
