from dtau_model import *  # noqa: F401,F403
from dtau_model.frames import ieta_bin
from dtau_model.scenario import jet_summary, jet_words

# Finding J of the Design review, seen from the region whose core holds S. This case and
# jet_region_pair_theirs run the same towers as two neighbouring regions, and together show
# exactly one jet: none here, H in the neighbour.
REGION = 0
JET_THR = 20
NTT_THR = 0
S = (6, 20, 60)        # (phi, column, ET), phi counted from our first core row
H = (8, 21, 62)        # our halo row 12, the neighbour's core row 0
# small towers on our first two core rows, outside both windows, so that our compressed
# nTT is 1 and the neighbour's 0
FILL = [(phi, col, 5) for phi in (0, 1) for col in list(range(4, 16)) + list(range(25, 32))]
SUBTRACTED = 4         # pile-up entry of nTT bin 1 at the |ieta| bin of H's column
CROSSINGS = (12, 13)


def build(sc):
    cfg = sc.cfg
    for number in CROSSINGS:
        sc.deposit_strip(number, [S, H] + FILL, REGION)
    sc.wait_lut_init()
    sc.write(REG_JET_THR, JET_THR)
    sc.write(REG_NTT_THR, NTT_THR)
    if cfg.has_pileup:
        sc.write(WIN_PU_SHADOW + 4 * (32 + ieta_bin(cfg, H[1])), SUBTRACTED)
    sc.commit(0)
    sc.configure(orbit_len=16)
    sc.lock()
    sc.end_after(16)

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
