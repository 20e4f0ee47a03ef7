from dtau_model.frames import ieta_bin
from dtau_model.paired_cases import CROSSINGS, H, S, SUBTRACTED, region_pair
from dtau_model.scenario import jet_summary, jet_words

# Finding J of the Design review, seen from the region whose core holds S. This case and
# jet_region_pair_theirs run the same towers as two neighbouring regions, and together show
# exactly one jet: none here, H in the neighbour.
REGION = 0


def build(sc):
    cfg = sc.cfg
    region_pair(sc, REGION)

    def no_jet_here(model):
        assert ieta_bin(cfg, S[1]) != ieta_bin(cfg, H[1])
        for number in range(10, 17):
            xing = model.crossing(number)
            assert jet_summary(xing)["count"] == 0 and not jet_words(cfg, xing), number
        for number in CROSSINGS:
            result = model.crossing(number).result
            assert result.ntt_comp == 1
            if cfg.has_pileup:
                # S is greater than H after subtraction and smaller before it
                assert result.grid[H[0] + cfg.halo_rows, H[1]] == H[2] - SUBTRACTED < S[2]
                assert result.grid[S[0] + cfg.halo_rows, S[1]] == S[2] < H[2]

    sc.check(no_jet_here)
