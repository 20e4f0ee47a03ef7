from dtau_model import *  # noqa: F401,F403
from dtau_model import exchange as ex
from dtau_model.ditau import SOURCE_ABOVE, SOURCE_BELOW, tau_word
from dtau_model.lut_errors import check_irq

ORBIT = 16
IDS = dict(below=50, ours=51, above=52)
OURS = (7, 10, 100)             # core phi, eta, ET
# One tau per lane, each in reach of ours, keys falling from lane 0 to lane 1:
# below (70) at relative phi -4, above (60, 55) and below again (50).
LANE_TAUS = {
    0: tau_word(70, 10, 4),     # deta 0, dphi 11, DR2 121
    2: tau_word(60, 20, 2),     # deta 10, dphi 3, DR2 109
    3: tau_word(55, 13, 0),     # deta 3, dphi 1, DR2 10
    1: tau_word(50, 5, 7),      # deta 5, dphi 8, DR2 89
}
DR2 = {0: 121, 2: 109, 3: 10, 1: 89}
# (first crossing, EXCH_MASK, expected best sub-leading lane, count)
MASKS = [(0, 0, 0, 4), (20, 0x1, 2, 3), (28, 0x5, 3, 2), (36, 0xF, None, 0), (44, 0, 0, 4)]
CRC_ON_MASKED = range(37, 41)   # lane 3 goes DOWN while masked
BANK_ON_MASKED = 22             # lane 0, masked
PLAYBACK_UNMASKED = 24          # lane 1, not masked
LANE3_BACK = 3 * ORBIT + ALIGN_GOOD_FRAMES
LAST = LANE3_BACK + 8


def build(sc):
    cfg = sc.cfg
    pairs = cfg.num_out // 2
    below = sc.neighbour("below", region_id=IDS["below"], flight=(0, 1))
    above = sc.neighbour("above", region_id=IDS["above"], flight=(2, 0))
    for number in range(-2, LAST + 4):
        sc.deposit(number, OURS[0] + cfg.halo_rows, OURS[1] + cfg.halo_cols, OURS[2])
        below.taus(number, [LANE_TAUS[0]] + [0] * (pairs - 1) + [LANE_TAUS[1]])
        above.taus(number, [LANE_TAUS[2]] + [0] * (pairs - 1) + [LANE_TAUS[3]])
    for number in CRC_ON_MASKED:
        sc.exch_fault(3, number, "crc", word=4, bit=17)
    sc.exch_fault(0, BANK_ON_MASKED, "bank")
    sc.exch_fault(1, PLAYBACK_UNMASKED, "playback")

    sc.write(REG_REGION_ID, IDS["ours"])
    sc.write(REG_EXCH_ID, IDS["below"] | IDS["above"] << 8)
    sc.write(REG_IRQ_ENABLE, 0xFE00)
    sc.configure(orbit_len=ORBIT)
    sc.lock()
    for first, mask, _, _ in MASKS[1:]:
        sc.write_before(first, REG_EXCH_MASK, mask)
        sc.read(REG_EXCH_MASK, expect=mask)

    sc.run_to(LAST - 2)
    sc.read(ex.status_reg(3), expect=ex.UP | 4 << 8)
    sc.read(ex.count_reg(0), expect=1 << 24)
    sc.read(ex.count_reg(1), expect=1 << 16)
    sc.read(REG_ERR_STICKY, expect=1 << ERR_EXCH_UNUSABLE)
    sc.sync()
    check_irq(sc, 1)
    sc.end_after(LAST)

    def masked_lanes_unused(model):
        for number in range(ALIGN_GOOD_FRAMES, LAST + 1):
            xing = model.crossing(number)
            info = ex.ditau_fields(xing.frames[DITAU_LINK])
            mask, best, count = [(m, b, c) for first, m, b, c in MASKS if number >= first][-1]
            states = [ex.UP] * 4
            if CRC_ON_MASKED[-1] < number < LANE3_BACK:
                states[3] = ex.DOWN if number < 3 * ORBIT else ex.ALIGNING
            classes = [ex.GOOD] * 4
            if number in CRC_ON_MASKED:
                classes[3] = ex.CRC
            if number == BANK_ON_MASKED:
                classes[0] = ex.BANK
            if number == PLAYBACK_UNMASKED:
                classes[1] = ex.PLAYBACK
            used = [int(states[l] == ex.UP and classes[l] == ex.GOOD and not mask >> l & 1)
                    for l in range(4)]
            seen = [(lane["state"], lane["cls"], lane["used"]) for lane in info["lanes"]]
            assert seen == list(zip(states, classes, used)), (number, seen)

            # the best pair and the count follow the used lanes only
            taus = [LANE_TAUS[l] for l in range(4) if used[l]]
            assert info["count"] == len(taus), (number, info["count"])
            lane = ([l for l in (0, 2, 3, 1) if used[l]] or [None])[0]
            if states == [ex.UP] * 4 and classes == [ex.GOOD] * 4:
                assert (lane, len(taus)) == (best, count), number
            if lane is None:
                assert (info["lead"], info["sub"], info["dr2"]) == (0, 0, 0), number
                continue
            source = SOURCE_BELOW if lane < 2 else SOURCE_ABOVE
            assert info["sub"] == LANE_TAUS[lane] | source, (number, hex(info["sub"]))
            assert info["dr2"] == DR2[lane], number

    sc.check(masked_lanes_unused)
