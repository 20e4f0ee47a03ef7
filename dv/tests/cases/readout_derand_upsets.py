from dtau_model import *  # noqa: F401,F403
from dtau_model.lut_errors import check_irq
from dtau_model.readout import DERANDOMIZER, derand_address
from dtau_model.readout_cases import decode, in_lock, link_words, quiet_readout, sent, set_ctrl

ORBIT = 16
FIRST = 40
HELD = 300                      # cycles the DAQ holds ready low after the first L1A
# payload slot of each fragment, in L1A order, and its upsets (row, link, code bits).
# Rows 0 and 1 may already sit in the sender while word 0 waits, so rows 2 to 4 are hit.
PLAN = [
    [(3, 5, [30])],             # corrected
    [(4, 7, [3, 5])],           # the last pair sent, data bits 0 and 1 of word 8
    [(2, 0, [12]), (2, 1, [6, 7])],
]


def build(sc):
    cfg = sc.cfg
    quiet_readout(sc)
    sc.random_crossings(-2, FIRST + 40, "sparse")
    sc.wait_lut_init()
    set_ctrl(sc)
    sc.configure(orbit_len=ORBIT, readout_ctrl=None)
    sc.lock()
    sc.write(REG_IRQ_ENABLE, 1 << ERR_READOUT_DED)

    cycles = [sc.local_cycle(FIRST + i) for i in range(len(PLAN))]
    for slot, (cycle, upsets) in enumerate(zip(cycles, PLAN)):
        sc.l1a(cycle)
        for row, link, bits in upsets:
            sc.ram_upset(DERANDOMIZER, derand_address(cfg, row, slot), link, bits, cycle=cycle + 60)
    ready = cycles[0] + HELD
    sc.daq.hold_low(0, ready - 1)
    sc.at(ready + len(PLAN) * FRAGMENT_WORDS + 20)
    sc.read(REG_READOUT_ECC_COUNT, expect=2 | 2 << 16)
    sc.read(REG_ERR_STICKY, expect=1 << ERR_READOUT_DED)
    sc.wait(20)
    check_irq(sc, 1)
    sc.end(20)

    def corrected_and_sent_as_stored(model):
        ro = model.readout
        crossings = in_lock(model, 1)
        found = []
        for slot, cycle in enumerate(cycles):
            record = ro.record_of(cycle)
            assert record.fragment.slot == slot
            fields = decode(sent(model, record))
            found.append((fields, link_words(model, crossings[record.number])))
        fields, links = found[0]
        assert fields["links"] == links and (fields["corrected"], fields["uncorrectable"]) == (1, 0)
        fields, links = found[1]
        links[7][8] ^= 3
        assert fields["links"] == links and (fields["corrected"], fields["uncorrectable"]) == (0, 1)
        fields, links = found[2]
        # code bits 6 and 7 of link 1, row 2, are data bits 2 and 3 of word 4
        links[1][4] ^= 3 << 2
        assert fields["links"] == links and (fields["corrected"], fields["uncorrectable"]) == (1, 1)

    sc.check(corrected_and_sent_as_stored)
