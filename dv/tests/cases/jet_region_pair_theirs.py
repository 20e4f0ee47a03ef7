from dtau_model import *  # noqa: F401,F403
from dtau_model.frames import ieta_bin
from dtau_model.scenario import jet_summary, jet_words

# Finding J of the Design review, seen from the neighbouring region, whose core holds H.
# The towers and tables are those of jet_region_pair_ours, which finds no jet, so the two
# regions together find exactly one.
REGION = 1
JET_THR = 20
NTT_THR = 0
S = (6, 20, 60)
H = (8, 21, 62)
FILL = [(phi, col, 5) for phi in (0, 1) for col in list(range(4, 16)) + list(range(25, 32))]
SUBTRACTED = 4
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
