from dtau_model import *  # noqa: F401,F403
from dtau_model import ditau
from dtau_model.ring import (FAULTS, MAX_FLIGHT, Neighbours, ditau_fields, dr2_limits,
                             lane_taus, own_taus, set_region)

SEED = 83
ORBIT = 16
IDS = dict(below=20, ours=21, above=22)
FIRST = ORBIT                   # every lane is UP from BX 9 of the first orbit
LAST = 5 * ORBIT
SWAP_ORBIT = 3
FAULT_RATE = 0.06
CLASS_OF = dict(missing=1, gap=2, early_sof=2, crc=3, id=4)
UP = 2


def random_rule(rng, lead_wp):
    low = int(rng.integers(0, 30))
    return (int(rng.integers(0, 200)), lead_wp, dr2_limits(low, low + int(rng.integers(10, 1000))))


def build(sc):
    cfg = sc.cfg
    rng = sc.rng
    flight = [int(f) for f in rng.integers(0, MAX_FLIGHT + 1, size=4)]
    group = Neighbours(sc, flight=flight)
    group.random_strips(-2, LAST + 4, "dense")

    # isolated faults, never two in a row on one lane, so no lane goes DOWN
    faults = {}
    for lane in range(4):
        for number in range(FIRST, LAST + 1):
            if rng.random() < FAULT_RATE and (lane, number - 1) not in faults:
                faults[(lane, number)] = FAULTS[int(rng.integers(0, len(FAULTS)))]
                group.fault(lane, number, faults[(lane, number)])

    # The first rule asks a random working point of our own leg, with random isolation
    # words in our first bank. The second bank keeps the default words, and a dense
    # neighbour tau is never isolated, so both rules leave the sub-leading leg free.
    rules = [random_rule(rng, int(rng.integers(1, 4))), random_rule(rng, 0)]
    group.each(lambda s: s.wait_lut_init())
    sc.random_luts(range(FIRST, SWAP_ORBIT * ORBIT), entries=4)
    set_region(sc, IDS["ours"], IDS["below"], IDS["above"], rules[0])
    set_region(group.below, IDS["below"], 0, IDS["ours"], rules[0])
    set_region(group.above, IDS["above"], IDS["ours"], 0, rules[0])
    group.each(lambda s: s.commit(0))
    group.each(lambda s: s.configure(orbit_len=ORBIT))
    group.lock()

    # A second rule from orbit 3. The neighbours commit for the same orbit, so their bank
    # bits follow ours.
    group.each(lambda s: s.poll(REG_LUT_STATUS, 0, mask=2, ready_by=s.release(0) + COMMIT_HOLD))
    for region in group.regions:
        for addr, value in zip((REG_DITAU_THR, REG_DITAU_WP, REG_DITAU_DR2), rules[1]):
            region.write(addr, value, resp=OKAY)
    group.each(lambda s: s.commit(SWAP_ORBIT))
    sc.end_after(LAST + 1)
    group.feed()

    pair_rules = [ditau.PairRule.from_registers(*rule) for rule in rules]

    def lanes_and_pairs(model):
        below, above = group.models
        pairs = neighbour_legs = 0
        for number in range(FIRST, LAST + 1):
            xing = model.crossing(number)
            fields = ditau_fields(xing)
            for lane, seen in enumerate(fields["lanes"]):
                cls = CLASS_OF.get(faults.get((lane, number)), 0)
                assert (seen["state"], seen["cls"], seen["used"]) == (UP, cls, int(cls == 0)), (
                    number, lane, seen)

            lanes = lane_taus(cfg, below.crossing(number)) + lane_taus(cfg, above.crossing(number))
            rule = pair_rules[int(number >= SWAP_ORBIT * ORBIT)]
            result = ditau.pair_result(cfg, rule, own_taus(cfg, xing), lanes, fields["used"])
            assert (result.lead, result.sub, result.count, result.dr2) == (
                fields["lead"], fields["sub"], fields["count"], fields["dr2"]), number
            pairs += result.count
            neighbour_legs += int(result.sub & 3 in (ditau.SOURCE_BELOW, ditau.SOURCE_ABOVE))
        assert len(faults) >= 8 and len(set(faults.values())) == len(FAULTS), faults
        assert pairs >= 50 and neighbour_legs >= 5, (pairs, neighbour_legs)

    sc.check(lanes_and_pairs)
