from dtau_model.ditau import SOURCE_BELOW, SOURCE_OWN
from dtau_model.paired_cases import LAST, ORBIT, boost_neighbours, boost_run, check_boosted_pair

IDS = dict(below=2, ours=3, above=4)
DR2_WINDOW = 2 | 20 << 16
# (phi, column, ET), phi counted from our first core row: our tau at phi 0 and one of the
# region below at phi -1, two columns away, plus a tower of equal ET below ours that
# leads it and is the region below's own.
BOOST = ((0, 14, 100), (-1, 16, 70))
EQUAL = (-3, 13, 100)
FAR_BELOW = (-6, 30, 50)


def build(sc):
    below, _ = boost_neighbours(sc, IDS, below_flight=(2, 0), above_flight=(1, 1))
    for number in range(-2, LAST + 4):
        towers = BOOST + ((EQUAL,) if number >= ORBIT else ()) + (FAR_BELOW,)
        sc.shared_strip(number, towers)
    boost_run(sc, IDS, DR2_WINDOW)

    def pair_with_below(number, info):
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

    check_boosted_pair(sc, pair_with_below)
