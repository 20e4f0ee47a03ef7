from dtau_model.paired_cases import CROSSINGS, H, S, region_pair
from dtau_model.scenario import jet_summary, jet_words

# Finding J of the Design review, seen from the neighbouring region, whose core holds H.
# The towers and tables are those of jet_region_pair_ours, which finds no jet, so the two
# regions together find exactly one.
REGION = 1


def build(sc):
    cfg = sc.cfg
    region_pair(sc, REGION)

    def one_jet_at_h(model):
        phi = H[0] - REGION * cfg.core_rows
        for number in range(10, 17):
            xing = model.crossing(number)
            expected = [(phi, H[1] - cfg.halo_cols, H[2] + S[2])] if number in CROSSINGS else []
            found = [(j.phi, j.eta, j.cal_et) for j in jet_words(cfg, xing)]
            assert found == expected and jet_summary(xing)["count"] == len(expected), number
        for number in CROSSINGS:
            assert model.crossing(number).result.ntt_comp == 0

    sc.check(one_jet_at_h)
