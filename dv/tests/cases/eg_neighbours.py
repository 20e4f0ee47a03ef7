from dtau_model import *  # noqa: F401,F403
from dtau_model import generators
from dtau_model.algorithm import EG_NEIGHBOURS

SEED = 7
ORBIT = 16
FIRST = 10                          # crossings FIRST to FIRST + 31 with EG_THR 20
SECOND = 4 * ORBIT                  # crossings SECOND to SECOND + 31 with EG_THR 0
THRESHOLDS = (20, 0)
SEEDS = [(row, col) for row in (5, 9) for col in (6, 12, 18, 24)]


def place(sc, number, threshold, patterns):
    """One seed per pattern, included neighbours at threshold + 1 and up, the others at the
    threshold and below."""
    rng = sc.rng
    grid = generators.empty(sc.cfg)
    for (row, col), pattern in zip(SEEDS, patterns):
        grid[row, col] = int(rng.integers(200, 512)) | int(rng.integers(0, 16)) << 9
        for index, (dr, dc) in enumerate(EG_NEIGHBOURS):
            if pattern >> index & 1:
                et = threshold + 1 + int(rng.integers(0, 2)) * int(rng.integers(0, 100))
            else:
                et = threshold - int(rng.integers(0, 2)) * int(rng.integers(0, threshold + 1))
            grid[row + dr, col + dc] = et | int(rng.integers(0, 16)) << 9
    sc.towers(number, grid)


def build(sc):
    patterns = list(range(256))
    sc.rng.shuffle(patterns)
    for part, first in enumerate((FIRST, SECOND)):
        for k in range(32):
            place(sc, first + k, THRESHOLDS[part], patterns[8 * k:8 * k + 8])

    sc.wait_lut_init()
    sc.write(REG_EG_THR, THRESHOLDS[0])
    sc.commit(0)
    sc.configure(orbit_len=ORBIT)
    sc.lock()
    sc.poll(REG_LUT_STATUS, 0, mask=2, ready_by=sc.release(0) + COMMIT_HOLD)
    sc.write(REG_EG_THR, THRESHOLDS[1])
    sc.commit(SECOND // ORBIT)
    sc.end_after(SECOND + 31)

    def every_pattern_at_both_thresholds(model):
        for part, first in enumerate((FIRST, SECOND)):
            shapes = set()
            for number in range(first, first + 32):
                xing = model.crossing(number)
                assert all(xing.lane_valid) and xing.bank == 1 - part
                assert len(xing.result.eg_sent) == 8 and xing.result.presort_overflow == 0
                shapes |= {c.shape for c in xing.result.eg_sent}
            assert shapes == set(range(256)), (part, 256 - len(shapes))

    sc.check(every_pattern_at_both_thresholds)
