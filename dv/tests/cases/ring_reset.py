from dtau_model import *  # noqa: F401,F403
from dtau_model import ditau
from dtau_model.ring import (NUM_REGIONS, ditau_fields, lane_source, lane_taus, own_taus,
                             set_region)

# Region 1 is held in reset early in orbit 3 and locks again at the BX 0 of orbit 4. The
# other regions keep the pair rule of reset, so no commit is needed after it.
SEED = 43
ORBIT = 16
HELD = 1
RESET_AT = 3 * ORBIT + 2
RESET_CYCLES = 30
BACK = 4 * ORBIT
LAST = 6 * ORBIT
DOWN, ALIGNING, UP = 0, 1, 2


def region_id(region):
    return region + 1


def setup(sc, region):
    set_region(sc, region_id(region), region_id(lane_source(region, 0)),
               region_id(lane_source(region, 2)))


def build(ring):
    cfg = ring.cfg
    ring.random_strips(-2, LAST + 4, "sparse", deposits=(6, 12), halo=False)
    ring.each(lambda sc: sc.wait_lut_init())
    for region in range(NUM_REGIONS):
        setup(ring[region], region)
    ring.each(lambda sc: sc.configure(orbit_len=ORBIT))
    ring.lock()

    # ORBIT_LEN and the IDs are back before the next bc0_i locks the region again
    held = ring[HELD]
    held.run_to(RESET_AT)
    held.reset(RESET_CYCLES)
    # READOUT_CTRL is left at reset, since one more write would come after bc0_i
    held.configure(orbit_len=ORBIT, readout_ctrl=None)
    setup(held, HELD)
    assert held.sync() < ring.release(BACK) - held.latency, "region not configured before bc0_i"
    ring.end_after(LAST + 1)

    rule = ditau.RESET_RULE

    def others_keep_triggering(models):
        facing = {lane_source(HELD, 0): (2, 3), lane_source(HELD, 2): (0, 1)}
        for region, lanes_to_held in facing.items():
            model = models[region]
            states = []
            for number in range(ORBIT, LAST + 1):
                xing = model.crossing(number)
                fields = ditau_fields(xing)
                states.append([fields["lanes"][lane]["state"] for lane in lanes_to_held])
                for lane, seen in enumerate(fields["lanes"]):
                    if lane not in lanes_to_held:
                        assert (seen["state"], seen["used"]) == (UP, 1), (region, number, lane)

                # pairs with the lanes that are used, own pairs all along
                lanes = [None] * 4
                for lane in range(4):
                    source = models[lane_source(region, lane)]
                    match = [x for x in source.crossings if x.release == xing.release and x.frames]
                    lanes[lane] = lane_taus(cfg, match[0])[lane % 2] if match else [0] * (cfg.num_out // 2)
                result = ditau.pair_result(cfg, rule, own_taus(cfg, xing), lanes, fields["used"])
                assert (result.count, result.lead, result.sub) == (
                    fields["count"], fields["lead"], fields["sub"]), (region, number)

            # UP, DOWN within four crossings of the reset, ALIGNING from BX 0, UP from BX 9
            by_number = dict(zip(range(ORBIT, LAST + 1), states))
            assert by_number[RESET_AT - 6] == [UP, UP], (region, by_number[RESET_AT - 6])
            assert by_number[BACK - 1] == [DOWN, DOWN], (region, by_number[BACK - 1])
            assert by_number[BACK] == [ALIGNING, ALIGNING], (region, by_number[BACK])
            assert by_number[BACK + 9] == [UP, UP], (region, by_number[BACK + 9])
            assert by_number[LAST] == [UP, UP]

        # the region held in reset is back with its lanes and reports again
        again = [x for x in models[HELD].crossings if x.release >= ring.release(BACK) and x.frames]
        assert again and again[0].bx == 0
        assert all(f["state"] == UP for f in ditau_fields(again[-1])["lanes"])

    ring.check(others_keep_triggering)
