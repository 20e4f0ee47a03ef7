from dtau_model import *  # noqa: F401,F403
from dtau_model import ditau
from dtau_model.ring import (Neighbours, ditau_fields, dr2_limits, lane_taus, own_taus,
                             set_region)

# Finding N of the Design review, seen from the upper region of the boundary, which would
# report the false pair. Phi counts from our first core row, so the region below has S on
# its phi 7 (our -1), and M and X sit on our phi 1 and 3 (its grid rows 13 and 15).
ORBIT = 16
IDS = dict(below=1, ours=2, above=3)
THR = 60
DR2 = dr2_limits(1, 100)
LEGS = {
    12: [(-1, 10, 40), (1, 10, 30), (3, 10, 50)],      # dphi 4, deta 0
    13: [(-1, 10, 40), (1, 11, 30), (3, 12, 50)],      # the limit form, dphi 4, deta 2
}
REPEAT = ORBIT                                          # the same two crossings one orbit later


def build(sc):
    cfg = sc.cfg
    group = Neighbours(sc, flight=(1, 2, 0, 0))
    for number, towers in LEGS.items():
        group.place(number, towers)
        group.place(number + REPEAT, towers)

    group.each(lambda s: s.wait_lut_init())
    set_region(sc, IDS["ours"], IDS["below"], IDS["above"], (THR, 0, DR2))
    set_region(group.below, IDS["below"], 0, IDS["ours"], (THR, 0, DR2))
    set_region(group.above, IDS["above"], IDS["ours"], 0, (THR, 0, DR2))
    group.each(lambda s: s.commit(0))
    group.each(lambda s: s.configure(orbit_len=ORBIT))
    group.lock()
    sc.end_after(max(LEGS) + REPEAT + 1)
    group.feed()

    rule = ditau.PairRule.from_registers(THR, 0, DR2)

    def no_pair_across(model):
        below = group.models[0]
        for number in sorted(LEGS) + [n + REPEAT for n in LEGS]:
            ours, theirs = model.crossing(number), below.crossing(number)
            mine = own_taus(cfg, ours)
            legs_below = lane_taus(cfg, theirs)
            x = ditau.Leg(mine[0], ditau.SOURCE_OWN, -1, 0,
                          ditau.relative_phi(cfg, mine[0], ditau.SOURCE_OWN))
            s = ditau.Leg(legs_below[0][0], ditau.SOURCE_BELOW, 0, 0,
                          ditau.relative_phi(cfg, legs_below[0][0], ditau.SOURCE_BELOW))

            # the regions see one merged leg each, 80 here and 70 below
            assert [w for w in mine if w] == [mine[0]] and x.et == 80 and x.word >> 7 & 1, number
            assert [w for lane in legs_below for w in lane if w] == [s.word], number
            assert s.et == 70 and s.word >> 7 & 1, number
            deta, dphi, dr2 = ditau.pair_dr2(x, s)
            assert dphi == 4 and deta in (0, 2) and 1 <= dr2 <= 100, (number, deta, dphi)

            # without the rule for two merged legs the pair would qualify
            plain = ditau.qualifies(rule, x, ditau.Leg(s.word & ~(1 << 7), s.source, 0, 0, s.rel_phi))
            assert plain, number

            # lanes 0 and 1 are used and carry S, and no pair is reported
            fields = ditau_fields(ours)
            assert fields["used"] == [1, 1, 1, 1], (number, fields["lanes"])
            assert (fields["count"], fields["lead"], fields["sub"], fields["dr2"]) == (0, 0, 0, 0)

            # our taus on the lanes of the region below give no pair there either
            result = ditau.pair_result(cfg, rule, own_taus(cfg, theirs),
                                       [[0] * (cfg.num_out // 2)] * 2 + lane_taus(cfg, ours),
                                       [0, 0, 1, 1])
            assert result == ditau.NO_PAIR, (number, result)

    sc.check(no_pair_across)
