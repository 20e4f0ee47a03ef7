from dtau_model import *  # noqa: F401,F403
from dtau_model.lut_errors import check_irq
from dtau_model.readout import LATENCY_BUFFER, buffer_address
from dtau_model.readout_cases import decode, in_lock, link_words, quiet_readout, sent, set_ctrl

ORBIT = 16
LAT = 30
# local crossing of each L1A, and the upsets planted in the row of its crossing
# (row, link, code bits, cycles after the crossing's release)
PLAN = {
    50: [(1, 2, [17], 100)],                      # one corrected pair
    52: [(4, 7, [3, 5], 100)],                    # the last pair sent, data bits 0 and 1
    54: [(0, 0, [0], 120), (4, 7, [0, 9], 110)],  # parity bit alone, parity and data bit 4
    56: [(2, 3, [40, 41], 40)],                   # before the crossing's own write
}
SECDED_DATA_BIT = {3: 0, 5: 1, 9: 4}              # code position of a data bit of word 8


def build(sc):
    cfg = sc.cfg
    quiet_readout(sc)
    sc.random_crossings(-2, 64, "sparse")
    sc.wait_lut_init()
    set_ctrl(sc, l1a_lat=LAT)
    sc.configure(orbit_len=ORBIT, readout_ctrl=None)
    sc.lock()
    sc.write(REG_IRQ_ENABLE, 1 << ERR_READOUT_DED)

    for m, upsets in PLAN.items():
        number = m - LAT
        sc.l1a(sc.local_cycle(m))
        for row, link, bits, after in upsets:
            sc.ram_upset(LATENCY_BUFFER, buffer_address(cfg, row, number), link, bits,
                         cycle=sc.release(number) + after)
    last = sc.local_cycle(min(PLAN)) + READOUT_LATENCY + len(PLAN) * FRAGMENT_WORDS + 20
    sc.at(last)
    sc.read(REG_READOUT_ECC_COUNT, expect=2 | 2 << 16)
    sc.read(REG_ERR_STICKY, expect=1 << ERR_READOUT_DED)
    sc.wait(20)
    check_irq(sc, 1)
    sc.write(REG_READOUT_ECC_COUNT, 0)
    sc.read(REG_READOUT_ECC_COUNT, expect=0)
    sc.end(20)

    def pairs_as_stored(model):
        ro = model.readout
        crossings = in_lock(model, 1)
        seen = {}
        for m in PLAN:
            record = ro.record_of(sc.local_cycle(m))
            fields = decode(sent(model, record))
            links = link_words(model, crossings[m - LAT])
            seen[m] = (fields, links)
        fields, links = seen[50]
        assert fields["links"] == links and (fields["corrected"], fields["uncorrectable"]) == (1, 0)
        fields, links = seen[52]
        links[7][8] ^= 3
        assert fields["links"] == links and (fields["corrected"], fields["uncorrectable"]) == (0, 1)
        fields, links = seen[54]
        links[7][8] ^= 1 << SECDED_DATA_BIT[9]
        assert fields["links"] == links and (fields["corrected"], fields["uncorrectable"]) == (1, 1)
        fields, links = seen[56]
        assert fields["links"] == links and (fields["corrected"], fields["uncorrectable"]) == (0, 0)

    sc.check(pairs_as_stored)
