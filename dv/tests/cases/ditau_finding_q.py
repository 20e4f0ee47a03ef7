from dtau_model import *  # noqa: F401,F403
from dtau_model import ditau
from dtau_model.block import AXI_READY
from dtau_model.ring import (Neighbours, ditau_fields, dr2_limits, lane_taus, own_taus,
                             set_region)

# Finding Q of the Design review. REGION_ID and EXCH_MASK are written with the handshake
# just before and just after the sampling point of crossing m, R(m) - 1, which is
# R(m - 5) + 49, while links 6 and 7 of crossing m - 5 have still to leave. The model
# takes a handshake in R(m) - 1 itself as a race, so the later writes start at R(m).
SEED = 37
ORBIT = 16
IDS = dict(below=10, ours=11, above=12)
RULE = (0, 0, dr2_limits(1, 500))
LAST = 60
# (crossing m, register, value, handshake before the sampling point)
WRITES = [
    (22, REG_REGION_ID, 33, True),
    (30, REG_REGION_ID, 44, False),
    (38, REG_EXCH_MASK, 0b0101, True),
    (46, REG_EXCH_MASK, 0b1010, False),
    (52, REG_EXCH_MASK, 0, True),
]
UP = 2


def schedule(initial):
    """Value of REGION_ID and EXCH_MASK per crossing number."""
    values = {}
    for number in range(LAST + 2):
        region_id, mask = initial
        for first, addr, value, before in WRITES:
            if number >= first + int(not before):
                if addr == REG_REGION_ID:
                    region_id = value
                else:
                    mask = value
        values[number] = (region_id, mask)
    return values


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

    # The queue is idle, so each write is taken AXI_READY cycles after its issue. A write
    # meant for crossing m is taken at R(m) - 2, the last cycle that still reaches it.
    for number, addr, value, before in WRITES:
        sc.sync()
        sc.at(sc.release(number) - 2 - AXI_READY if before else sc.release(number))
        sc.write(addr, value)
    sc.end_after(LAST + 1)
    group.feed()

    rule = ditau.PairRule.from_registers(*RULE)
    values = schedule((IDS["ours"], 0))

    def one_id_and_mask_per_crossing(model):
        below, above = group.models
        told = 0
        for number in range(ORBIT, LAST + 1):
            xing = model.crossing(number)
            region_id, mask = values[number]
            headers = [xing.frames[link][0] for link in range(8)]
            assert all(h >> 25 & 0x3F == region_id for h in headers), (number, region_id)

            fields = ditau_fields(xing)
            for lane, seen in enumerate(fields["lanes"]):
                masked = mask >> lane & 1
                assert (seen["state"], seen["cls"], seen["used"]) == (UP, 0, int(not masked)), (
                    number, lane, seen)

            lanes = lane_taus(cfg, below.crossing(number)) + lane_taus(cfg, above.crossing(number))
            result = ditau.pair_result(cfg, rule, own_taus(cfg, xing), lanes, fields["used"])
            assert (result.lead, result.sub, result.count, result.dr2) == (
                fields["lead"], fields["sub"], fields["count"], fields["dr2"]), number
            if mask:
                told += int(ditau.pair_result(cfg, rule, own_taus(cfg, xing), lanes, [1] * 4)
                            != result)
        assert told >= 5, told

    sc.check(one_id_and_mask_per_crossing)
