from dtau_model import *  # noqa: F401,F403
from dtau_model import ditau, generators
from dtau_model.ring import (NUM_REGIONS, ditau_fields, dr2_limits, lane_source, lane_taus,
                             own_taus, set_region)

SEED = 41
ORBIT = 16
RULE = (20, 0, dr2_limits(1, 100))
FIRST = ORBIT
LAST = 3 * ORBIT
COLUMNS = (6, 18, 30)           # one boundary each, too far apart in eta to pair
# crossing -> leg ETs below and above every boundary, at phi -2 and +1 around it
CRAFTED = {20: (100, 60), 21: (60, 100), 36: (90, 90), 37: (150, 30)}


def region_id(region):
    return region + 1


def build(ring):
    cfg = ring.cfg
    core = cfg.core_rows
    ring.random_strips(-2, LAST + 4, "sparse", deposits=(6, 12), halo=False)
    for number, (lower, upper) in CRAFTED.items():
        for region in range(NUM_REGIONS):
            ring[region].towers(number, generators.empty(cfg))
        for boundary, col in enumerate(COLUMNS):
            edge = (boundary + 1) * core
            ring.place(number, [(edge - 2, col, lower), ((edge + 1) % (NUM_REGIONS * core), col, upper)])

    ring.each(lambda sc: sc.wait_lut_init())
    for region in range(NUM_REGIONS):
        set_region(ring[region], region_id(region), region_id(lane_source(region, 0)),
                   region_id(lane_source(region, 2)), RULE)
    ring.each(lambda sc: sc.commit(0))
    ring.each(lambda sc: sc.configure(orbit_len=ORBIT))
    ring.lock()
    ring.end_after(LAST + 1)

    rule = ditau.PairRule.from_registers(*RULE)

    def qualifying(models, region, number):
        xing = models[region].crossing(number)
        lanes = []
        for lane in (0, 2):
            lanes += lane_taus(cfg, models[lane_source(region, lane)].crossing(number))
        used = ditau_fields(xing)["used"]
        own = own_taus(cfg, xing)
        pairs = ditau.qualifying_pairs(cfg, rule, own, lanes, used)
        sources = {ditau.SOURCE_OWN: region, ditau.SOURCE_BELOW: lane_source(region, 0),
                   ditau.SOURCE_ABOVE: lane_source(region, 2)}
        return own, used, {((region, a.word), (sources[b.source], b.word)) for a, b in pairs}

    def once_per_ring(models):
        crossing_pairs = 0
        for number in range(FIRST, LAST + 1):
            found = []
            for region in range(NUM_REGIONS):
                own, used, pairs = qualifying(models, region, number)
                assert used == [1] * 4, (number, region, used)
                fields = ditau_fields(models[region].crossing(number))
                result = ditau.pair_result(cfg, rule, own, [
                    *lane_taus(cfg, models[lane_source(region, 0)].crossing(number)),
                    *lane_taus(cfg, models[lane_source(region, 2)].crossing(number))], used)
                assert fields["count"] == len(pairs) == result.count, (number, region)
                assert (fields["lead"], fields["sub"]) == (result.lead, result.sub)
                found += list(pairs)
            assert len(found) == len(set(found)), (number, found)
            across = [p for p in found if p[0][0] != p[1][0]]
            crossing_pairs += len(across)
            if number in CRAFTED:
                # equal ETs go to the lower relative phi, the leg below the boundary
                lower, upper = CRAFTED[number]
                below_leads = lower >= upper
                expected = sorted((b, (b + 1) % NUM_REGIONS) if below_leads else ((b + 1) % NUM_REGIONS, b)
                                  for b in range(NUM_REGIONS))
                assert sorted((p[0][0], p[1][0]) for p in found) == expected, (number, found)
        assert crossing_pairs >= 2 * NUM_REGIONS * 2, crossing_pairs

    ring.check(once_per_ring)
