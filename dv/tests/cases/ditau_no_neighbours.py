from dtau_model import *  # noqa: F401,F403
from dtau_model import exchange
from dtau_model.ditau import DR2_RESET, SOURCE_OWN

ORBIT = 16
LAST = 3 * ORBIT
THR_FROM = 2 * ORBIT            # DITAU_THR 70 from the commit at orbit 2
TOWERS = ((5, 8, 120), (9, 20, 80), (11, 30, 60))     # (row, column, ET)
WINDOW_DOWN = exchange.WINDOW << 3                     # status byte of a DOWN lane with no frame


def fields(word):
    return word >> 14 & 0x1F, word >> 11 & 7, word & 3


def build(sc):
    cfg = sc.cfg
    for number in range(-2, LAST + 4):
        for row, col, et in TOWERS:
            sc.deposit(number, row, col, et)

    sc.write(REG_REGION_ID, 9)
    sc.write(REG_EXCH_ID, 8 | 10 << 8)
    sc.read(REG_DITAU_DR2, expect=DR2_RESET)
    sc.configure(orbit_len=ORBIT)
    sc.lock()

    sc.run_to(ORBIT, 2)
    sc.write(REG_DITAU_THR, 70, resp=OKAY)
    sc.commit(2)
    sc.run_to(LAST - 4)
    for lane in range(NUM_EXCH_LANES):
        sc.read(exchange.status_reg(lane), expect=exchange.DOWN | exchange.WINDOW << 4)
        sc.read(exchange.count_reg(lane), expect=0)
    sc.read(REG_ERR_STICKY, expect=0)
    sc.end_after(LAST)

    # core positions of the three towers
    first, second, third = [(col - cfg.halo_cols, row - cfg.halo_rows) for row, col, _ in TOWERS]

    def own_pairs_only(model):
        checked = 0
        for xing in model.crossings:
            if xing.number < 0 or xing.frames is None or len(xing.frames) <= DITAU_LINK:
                continue
            words = xing.frames[DITAU_LINK]
            info = exchange.ditau_fields(words)
            assert info["kind"] == KIND_DITAU and info["padding"] == [0, 0, 0]
            assert words[0] >> REGION_ID_LSB == 9 and words[1] == xing.frames[0][1]
            assert words[5] == WINDOW_DOWN * 0x01010101, (xing.number, hex(words[5]))
            if not all(xing.lane_valid):
                continue
            # first-second 12^2 + 4^2, first-third 22^2 + 6^2, second-third 10^2 + 2^2
            assert fields(info["lead"]) == first + (SOURCE_OWN,), xing.number
            assert fields(info["sub"]) == second + (SOURCE_OWN,), xing.number
            assert info["dr2"] == 160 and info["summary_zero"] == 0
            assert info["count"] == (1 if xing.number >= THR_FROM else 3), xing.number
            assert (info["lead"] | 3) == (xing.frames[0][2] | 3)
            checked += 1
        assert checked >= LAST - ORBIT, checked

    sc.check(own_pairs_only)
