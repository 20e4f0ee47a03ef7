from dtau_model import exchange
from dtau_model.config import ALIGN_GOOD_FRAMES, DITAU_LINK, EXCH_WINDOW_LAST
from dtau_model.ditau import SOURCE_ABOVE, SOURCE_OWN, tau_word
from dtau_model.paired_cases import LAST, ORBIT, boost_neighbours, boost_run, check_boosted_pair

IDS = dict(below=30, ours=31, above=32)
OURS = (7, 10, 100)             # core phi, eta, ET of our leading tau
FAR = (1, 25, 90)               # our second tau, too far for the DR2 window
DR2_WINDOW = 4 | 16 << 16
FLIGHT_FROM = 2 * ORBIT         # lane 3 moves from 0 to 2 cycles

# Ranks 0 to 6 of the region above lead our tau, so those pairs are its own to report.
# Rank 7 (lane 3, word 3) sits at relative phi 8, deta 2 and dphi 1 from ours.
ABOVE_LEADING = [tau_word(200 - rank, 2 + 3 * rank, 5) for rank in range(7)]
BOOSTED = tau_word(70, 12, 0, loose=True)


def build(sc):
    cfg = sc.cfg
    below, above = boost_neighbours(sc, IDS, below_flight=(1, 2), above_flight=(1, 0))
    for number in range(-2, LAST + 4):
        for phi, eta, et in (OURS, FAR):
            sc.deposit(number, phi + cfg.halo_rows, eta + cfg.halo_cols, et)
        above.taus(number, ABOVE_LEADING + [BOOSTED])
        below.taus(number, [tau_word(150, 11, 7)])
    above.set_flight(3, FLIGHT_FROM, 2)
    boost_run(sc, IDS, DR2_WINDOW, read_counts=True)

    def pair_with_above(number, info):
        lead = info["lead"]
        assert (lead >> 14 & 0x1F, lead >> 11 & 7, lead & 3) == (OURS[1], OURS[0], SOURCE_OWN)
        assert info["sub"] == BOOSTED | SOURCE_ABOVE, (number, hex(info["sub"]))
        assert (info["count"], info["dr2"]) == (1, 5), number

    def aligning_and_flight(model):
        for number in range(ALIGN_GOOD_FRAMES):
            info = exchange.ditau_fields(model.crossing(number).frames[DITAU_LINK])
            assert [lane["state"] for lane in info["lanes"]] == [exchange.ALIGNING] * 4
            assert (info["lead"], info["sub"], info["count"], info["dr2"]) == (0, 0, 0, 0)
        moved = model.crossing(FLIGHT_FROM).exch[3]
        assert moved.start == model.crossing(FLIGHT_FROM).release + EXCH_WINDOW_LAST

    check_boosted_pair(sc, pair_with_above)
    sc.check(aligning_and_flight)
