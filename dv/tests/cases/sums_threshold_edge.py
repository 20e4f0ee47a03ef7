from dtau_model import *  # noqa: F401,F403
from dtau_model.scenario import sums_summary, sums_words

SEED = 29
ORBIT = 16
# SUM_THR of each bank period. The third write has bit 9 set, which the 9-bit compare ignores.
THRESHOLDS = (1, 46, 0x200 | 300, 510)
PER_PERIOD = 6
# coefficient codes of core rows 0 to 7, all different, so Ex and Ey weigh every row
COS_CODES = (0x4000, 0x3B21, 0x2D41, 0x187E, 0x0000, 0xE782, 0xD2BF, 0xC4DF)
SIN_CODES = (0x0000, 0x187E, 0x2D41, 0x3B21, 0x4000, 0x3B21, 0x2D41, 0x187E)


def value(code):
    return code - 0x10000 if code >> 15 else code


def rounded(total):
    half = 1 << 13
    return (total + half) >> 14 if total >= 0 else -((-total + half) >> 14)


def place(sc, number, threshold):
    """Towers at the threshold, one above and one below in every core row, plus a halo tower
    above it. Returns the ET of each core row that must enter."""
    cfg = sc.cfg
    rng = sc.rng
    entering = []
    for row in range(cfg.halo_rows, cfg.grid_rows - cfg.halo_rows):
        cols = rng.choice(range(cfg.halo_cols, cfg.grid_cols - cfg.halo_cols), size=3, replace=False)
        above = threshold + 1 + int(rng.integers(0, 2)) * int(rng.integers(0, 511 - threshold))
        for col, et in zip(cols, (threshold, above, threshold - 1)):
            sc.deposit(number, row, int(col), et)
        entering.append(above)
    sc.deposit(number, int(rng.integers(0, cfg.halo_rows)), int(rng.integers(0, cfg.grid_cols)),
               threshold + 1)
    return entering


def build(sc):
    cfg = sc.cfg
    swaps = []
    expected = {}

    sc.wait_lut_init()
    sc.configure(orbit_len=ORBIT)
    sc.lock()
    for period, written in enumerate(THRESHOLDS):
        # new threshold in the shadow bank, swapped at an orbit ahead
        if period < 2:
            sc.set_sums(coefs=[c | s << 16 for c, s in zip(COS_CODES, SIN_CODES)])
        sc.write(REG_SUM_THR, written, resp=OKAY)
        sc.read(REG_SUM_THR, expect=written & 0x1FF)
        now = sc.sync()
        orbit = max(0, (now - sc.release(0)) // (CYCLES_PER_BX * ORBIT) + 1)
        if sc.release(orbit * ORBIT) - now < 30:
            orbit += 1
        sc.commit(orbit)
        swap = orbit * ORBIT
        swaps.append(swap)
        for number in range(swap + 2, swap + 2 + PER_PERIOD):
            expected[number] = (period, place(sc, number, written & 0x1FF))
        sc.poll(REG_LUT_STATUS, 0, mask=2, ready_by=sc.release(swap) + COMMIT_HOLD)
        sc.sync()
    sc.end_after(swaps[-1] + 2 + PER_PERIOD)

    def only_towers_above(model):
        for number, (period, entering) in expected.items():
            xing = model.crossing(number)
            found = sums_words(xing)
            assert xing.bank == sums_summary(xing)["bank"] == (period + 1) % 2, number
            ex = rounded(sum(et * value(c) for et, c in zip(entering, COS_CODES)))
            ey = rounded(sum(et * value(s) for et, s in zip(entering, SIN_CODES)))
            assert (found["et"], found["ex"], found["ey"]) == (sum(entering), ex, ey), number

    sc.check(only_towers_above)
