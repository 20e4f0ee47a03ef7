from . import exchange
from .config import (ALIGN_GOOD_FRAMES, DITAU_LINK, NUM_EXCH_LANES, REG_DITAU_DR2,
                     REG_ERR_STICKY, REG_EXCH_ID, REG_JET_THR, REG_NTT_THR, REG_REGION_ID,
                     WIN_PU_SHADOW)
from .frames import ieta_bin

# REGION PAIR OF FINDING J
# jet_region_pair_ours and jet_region_pair_theirs run the same towers and tables as two
# neighbouring regions (0 and 1), which together must find exactly one jet.
JET_THR = 20
NTT_THR = 0
S = (6, 20, 60)        # (phi, column, ET), phi counted from the first core row of region 0
H = (8, 21, 62)        # halo row 12 of region 0, core row 0 of region 1
# small towers on the first two core rows of region 0, outside both windows, so that the
# compressed nTT of region 0 is 1 and that of region 1 is 0
FILL = [(phi, col, 5) for phi in (0, 1) for col in list(range(4, 16)) + list(range(25, 32))]
SUBTRACTED = 4         # pile-up entry of nTT bin 1 at the |ieta| bin of H's column
CROSSINGS = (12, 13)


def region_pair(sc, region):
    """Drives the towers and tables of finding J as region 0 or 1 sees them."""
    cfg = sc.cfg
    for number in CROSSINGS:
        sc.deposit_strip(number, [S, H] + FILL, region)
    sc.wait_lut_init()
    sc.write(REG_JET_THR, JET_THR)
    sc.write(REG_NTT_THR, NTT_THR)
    if cfg.has_pileup:
        sc.write(WIN_PU_SHADOW + 4 * (32 + ieta_bin(cfg, H[1])), SUBTRACTED)
    sc.commit(0)
    sc.configure(orbit_len=16)
    sc.lock()
    sc.end_after(16)


# BOOSTED DI-TAU PAIRS
# ditau_boost_below and ditau_boost_above pair our tau with a tau of one neighbour, with
# both neighbours sending from bank 1 over three orbits of 16 crossings.
ORBIT = 16
LAST = 3 * ORBIT


def boost_neighbours(sc, ids, below_flight, above_flight):
    """Neighbour regions below and above with the IDs of ids and a flight per lane."""
    below = sc.neighbour("below", region_id=ids["below"], bank=1, flight=below_flight)
    above = sc.neighbour("above", region_id=ids["above"], bank=1, flight=above_flight)
    return below, above


def boost_run(sc, ids, dr2_window, read_counts=False):
    """Sets our IDs and the DR2 window, locks and runs to LAST, then reads every lane UP,
    with its event counts at 0 if read_counts, and no sticky error."""
    sc.write(REG_REGION_ID, ids["ours"])
    sc.write(REG_EXCH_ID, ids["below"] | ids["above"] << 8)
    sc.write(REG_DITAU_DR2, dr2_window)
    sc.commit(0)
    sc.configure(orbit_len=ORBIT)
    sc.lock()
    sc.run_to(LAST - 4)
    for lane in range(NUM_EXCH_LANES):
        sc.read(exchange.status_reg(lane), expect=exchange.UP)
        if read_counts:
            sc.read(exchange.count_reg(lane), expect=0)
    sc.read(REG_ERR_STICKY, expect=0)
    sc.end_after(LAST)


def check_boosted_pair(sc, check_crossing):
    """Checks every crossing from the first aligned one to LAST: all four lanes used, and
    check_crossing(number, info) on the decoded fields of link 7."""

    def boosted_pair(model):
        checked = 0
        for number in range(ALIGN_GOOD_FRAMES, LAST + 1):
            xing = model.crossing(number)
            info = exchange.ditau_fields(xing.frames[DITAU_LINK])
            assert [lane["used"] for lane in info["lanes"]] == [1] * 4, number
            check_crossing(number, info)
            checked += 1
        assert checked == LAST + 1 - ALIGN_GOOD_FRAMES

    sc.check(boosted_pair)
