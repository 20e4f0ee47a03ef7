from dtau_model import *  # noqa: F401,F403
from dtau_model import ditau
from dtau_model.ring import (Neighbours, ditau_fields, dr2_limits, lane_taus, own_taus,
                             set_region)

SEED = 71
ORBIT = 16
ROUNDS = 4
IDS = dict(below=13, ours=14, above=15)
FIRST_RULE = (0, 0, dr2_limits(0, 1023))


def random_rule(rng):
    low = int(rng.integers(0, 40))
    return (int(rng.integers(0, 120)), int(rng.integers(0, 16)),
            dr2_limits(low, low + int(rng.integers(20, 600))))


def build(sc):
    cfg = sc.cfg
    rng = sc.rng
    group = Neighbours(sc, flight=(1, 0, 2, 1))
    group.random_strips(-2, (ROUNDS + 2) * 3 * ORBIT, "sparse", deposits=(8, 14), halo=False)

    group.each(lambda s: s.wait_lut_init())
    set_region(sc, IDS["ours"], IDS["below"], IDS["above"], FIRST_RULE)
    set_region(group.below, IDS["below"], 0, IDS["ours"], FIRST_RULE)
    set_region(group.above, IDS["above"], IDS["ours"], 0, FIRST_RULE)
    group.each(lambda s: s.commit(0))
    group.each(lambda s: s.configure(orbit_len=ORBIT))
    group.lock()
    sc.poll(REG_LUT_STATUS, 0, mask=2, ready_by=sc.release(0) + COMMIT_HOLD)

    rules = [FIRST_RULE]
    swaps = []
    first_writes = []
    for _ in range(ROUNDS):
        # The first write follows the end of the last commit at once and must be taken.
        rule = random_rule(rng)
        first_writes.append(sc.write(REG_DITAU_DR2, rule[2], resp=OKAY))
        sc.write(REG_DITAU_THR, rule[0], resp=OKAY)
        sc.write(REG_DITAU_WP, rule[1], resp=OKAY)

        # commit at an orbit ahead, away from every BX 0 release
        now = sc.sync()
        if not 6 <= (now - sc.release(0)) % (CYCLES_PER_BX * ORBIT) < CYCLES_PER_BX * ORBIT - 12:
            now = sc.wait(20)
        orbit = (now - sc.release(0)) // (CYCLES_PER_BX * ORBIT) + 1 + int(rng.integers(0, 2))
        if sc.release(orbit * ORBIT) - now < 30:
            orbit += 1
        sc.commit(orbit)
        swaps.append(orbit * ORBIT)

        # The neighbours commit for the same orbit, so their bank bits follow ours. Their
        # pair rules do not reach our link 7 and stay as they are.
        for region in (group.below, group.above):
            region.poll(REG_LUT_STATUS, 0, mask=2, ready_by=region.now)
            region.write(REG_LUT_COMMIT, orbit, resp=OKAY)
        rules.append(rule)

        # refused while pending, then polled until done
        sc.write(REG_DITAU_THR, 0xFFF, resp=SLVERR)
        sc.write(REG_LUT_COMMIT, orbit + 1, resp=SLVERR)
        sc.poll(REG_LUT_STATUS, 0, mask=2, ready_by=sc.release(swaps[-1]) + COMMIT_HOLD)
        sc.sync()
    # the shadow bank holds the retired rule once the last commit is done
    sc.read(REG_DITAU_DR2, expect=rules[-2][2])
    sc.end_after(swaps[-1] + ORBIT + 1)
    group.feed()

    pair_rules = [ditau.PairRule.from_registers(*rule) for rule in rules]

    def one_rule_per_crossing(model):
        below, above = group.models
        period = 0
        checked = told = 0
        for xing in model.crossings:
            if not ORBIT <= xing.number <= swaps[-1] + ORBIT or xing.frames is None:
                continue
            while period < len(swaps) and xing.number >= swaps[period]:
                period += 1
            assert xing.bank == (period + 1) % 2, xing.number   # commit 0 took the first BX 0
            fields = ditau_fields(xing)
            assert fields["used"] == [1] * 4, (xing.number, fields["lanes"])
            lanes = (lane_taus(cfg, below.crossing(xing.number))
                     + lane_taus(cfg, above.crossing(xing.number)))
            mine = own_taus(cfg, xing)
            result = ditau.pair_result(cfg, pair_rules[period], mine, lanes, fields["used"])
            assert (result.lead, result.sub, result.count, result.dr2) == (
                fields["lead"], fields["sub"], fields["count"], fields["dr2"]), xing.number
            if period:
                checked += 1
                told += int(ditau.pair_result(cfg, pair_rules[period - 1], mine, lanes, [1] * 4)
                            != result)
        assert period == len(swaps)
        assert checked > 80 and told > checked // 4, (told, checked)

        # The last crossing of each retiring bank would change with the values written into
        # that bank right after the commit, had it read them.
        late_told = 0
        for swap, late in zip(swaps, pair_rules[2:]):
            xing = model.crossing(swap - 1)
            lanes = lane_taus(cfg, below.crossing(swap - 1)) + lane_taus(cfg, above.crossing(swap - 1))
            old = pair_rules[swaps.index(swap)]
            late_told += int(ditau.pair_result(cfg, late, own_taus(cfg, xing), lanes, [1] * 4)
                             != ditau.pair_result(cfg, old, own_taus(cfg, xing), lanes, [1] * 4))
        assert late_told >= 1, late_told
        assert all(op.resp == OKAY for op in first_writes)

    sc.check(one_rule_per_crossing)
