from dtau_model import *  # noqa: F401,F403
from dtau_model import exchange as ex
from dtau_model.lut_errors import check_irq

ORBIT = 48
IDS = dict(below=40, ours=41, above=42)
FIRST = ORBIT                   # the errors fall in orbit 1
REALIGN = 2 * ORBIT             # BX 0 of orbit 2
USED_AGAIN = REALIGN + ALIGN_GOOD_FRAMES
LAST = USED_AGAIN + 14

# (lane, BX in orbit 1, fault, params)
FAULTS = [
    (0, 3, "crc", {}),
    (0, 5, "gap", dict(word=3)), (0, 6, "gap", dict(word=9)), (0, 7, "gap", dict(word=1)),
    (0, 8, "gap", dict(word=6)),
    (1, 4, "bx", {}),
    (2, 2, "kind", {}), (2, 6, "link", {}), (2, 10, "region", {}),
    (2, 12, "missing", {}), (2, 13, "missing", {}), (2, 14, "late", {}),
    (2, 15, "missing", {}),
    (3, 3, "playback", {}), (3, 5, "bank", {}), (3, 8, "early", {}), (3, 11, "late", {}),
    (3, 13, "early_sof", {}),
]

# Class of every faulted frame, with the frames next to a moved one: an early frame cuts
# the last words of the frame before it, and a late one hides word 0 of the next.
CLASSES = {
    0: {3: ex.CRC, 5: ex.FRAMING, 6: ex.FRAMING, 7: ex.FRAMING, 8: ex.FRAMING},
    1: {4: ex.BX},
    2: {2: ex.ID, 6: ex.ID, 10: ex.ID, 12: ex.WINDOW, 13: ex.WINDOW, 14: ex.WINDOW,
        15: ex.WINDOW},
    3: {3: ex.PLAYBACK, 5: ex.BANK, 7: ex.FRAMING, 8: ex.WINDOW, 11: ex.WINDOW, 12: ex.WINDOW,
        13: ex.FRAMING},
}
DOWN_AT = {0: 8, 1: 4, 2: 15}   # BX of the frame that takes the lane DOWN

# Registers after orbit 1
STATUS = {0: ex.DOWN | 1 << 8 | 4 << 16, 1: ex.DOWN, 2: ex.DOWN | 4 << 24,
          3: ex.UP | 2 << 16 | 3 << 24}
COUNT = {0: 0, 1: 1 << 8, 2: 3, 3: 1 << 16 | 1 << 24}
STICKY = sum(1 << bit for bit in range(ERR_EXCH_CRC, ERR_EXCH_UNUSABLE + 1))


def build(sc):
    below = sc.neighbour("below", region_id=IDS["below"], flight=(0, 2))
    above = sc.neighbour("above", region_id=IDS["above"], flight=(1, 1))
    for lane, bx, kind, params in FAULTS:
        sc.exch_fault(lane, FIRST + bx, kind, **params)
    for number in range(-2, LAST + 4):
        sc.deposit(number, 6, 10, 90)
        below.taus(number, [ex.ditau.tau_word(60, 20, 2)])
        above.taus(number, [0] * (sc.cfg.num_out // 2) + [ex.ditau.tau_word(50, 25, 3)])

    sc.write(REG_REGION_ID, IDS["ours"])
    sc.write(REG_EXCH_ID, IDS["below"] | IDS["above"] << 8)
    sc.write(REG_IRQ_ENABLE, 1 << ERR_EXCH_DOWN)
    sc.configure(orbit_len=ORBIT)
    sc.lock()

    # after the errors, before the lanes realign; a crossing is judged at R + 59
    sc.run_to(FIRST + 24)
    sc.read(REG_ERR_STICKY, expect=STICKY)
    sc.sync()
    check_irq(sc, 1)
    for lane in range(NUM_EXCH_LANES):
        sc.read(ex.status_reg(lane), expect=STATUS[lane])
        sc.read(ex.count_reg(lane), expect=COUNT[lane])
    sc.write(ex.status_reg(0), 0xFFFFFFFF)
    sc.write(ex.count_reg(1), 0xFFFFFFFF)
    sc.write(REG_ERR_STICKY, 1 << ERR_EXCH_DOWN | 1 << ERR_EXCH_CRC)
    sc.read(ex.status_reg(0), expect=ex.DOWN)
    sc.read(ex.count_reg(1), expect=0)
    sc.read(ex.status_reg(2), expect=STATUS[2])
    sc.read(REG_ERR_STICKY, expect=STICKY & ~(1 << ERR_EXCH_DOWN | 1 << ERR_EXCH_CRC))
    sc.sync()
    check_irq(sc, 0)

    # every lane UP and good again, no new error
    sc.run_to(USED_AGAIN + 8)
    for lane in range(NUM_EXCH_LANES):
        sc.read(ex.status_reg(lane), mask=0x7F, expect=ex.UP)
    sc.read(REG_ERR_STICKY, expect=STICKY & ~(1 << ERR_EXCH_DOWN | 1 << ERR_EXCH_CRC))
    sc.end_after(LAST)

    def classes_states_and_use(model):
        down = {lane: False for lane in range(NUM_EXCH_LANES)}
        for number in range(ALIGN_GOOD_FRAMES, LAST + 1):
            xing = model.crossing(number)
            info = ex.ditau_fields(xing.frames[DITAU_LINK])
            bx = number % ORBIT
            for lane, seen in enumerate(info["lanes"]):
                cls = CLASSES[lane].get(bx, ex.GOOD) if number // ORBIT == 1 else ex.GOOD
                if number // ORBIT == 1 and lane in DOWN_AT and bx == DOWN_AT[lane] + 1:
                    down[lane] = True
                if number == REALIGN:
                    down[lane] = False
                if down[lane]:
                    state = ex.DOWN
                elif REALIGN <= number < USED_AGAIN and lane in DOWN_AT:
                    state = ex.ALIGNING
                else:
                    state = ex.UP
                used = int(state == ex.UP and cls == ex.GOOD)
                assert (seen["cls"], seen["state"], seen["used"]) == (cls, state, used), (
                    number, lane, seen)

            # our tau pairs with the below tau of lane 0 and the above tau of lane 3 only
            # while those lanes are used
            expected = int(info["lanes"][0]["used"]) + int(info["lanes"][3]["used"])
            assert info["count"] == expected, (number, info["count"])

    sc.check(classes_states_and_use)
