from dtau_model import *  # noqa: F401,F403
from dtau_model import ditau
from dtau_model.ring import (Neighbours, ditau_fields, dr2_limits, lane_taus, own_taus,
                             set_region)

# Finding O of the Design review. The region above replays crossings with live header
# fields and a good CRC, and we switch our own playback on and off with SPY_CTRL writes
# whose handshake falls on R(n) + 3.
SEED = 29
ORBIT = 16
IDS = dict(below=4, ours=5, above=6)
RULE = (0, 0, dr2_limits(1, 400))
CAPTURED = 16                   # first crossing stored, once every lane is UP
LAST = 128
ABOVE_PLAYED = range(84, 100)
OURS_PLAYED = (range(91, 95), range(107, 113))
PLAYBACK_CLASS = 6
UP = 2


def build(sc):
    cfg = sc.cfg
    spy = cfg.has_spy
    # The region above is always a full build, so it can replay in the min build too.
    group = Neighbours(sc, flight=(0, 1, 2, 1), builds=(None, "full"))
    group.random_strips(-2, LAST + 4, "sparse", deposits=(6, 12), halo=False)

    group.each(lambda s: s.wait_lut_init())
    set_region(sc, IDS["ours"], IDS["below"], IDS["above"], RULE)
    set_region(group.below, IDS["below"], 0, IDS["ours"], RULE)
    set_region(group.above, IDS["above"], IDS["ours"], 0, RULE)
    group.each(lambda s: s.commit(0))
    group.each(lambda s: s.configure(orbit_len=ORBIT))
    sc.write(REG_IRQ_ENABLE, 0)

    # both capture 64 crossings
    group.lock()
    for region in (sc, group.above):
        region.write_before(CAPTURED, REG_SPY_CTRL, SPY_ARM,
                            resp=OKAY if region.cfg.has_spy else SLVERR)
    group.above.spy_wait_done(CAPTURED)
    group.align()

    group.above.spy_playback(ABOVE_PLAYED[0])
    group.above.spy_stop(ABOVE_PLAYED[-1] + 1)
    for played in OURS_PLAYED:
        for number, value in ((played[0] - 1, SPY_PLAYBACK), (played[-1], 0)):
            # issued at R + 2 on an idle queue, so the handshake falls on R + 3
            sc.run_to(number, 2)
            sc.write(REG_SPY_CTRL, value, resp=OKAY if spy else SLVERR, note="playback")
    sc.run_to(LAST + 2)
    for lane in (2, 3):
        sc.read(REG_EXCH_COUNT + 8 * lane, mask=0xFF << 16, expect=len(ABOVE_PLAYED) << 16)
    sc.read(REG_ERR_STICKY, mask=1 << ERR_EXCH_UNUSABLE, expect=1 << ERR_EXCH_UNUSABLE)
    sc.end_after(LAST + 3)
    group.feed()

    rule = ditau.PairRule.from_registers(*RULE)
    ours_played = {n for played in OURS_PLAYED for n in played} if spy else set()

    def lanes_follow_playback(model):
        below, above = group.models
        told = 0
        for number in range(ORBIT, LAST + 1):
            xing = model.crossing(number)
            replayed = xing.playback_slot is not None
            assert replayed == (number in ours_played), number
            headers = [xing.frames[link][0] for link in range(8)]
            assert all(h >> 31 == int(replayed) for h in headers), number
            assert (above.crossing(number).frames[0][0] >> 31) == (number in ABOVE_PLAYED)

            fields = ditau_fields(xing)
            for lane, seen in enumerate(fields["lanes"]):
                cls = PLAYBACK_CLASS if lane >= 2 and number in ABOVE_PLAYED else 0
                assert (seen["state"], seen["cls"]) == (UP, cls), (number, lane, seen)
                assert seen["used"] == int(cls == 0 and not replayed), (number, lane, seen)

            # the pair result is that of the used lanes only
            lanes = lane_taus(cfg, below.crossing(number)) + lane_taus(cfg, above.crossing(number))
            result = ditau.pair_result(cfg, rule, own_taus(cfg, xing), lanes, fields["used"])
            assert (result.lead, result.sub, result.count, result.dr2) == (
                fields["lead"], fields["sub"], fields["count"], fields["dr2"]), number
            everything = ditau.pair_result(cfg, rule, own_taus(cfg, xing), lanes, [1] * 4)
            told += int(everything.count != result.count)
        assert told >= 8, told

    sc.check(lanes_follow_playback)
