from dtau_model import *  # noqa: F401,F403
from dtau_model import ditau, generators
from dtau_model.ring import (Neighbours, ditau_fields, dr2_limits, lane_taus, own_taus,
                             set_region)

# Finding P of the Design review. The region above relocks in our orbit 2, so its orbit
# count runs two behind ours, and both regions then commit for orbit 8 with a new pair
# rule, the region above with new calibration and isolation words too. We swap at our
# orbit 8 and it swaps at our orbit 10. Every crossing around the bank window carries an
# isolated pair across the boundary, tight under either table, so a lane used in the
# window would add a pair.
SEED = 31
ORBIT = 16
IDS = dict(below=7, ours=8, above=9)
OLD_RULE = (0, 0, dr2_limits(1, 30))
NEW_RULE = (0, 2 << 2, dr2_limits(1, 600))     # sub-leading leg tight
RELOCK_AT = 20
COMMIT_ORBIT = 8
OURS_SWAP = COMMIT_ORBIT * ORBIT
ABOVE_SWAP = (COMMIT_ORBIT + 2) * ORBIT
LAST = ABOVE_SWAP + ORBIT
BANK_CLASS = 7
# our phi 6 and phi 1 of the region above, three columns apart so each is isolated
PAIR = [(6, 10, 200), (9, 13, 100)]
UP = 2


def build(sc):
    cfg = sc.cfg
    group = Neighbours(sc, flight=(2, 0, 1, 2))
    group.random_strips(-2, LAST + 4, "sparse", deposits=(6, 12), halo=False)
    for number in range(OURS_SWAP - ORBIT, LAST + 1):
        for region in group.regions:
            region.towers(number, generators.empty(cfg))
        group.place(number, PAIR)

    group.each(lambda s: s.wait_lut_init())
    set_region(sc, IDS["ours"], IDS["below"], IDS["above"], OLD_RULE)
    set_region(group.below, IDS["below"], 0, IDS["ours"], OLD_RULE)
    set_region(group.above, IDS["above"], IDS["ours"], 0, OLD_RULE)
    group.each(lambda s: s.commit(0))
    group.each(lambda s: s.configure(orbit_len=ORBIT))
    group.lock()

    # the region above relocks at the end of crossing RELOCK_AT
    group.above.run_to(RELOCK_AT, 3)
    group.above.relock()

    # new rule and isolation words in every shadow bank, then one commit orbit for all
    group.run_to(2)
    group.each(lambda s: s.poll(REG_LUT_STATUS, 0, mask=2, ready_by=s.release(0) + COMMIT_HOLD))
    group.above.random_luts(range(OURS_SWAP - ORBIT, LAST), entries=3)
    for region in (sc, group.above):
        for addr, value in zip((REG_DITAU_THR, REG_DITAU_WP, REG_DITAU_DR2), NEW_RULE):
            region.write(addr, value)
    group.align()
    assert sc.now < sc.release(OURS_SWAP - ORBIT), "shadow writes run into the swap orbit"
    group.each(lambda s: s.commit(COMMIT_ORBIT))

    sc.run_to(LAST + 2)
    for lane in (2, 3):
        sc.read(REG_EXCH_COUNT + 8 * lane, mask=0xFF << 24, expect=(ABOVE_SWAP - OURS_SWAP) << 24)
    sc.end_after(LAST + 3)
    group.feed()

    rules = [ditau.PairRule.from_registers(*OLD_RULE), ditau.PairRule.from_registers(*NEW_RULE)]

    def no_mixed_pair(model):
        below, above = group.models
        above_by_release = {x.release: x for x in above.crossings if x.frames is not None}
        mixed = 0
        for number in range(3 * ORBIT, LAST + 1):
            xing = model.crossing(number)
            theirs = above_by_release[xing.release]
            # the commit for orbit 0 made bank 1 active from the first crossing on
            assert xing.bank == int(number < OURS_SWAP), number
            assert theirs.bank == int(number < ABOVE_SWAP), number
            assert theirs.frames[0][0] >> 19 & 1 == theirs.bank

            fields = ditau_fields(xing)
            for lane, seen in enumerate(fields["lanes"]):
                cls = BANK_CLASS if lane >= 2 and OURS_SWAP <= number < ABOVE_SWAP else 0
                assert (seen["state"], seen["cls"], seen["used"]) == (UP, cls, int(cls == 0)), (
                    number, lane, seen)

            lanes = lane_taus(cfg, below.crossing(number)) + lane_taus(cfg, theirs)
            rule = rules[int(number >= OURS_SWAP)]
            result = ditau.pair_result(cfg, rule, own_taus(cfg, xing), lanes, fields["used"])
            assert (result.lead, result.sub, result.count, result.dr2) == (
                fields["lead"], fields["sub"], fields["count"], fields["dr2"]), number
            if fields["used"] != [1] * 4:
                mixed += int(ditau.pair_result(cfg, rule, own_taus(cfg, xing), lanes, [1] * 4)
                             != result)
        # using the lanes in the bank window would have changed the result
        assert mixed == ABOVE_SWAP - OURS_SWAP, mixed

    sc.check(no_mixed_pair)
