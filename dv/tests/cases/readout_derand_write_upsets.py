from dtau_model import *  # noqa: F401,F403
from dtau_model import secded
from dtau_model.config import PAIR_DATA_BITS
from dtau_model.lut_errors import check_irq
from dtau_model.readout import READOUT_ROWS, derand_address
from dtau_model.readout_cases import decode, in_lock, link_words, quiet_readout, sent, set_ctrl

ORBIT = 16
FIRST = 40
SPACING = 10                    # crossings between L1As
COUNT = 18                      # fragments, so payload slots 0 and 1 are taken twice
STALLED = 6                     # the DAQ stalls from this fragment's word 0 for a while
STALL = 330
LATE = 1000                     # window end of a row whose slot is not taken again
PARITY = 0                      # overall parity bit of the code


def data_bit(index):
    return secded.data_positions(PAIR_DATA_BITS)[index]


# upsets of each fragment, in L1A order: (row, link, code bits), one bit corrected and
# two sent as stored, in every row
PLAN = {
    0: [(0, 0, [data_bit(5)])],
    1: [(0, 5, [data_bit(0), data_bit(40)])],
    2: [(1, 3, [data_bit(33)]), (2, 6, [data_bit(2), 64])],
    3: [(1, 1, [data_bit(10), data_bit(11)]), (2, 7, [PARITY])],
    4: [(3, 2, [data_bit(31)]), (4, 7, [data_bit(0), data_bit(1)])],
    5: [(3, 4, [data_bit(63), 1]), (4, 0, [data_bit(17)])],
    7: [(4, 3, [data_bit(40)])],                 # in the zero half of word 8's pair
    8: [(2, 4, [data_bit(20), data_bit(21)]), (2, 5, [data_bit(20)])],
    9: [(row, 6, [data_bit(7)]) for row in range(READOUT_ROWS)],
    16: [(0, 0, [data_bit(5), data_bit(6)])],    # slot 0 again, after fragment 0's single
    17: [(4, 1, [data_bit(9)])],
}


def build(sc):
    cfg = sc.cfg
    quiet_readout(sc)
    sc.random_crossings(-2, FIRST + SPACING * COUNT, "sparse")
    sc.wait_lut_init()
    set_ctrl(sc)
    sc.configure(orbit_len=ORBIT, readout_ctrl=None)
    sc.lock()
    sc.write(REG_IRQ_ENABLE, 1 << ERR_READOUT_DED)

    # one L1A every SPACING crossings, slots in turn
    cycles = [sc.local_cycle(FIRST + SPACING * i) for i in range(COUNT)]
    for cycle in cycles:
        sc.l1a(cycle)
    stall = cycles[STALLED] + READOUT_LATENCY
    sc.daq.hold_low(stall, stall + STALL)

    # each window runs from the L1A to the next L1A of the same slot
    for index, upsets in PLAN.items():
        slot = index % cfg.payload_slots
        reuse = index + cfg.payload_slots
        first = cycles[index]
        last = cycles[reuse] + 1 if reuse < COUNT else first + LATE
        for row, link, bits in upsets:
            sc.ram_write_upset(derand_address(cfg, row, slot), link, bits, first, last)

    singles = sum(len(bits) == 1 for upsets in PLAN.values() for _, _, bits in upsets)
    doubles = sum(len(bits) == 2 for upsets in PLAN.values() for _, _, bits in upsets)
    sc.at(cycles[-1] + LATE + 20)
    sc.read(REG_READOUT_ECC_COUNT, expect=singles | doubles << 16)
    sc.read(REG_READOUT_LOSS_COUNT, expect=0)
    sc.read(REG_ERR_STICKY, expect=1 << ERR_READOUT_DED)
    sc.wait(20)
    check_irq(sc, 1)
    sc.end(20)

    def corrected_and_sent_as_stored(model):
        ro = model.readout
        crossings = in_lock(model, 1)
        positions = secded.data_positions(PAIR_DATA_BITS)
        assert ro.fragments[STALLED].start <= stall < ro.fragments[STALLED].end
        for index, cycle in enumerate(cycles):
            record = ro.record_of(cycle)
            assert record.fragment.slot == index % cfg.payload_slots
            fields = decode(sent(model, record))
            links = link_words(model, crossings[record.number])
            upsets = PLAN.get(index, [])
            for row, link, bits in upsets:
                if len(bits) == 1:
                    continue
                for bit in bits:
                    if bit not in positions:
                        continue
                    data = positions.index(bit)
                    links[link][2 * row + data // 32] ^= 1 << data % 32
            assert fields["links"] == links, index
            flags = (int(any(len(b) == 1 for _, _, b in upsets)),
                     int(any(len(b) == 2 for _, _, b in upsets)))
            assert (fields["corrected"], fields["uncorrectable"]) == flags, (index, flags)

    sc.check(corrected_and_sent_as_stored)
