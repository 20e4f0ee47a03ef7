from dtau_model import *  # noqa: F401,F403
from dtau_model.frames import ieta_bin
from dtau_model.jets import compress_jet_et
from dtau_model.scenario import jet_factors, jet_words, sums_summary, sums_words

SEED = 53
ORBIT = 16
# HT_THR of each bank period. The last write has bit 13 set, which the 13-bit compare ignores.
THRESHOLDS = (300, 2000, 8190, 0x2000 | 5)
SEED_COLS = (4, 12, 21, 30)   # four |ieta| bins, windows apart
BLOCK_ROWS, BLOCK_COLS = 5, 4
PER_PERIOD = 3
COS_CODES = (0x4000, 0x2D41, 0x0000, 0xD2BF, 0xC000, 0xD2BF, 0x0000, 0x2D41)
SIN_CODES = (0x0000, 0x2D41, 0x4000, 0x2D41, 0x0000, 0xD2BF, 0xC000, 0xD2BF)


def value(code):
    return code - 0x10000 if code >> 15 else code


def rounded(total):
    half = 1 << 13
    return (total + half) >> 14 if total >= 0 else -((-total + half) >> 14)


def targets(threshold):
    """Calibrated ETs of the four jets: at, one above, one below and well above."""
    return [threshold, min(threshold + 1, 8191), threshold - 1, min(threshold + 400, 8191)]


def choose(cfg, col, target, used):
    """Raw ET and factor whose calibrated ET is exactly target, on a factor half that is free
    or already holds that factor."""
    start = max(1, -(-target * 256 // 1023))
    for raw in range(start, BLOCK_ROWS * BLOCK_COLS * 511 + 1):
        factor = min(1023, -(-target * 256 // raw)) if target < 8191 else 1023
        if min(raw * factor >> 8, 8191) != target:
            continue
        comp = compress_jet_et(raw)
        key = (ieta_bin(cfg, col) << 4 | comp >> 1, comp & 1)
        if used.get(key, factor) == factor:
            used[key] = factor
            return raw
    raise AssertionError(f"no raw ET gives {target} in column {col}")


def deposit_jet(sc, number, row, col, raw):
    """The seed and up to 19 equal or smaller towers after it in its window give raw."""
    seed = min(raw, 511)
    rest = raw - seed
    for index in range(BLOCK_ROWS * BLOCK_COLS):
        et = seed if index == 0 else min(rest, seed)
        if index:
            rest -= et
        sc.deposit(number, row + index // BLOCK_COLS, col + index % BLOCK_COLS, et)
    assert rest == 0


def build(sc):
    cfg = sc.cfg
    rng = sc.rng
    swaps = []
    expected = {}

    sc.wait_lut_init()
    sc.configure(orbit_len=ORBIT)
    sc.lock()
    for period, written in enumerate(THRESHOLDS):
        threshold = written & 0x1FFF
        used = {}
        raws = [choose(cfg, col, target, used) for col, target in zip(SEED_COLS, targets(threshold))]
        words = {}
        for (addr, half), factor in used.items():
            even, odd = words.get(addr, (CAL_DEFAULT, CAL_DEFAULT))
            words[addr] = (factor, odd) if half == 0 else (even, factor)
        sc.load_lut("jet", {addr: jet_factors(*pair) for addr, pair in words.items()})
        if period < 2:
            sc.set_sums(coefs=[c | s << 16 for c, s in zip(COS_CODES, SIN_CODES)])
        sc.write(REG_HT_THR, written, resp=OKAY)
        sc.read(REG_HT_THR, expect=threshold)

        now = sc.sync()
        orbit = max(0, (now - sc.release(0)) // (CYCLES_PER_BX * ORBIT) + 1)
        if sc.release(orbit * ORBIT) - now < 30:
            orbit += 1
        sc.commit(orbit)
        swap = orbit * ORBIT
        swaps.append(swap)
        for number in range(swap + 2, swap + 2 + PER_PERIOD):
            rows = rng.integers(cfg.halo_rows, cfg.grid_rows - cfg.halo_rows, size=len(SEED_COLS))
            for row, col, raw in zip(rows, SEED_COLS, raws):
                deposit_jet(sc, number, int(row), col, raw)
            expected[number] = (period, threshold, raws)
        sc.poll(REG_LUT_STATUS, 0, mask=2, ready_by=sc.release(swap) + COMMIT_HOLD)
        sc.sync()
    sc.end_after(swaps[-1] + 2 + PER_PERIOD)

    def only_jets_above(model):
        for number, (period, threshold, raws) in expected.items():
            xing = model.crossing(number)
            assert xing.bank == (period + 1) % 2
            assert sorted(j.raw_et for j in xing.result.jet_sent) == sorted(raws), number
            jets = jet_words(cfg, xing)
            assert sorted(j.cal_et for j in jets) == sorted(targets(threshold)), number
            entering = [j for j in jets if j.cal_et > threshold]
            assert len(entering) == 2, number
            found = sums_words(xing)
            mhtx = rounded(sum(j.cal_et * value(COS_CODES[j.phi]) for j in entering))
            mhty = rounded(sum(j.cal_et * value(SIN_CODES[j.phi]) for j in entering))
            assert (found["ht"], found["mhtx"], found["mhty"]) == (
                sum(j.cal_et for j in entering), mhtx, mhty), number
            summary = sums_summary(xing)
            assert (summary["jet_count"], summary["ht_count"]) == (4, 2), number

    sc.check(only_jets_above)
