from dtau_model import *  # noqa: F401,F403
from dtau_model import generators
from dtau_model.scenario import jet_summary, jet_words

SEED = 13
ORBIT = 16
JET_THR = 20
MASKED = (3, 33)
STOPPED = 10
ALL_DOWN = (50, 56)
# Seeds whose windows reach a masked link, one whose window stays clear of them, and one
# beside a greater halo tower that sits on a masked link and reads 0.
FIXED = {(4, 7): 120, (4, 29): 130, (11, 16): 140, (11, 5): 150}
FLAGGED = {(4, 7), (4, 29), (11, 5)}
HIDDEN = (11, 3, 400)
EVERY = 7


def build(sc):
    cfg = sc.cfg
    sc.random_crossings(-2, 100, "sparse", deposits=(6, 12))
    for number in range(12, 96, EVERY):
        sc.towers(number, generators.empty(cfg))
        for (row, col), et in FIXED.items():
            sc.deposit(number, row, col, et)
        sc.deposit(number, *HIDDEN)
    sc.stop_link(STOPPED, 20, word=5, until=30)
    for link in range(cfg.num_links):
        sc.stop_link(link, ALL_DOWN[0], until=ALL_DOWN[1])

    sc.wait_lut_init()
    mask = sum(1 << link for link in MASKED)
    sc.write(REG_LINK_MASK0, mask & 0xFFFFFFFF)
    sc.write(REG_LINK_MASK1, mask >> 32)
    sc.write(REG_JET_THR, JET_THR)
    sc.commit(0)
    sc.configure(orbit_len=ORBIT)
    sc.lock()
    sc.end_after(96)

    def window_flags_follow_columns(model):
        flagged = clean = 0
        for xing in model.crossings:
            if xing.frames is None:
                continue
            summary = jet_summary(xing)
            invalid = cfg.num_links - sum(xing.lane_valid)
            assert summary["invalid"] == invalid and summary["any_invalid"] == int(invalid > 0)
            assert summary["mask"] == xing.link_valid_mask
            assert xing.frames[4][1] == xing.frames[0][1] and summary["bank"] == 1
            found = jet_words(cfg, xing)
            assert summary["count"] == len(found)
            for jet in found:
                col = jet.eta + cfg.halo_cols
                touched = not all(xing.lane_valid[link] for link in range(col - 4, col + 5))
                assert jet.q_window == touched, (xing.number, jet)
                flagged += touched
                clean += not touched
            if ALL_DOWN[0] <= xing.number < ALL_DOWN[1]:
                assert not any(xing.lane_valid) and not found
        fixed = 0
        for number in range(12, 96, EVERY):
            xing = model.crossing(number)
            if not all(xing.lane_valid[k] for k in range(cfg.num_links)
                       if k not in MASKED + (STOPPED,)):
                continue
            found = {(j.phi, j.eta): j for j in jet_words(cfg, xing)}
            assert len(found) == len(FIXED), number
            for row, col in FIXED:
                jet = found[(row - cfg.halo_rows, col - cfg.halo_cols)]
                assert jet.q_window == ((row, col) in FLAGGED), (number, row, col)
            fixed += 1
        assert not model.crossing(25).lane_valid[STOPPED]
        assert fixed >= 8 and flagged > 20 and clean > 20, (fixed, flagged, clean)

    sc.check(window_flags_follow_columns)
