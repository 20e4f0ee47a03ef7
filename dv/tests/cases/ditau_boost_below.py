from dtau_model import *  # noqa: F401,F403
from dtau_model import exchange
from dtau_model.ditau import SOURCE_BELOW, SOURCE_OWN

ORBIT = 16
LAST = 3 * ORBIT
IDS = dict(below=2, ours=3, above=4)
DR2_WINDOW = 2 | 20 << 16
# (phi, column, ET), phi counted from our first core row: our tau at phi 0 and one of the
# region below at phi -1, two columns away, plus a tower of equal ET below ours that
# leads it and is the region below's own.
BOOST = ((0, 14, 100), (-1, 16, 70))
EQUAL = (-3, 13, 100)
FAR_BELOW = (-6, 30, 50)


def build(sc):
    cfg = sc.cfg
    sc.neighbour("below", region_id=IDS["below"], bank=1, flight=(2, 0))
    sc.neighbour("above", region_id=IDS["above"], bank=1, flight=(1, 1))
    for number in range(-2, LAST + 4):
        towers = BOOST + ((EQUAL,) if number >= ORBIT else ()) + (FAR_BELOW,)
        sc.shared_strip(number, towers)

    sc.write(REG_REGION_ID, IDS["ours"])
    sc.write(REG_EXCH_ID, IDS["below"] | IDS["above"] << 8)
    sc.write(REG_DITAU_DR2, DR2_WINDOW)
    sc.commit(0)
    sc.configure(orbit_len=ORBIT)
    sc.lock()
    sc.run_to(LAST - 4)
    for lane in range(NUM_EXCH_LANES):
        sc.read(exchange.status_reg(lane), expect=exchange.UP)
    sc.read(REG_ERR_STICKY, expect=0)
    sc.end_after(LAST)

    below = sc.neighbours["below"]

    def boosted_pair(model):
        checked = 0
        for number in range(ALIGN_GOOD_FRAMES, LAST + 1):
            xing = model.crossing(number)
            info = exchange.ditau_fields(xing.frames[DITAU_LINK])
            assert [lane["used"] for lane in info["lanes"]] == [1] * 4, number

            # the region below finds its two taus at core rows 7, 5 and 2 and sends them in
            # key order on its link 0, so lane 0 carries them
            sent = below.results[number].sent
            positions = [(cand.phi, cand.eta) for cand in sent]
            expected = [(7, 12), (2, 26)] if number < ORBIT else [(5, 9), (7, 12), (2, 26)]
            assert positions == expected, (number, positions)

            lead, sub = info["lead"], info["sub"]
            assert (lead >> 14 & 0x1F, lead >> 11 & 7, lead & 3) == (10, 0, SOURCE_OWN), number
            assert (sub >> 14 & 0x1F, sub >> 11 & 7, sub & 3) == (12, 7, SOURCE_BELOW), number
            assert sub >> 19 & 0xFFF == 70 and lead >> 19 & 0xFFF == 100
            # deta 2, dphi 1; the equal-ET tau at relative phi -3 is never our pair
            assert (info["count"], info["dr2"]) == (1, 5), number
            checked += 1
        assert checked == LAST + 1 - ALIGN_GOOD_FRAMES

    sc.check(boosted_pair)
