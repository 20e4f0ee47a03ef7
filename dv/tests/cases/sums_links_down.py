import numpy as np

from dtau_model import *  # noqa: F401,F403
from dtau_model import generators
from dtau_model.scenario import jet_words, sums_summary, sums_words

SEED = 43
ORBIT = 16
SUM_THR = 5
MASKED = (2, 12, 27)          # a halo column and two core columns
STOPPED = 20
STOPPED_FROM, STOPPED_UNTIL = 20, 30
ALL_DOWN = (50, 56)
LAST = 70
COS_CODES = (0x3FB1, 0x3D3F, 0x3871, 0x3179, 0x289A, 0x1E2B, 0x1294, 0x0646)
SIN_CODES = (0x0646, 0x1294, 0x1E2B, 0x289A, 0x3179, 0x3871, 0x3D3F, 0x3FB1)
# large towers in the masked and stopped core columns, which must add nothing
HIDDEN = ((6, 12, 500), (9, 27, 480), (5, STOPPED, 450))


def value(code):
    return code - 0x10000 if code >> 15 else code


def rounded(total):
    half = 1 << 13
    return (total + half) >> 14 if total >= 0 else -((-total + half) >> 14)


def build(sc):
    cfg = sc.cfg
    sc.random_crossings(-2, LAST + 4, "sparse", deposits=(6, 12))
    for number in range(10, LAST, 3):
        for row, col, et in HIDDEN:
            sc.deposit(number, row, col, et)
    sc.stop_link(STOPPED, STOPPED_FROM, word=5, until=STOPPED_UNTIL)
    for link in range(cfg.num_links):
        sc.stop_link(link, ALL_DOWN[0], until=ALL_DOWN[1])

    sc.wait_lut_init()
    mask = sum(1 << link for link in MASKED)
    sc.write(REG_LINK_MASK0, mask & 0xFFFFFFFF)
    sc.write(REG_LINK_MASK1, mask >> 32)
    sc.set_sums(sum_thr=SUM_THR, coefs=[c | s << 16 for c, s in zip(COS_CODES, SIN_CODES)],
                commit=0)
    sc.configure(orbit_len=ORBIT)
    sc.lock()
    sc.end_after(LAST)

    def partial_sums(model):
        stopped = hidden = nothing = 0
        for xing in model.crossings:
            if xing.frames is None or xing.number < 10:
                continue
            found = sums_words(xing)
            summary = sums_summary(xing)
            invalid = cfg.num_links - sum(xing.lane_valid)
            assert summary["invalid"] == invalid and summary["any_invalid"] == int(invalid > 0)
            assert summary["mask"] == xing.link_valid_mask

            sent = sc.content.get(xing.number, generators.empty(cfg)) & cfg.et_mask
            et = np.where(np.array(xing.lane_valid)[None, :], sent, 0)
            core = et[cfg.halo_rows:cfg.grid_rows - cfg.halo_rows,
                      cfg.halo_cols:cfg.grid_cols - cfg.halo_cols]
            rows = [int(line[line > SUM_THR].sum()) for line in core]
            expected = (sum(rows), rounded(sum(t * value(c) for t, c in zip(rows, COS_CODES))),
                        rounded(sum(t * value(s) for t, s in zip(rows, SIN_CODES))))
            assert (found["et"], found["ex"], found["ey"]) == expected, xing.number

            jets = jet_words(cfg, xing)
            assert found["ht"] == sum(j.cal_et for j in jets), xing.number
            assert summary["ht_count"] == sum(1 for j in jets if j.cal_et > 0)
            if not all(xing.lane_valid):
                assert invalid >= len(MASKED)
                hidden += int(sent[6, 12] == 500)
                stopped += int(not xing.lane_valid[STOPPED])
            if ALL_DOWN[0] <= xing.number < ALL_DOWN[1]:
                assert invalid == cfg.num_links and not any(found.values())
                nothing += 1
        assert hidden >= 15 and stopped >= 8 and nothing == ALL_DOWN[1] - ALL_DOWN[0]

    sc.check(partial_sums)
