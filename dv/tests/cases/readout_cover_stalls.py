from dtau_model import *  # noqa: F401,F403
from dtau_model.readout_cases import decode, in_lock, link_words, quiet_readout, sent, set_ctrl

ORBIT = 16
EARLY = 4                       # local crossing before L1A_LAT, so its fragment has no data
LATE = 20


def build(sc):
    quiet_readout(sc)
    sc.random_crossings(-2, LATE + 4, "sparse")
    sc.wait_lut_init()
    set_ctrl(sc)
    sc.configure(orbit_len=ORBIT, readout_ctrl=None)
    sc.lock()

    # ready low in the first cycle of every word of both fragments
    plan = [(sc.local_cycle(EARLY), SHORT_FRAGMENT_WORDS), (sc.local_cycle(LATE), FRAGMENT_WORDS)]
    for cycle, words in plan:
        sc.l1a(cycle)
        sc.daq.stall_each_word(cycle + READOUT_LATENCY, words)
    sc.at(plan[-1][0] + READOUT_LATENCY + 2 * FRAGMENT_WORDS + 20)
    sc.read(REG_READOUT_L1A_COUNT, expect=2 | 2 << 16)
    sc.read(REG_READOUT_SKIP_COUNT, expect=1)
    sc.read(REG_READOUT_LOSS_COUNT, expect=0)
    sc.end()

    def every_word_waits_once(model):
        ro = model.readout
        crossings = in_lock(model, 1)
        for cycle, words in plan:
            record = ro.record_of(cycle)
            fragment = record.fragment
            assert fragment.start == cycle + READOUT_LATENCY, (cycle, fragment.start)
            assert fragment.end == fragment.start + 2 * words - 1, (cycle, fragment.end)
            held = {}
            for at, other, index in ro.port:
                if other is fragment:
                    held.setdefault(index, []).append(at)
            assert sorted(held) == list(range(words))
            for index, cycles in held.items():
                first = fragment.start + 2 * index
                assert cycles == [first, first + 1], (index, cycles)
            fields = decode(sent(model, record))
            if words == SHORT_FRAGMENT_WORDS:
                assert fields["no_data"] and (fields["bx"], fields["orbit"]) == (0, 0)
            else:
                xing = crossings[record.number]
                assert fields["links"] == link_words(model, xing)
                assert (fields["bx"], fields["orbit"]) == (xing.bx, xing.orbit)
            assert fields["event"] == plan.index((cycle, words))
        assert all(value == 0 for cycle, value in ro.busy_changes if cycle > plan[0][0])

    sc.check(every_word_waits_once)
