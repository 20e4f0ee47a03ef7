from dtau_model import *  # noqa: F401,F403
from dtau_model import ditau
from dtau_model.block import AXI_READY
from dtau_model.ring import (Neighbours, ditau_fields, dr2_limits, lane_taus, own_taus,
                             set_region)

# Finding Q of the Design review. The tag of crossing m takes REGION_ID and EXCH_MASK as
# held in R(m) - 1, which is R(m - 5) + 49, while links 6 and 7 of crossing m - 5 have
# still to leave. Each write has its handshake in R(m) - 2, the last cycle that reaches
# crossing m, or in R(m) - 1, the first that reaches only m + 1.
SEED = 37
ORBIT = 16
IDS = dict(below=10, ours=11, above=12)
RULE = (0, 0, dr2_limits(1, 500))
LAST = 60
# (crossing m, register, value, handshake cycle relative to R(m))
WRITES = [
    (22, REG_REGION_ID, 33, -2),
    (27, REG_REGION_ID, 44, -1),
    (33, REG_EXCH_MASK, 0b0101, -2),
    (39, REG_EXCH_MASK, 0b1010, -1),
    (45, REG_EXCH_MASK, 0b0011, -2),
    (51, REG_EXCH_MASK, 0, -1),
]
UP = 2


def first_crossing(sc, handshake):
    """First crossing whose tag holds a write taken in cycle handshake."""
    number = 0
    while sc.release(number) - 2 < handshake:
        number += 1
    return number


def build(sc):
    cfg = sc.cfg
    group = Neighbours(sc, flight=(0, 2, 1, 0))
    group.random_strips(-2, LAST + 4, "sparse", deposits=(6, 12), halo=False)

    group.each(lambda s: s.wait_lut_init())
    set_region(sc, IDS["ours"], IDS["below"], IDS["above"], RULE)
    set_region(group.below, IDS["below"], 0, IDS["ours"], RULE)
    set_region(group.above, IDS["above"], IDS["ours"], 0, RULE)
    group.each(lambda s: s.commit(0))
    group.each(lambda s: s.configure(orbit_len=ORBIT))
    group.lock()

    # Each write is issued on an idle queue, so it is taken AXI_READY cycles later. The
    # model and the testbench both fail the case if the handshake lands elsewhere.
    changes = []
    for number, addr, value, offset in WRITES:
        handshake = sc.release(number) + offset
        sc.sync()
        sc.at(handshake - AXI_READY)
        sc.write(addr, value, taken_at=handshake)
        changes.append((first_crossing(sc, handshake), addr, value))
    assert [first for first, _, _ in changes] == [
        number + int(offset == -1) for number, _, _, offset in WRITES]
    sc.end_after(LAST + 1)
    group.feed()

    rule = ditau.PairRule.from_registers(*RULE)
    values = {}
    region_id, mask = IDS["ours"], 0
    for number in range(LAST + 2):
        for first, addr, value in changes:
            if first == number and addr == REG_REGION_ID:
                region_id = value
            elif first == number:
                mask = value
        values[number] = (region_id, mask)

    def one_id_and_mask_per_crossing(model):
        below, above = group.models

        def result(number, mask):
            xing = model.crossing(number)
            lanes = lane_taus(cfg, below.crossing(number)) + lane_taus(cfg, above.crossing(number))
            used = [int(not mask >> lane & 1) for lane in range(4)]
            return ditau.pair_result(cfg, rule, own_taus(cfg, xing), lanes, used)

        # every crossing
        for number in range(ORBIT, LAST + 1):
            xing = model.crossing(number)
            assert xing.release == sc.release(number), number
            region_id, mask = values[number]
            headers = [xing.frames[link][0] for link in range(8)]
            assert all(h >> 25 & 0x3F == region_id for h in headers), (number, region_id)

            fields = ditau_fields(xing)
            for lane, seen in enumerate(fields["lanes"]):
                masked = mask >> lane & 1
                assert (seen["state"], seen["cls"], seen["used"]) == (UP, 0, int(not masked)), (
                    number, lane, seen)

            expected = result(number, mask)
            assert (expected.lead, expected.sub, expected.count, expected.dr2) == (
                fields["lead"], fields["sub"], fields["count"], fields["dr2"]), number

        # both sides of every change
        for first, addr, value in changes:
            before, after = values[first - 1], values[first]
            assert before != after, first
            if addr == REG_EXCH_MASK:
                for number in (first - 1, first):
                    assert result(number, before[1]) != result(number, after[1]), (
                        "mask change not visible in the pair result", first, number)

    sc.check(one_id_and_mask_per_crossing)
