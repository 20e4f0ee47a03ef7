from dtau_model import *  # noqa: F401,F403
from dtau_model import generators
from dtau_model.scenario import jet_words, sums_summary, sums_words

SEED = 67
ORBIT = 16
ROUNDS = 5
ROWS = (4, 9)                      # twelve jets: core rows 0 and 5
COLS = (4, 9, 14, 19, 24, 29)
HT_THR_MIN, HT_THR_MAX = 100, 200


def value(code):
    return code - 0x10000 if code >> 15 else code


def rounded(total):
    half = 1 << 13
    return (total + half) >> 14 if total >= 0 else -((-total + half) >> 14)


def expected_sums(cfg, xing, group):
    core = xing.et[cfg.halo_rows:cfg.grid_rows - cfg.halo_rows,
                   cfg.halo_cols:cfg.grid_cols - cfg.halo_cols]
    rows = [int(line[line > group["sum_thr"]].sum()) for line in core]
    pairs = [(value(word & 0xFFFF), value(word >> 16)) for word in group["coefs"]]
    jets = [j for j in jet_words(cfg, xing) if j.cal_et > group["ht_thr"]]
    return (sum(rows),
            rounded(sum(t * c for t, (c, _) in zip(rows, pairs))),
            rounded(sum(t * s for t, (_, s) in zip(rows, pairs))),
            sum(j.cal_et for j in jets),
            rounded(sum(j.cal_et * pairs[j.phi][0] for j in jets)),
            rounded(sum(j.cal_et * pairs[j.phi][1] for j in jets)),
            len(jets))


def twelve_jets(cfg, rng):
    # Row 0 jets outrank those of row 5, and every jet is above any HT_THR of the case.
    grid = generators.empty(cfg)
    for row, (low, high) in zip(ROWS, ((300, 512), (HT_THR_MAX + 1, 300))):
        for col in COLS:
            grid[row, col] = int(rng.integers(low, high))
    return grid


def build(sc):
    cfg = sc.cfg
    rng = sc.rng
    sc.random_crossings(-2, (ROUNDS + 2) * 3 * ORBIT, "sparse", deposits=(4, 10), halo=False)
    banks = [dict(coefs=[0] * cfg.core_rows, sum_thr=0, ht_thr=0) for _ in range(2)]
    groups = [dict(banks[0], coefs=list(banks[0]["coefs"]))]
    swaps = []
    first_writes = []

    sc.wait_lut_init()
    sc.configure(orbit_len=ORBIT)
    sc.lock()
    shadow = 1
    for _ in range(ROUNDS):
        # The first writes, one coefficient and HT_THR, follow the end of the last commit at
        # once and must be taken. The coefficient is that of the phi row of rank 11.
        bank = banks[shadow]
        first_row = ROWS[1] - cfg.halo_rows
        bank["coefs"][first_row] = int(rng.integers(0, 1 << 32))
        bank["ht_thr"] = int(rng.integers(HT_THR_MIN, HT_THR_MAX + 1))
        first_writes.append(sc.write(REG_SUM_COEF + 4 * first_row, bank["coefs"][first_row],
                                     resp=OKAY))
        first_writes.append(sc.write(REG_HT_THR, bank["ht_thr"], resp=OKAY))
        for row in range(cfg.core_rows):
            if row != first_row:
                bank["coefs"][row] = int(rng.integers(0, 1 << 32))
                sc.write(REG_SUM_COEF + 4 * row, bank["coefs"][row], resp=OKAY)
        bank["sum_thr"] = int(rng.integers(0, 200))
        sc.write(REG_SUM_THR, bank["sum_thr"], resp=OKAY)

        # commit at a random orbit ahead, away from every BX 0 release
        now = sc.sync()
        if not 6 <= (now - sc.release(0)) % (CYCLES_PER_BX * ORBIT) < CYCLES_PER_BX * ORBIT - 12:
            now = sc.wait(20)
        orbit = max(0, (now - sc.release(0)) // (CYCLES_PER_BX * ORBIT) + 1 + int(rng.integers(0, 3)))
        if sc.release(orbit * ORBIT) - now < 30:
            orbit += 1
        sc.commit(orbit)
        swaps.append(orbit * ORBIT)
        groups.append(dict(bank, coefs=list(bank["coefs"])))

        # twelve jets in flight around the swap and the end of the commit
        for number in range(swaps[-1] - 3, swaps[-1] + 8):
            sc.towers(number, twelve_jets(cfg, rng))
        sc.poll(REG_LUT_STATUS, 0, mask=2, ready_by=sc.release(swaps[-1]) + COMMIT_HOLD)
        sc.sync()
        shadow ^= 1
    sc.end_after(swaps[-1] + 2 * ORBIT)

    def one_bank_per_crossing(model):
        period = 0
        told = checked = 0
        for xing in model.crossings:
            if xing.number < 10 or xing.frames is None:
                continue
            while period < len(swaps) and xing.number >= swaps[period]:
                period += 1
            assert xing.bank == period % 2, xing.number
            found = tuple(sums_words(xing).values()) + (sums_summary(xing)["ht_count"],)
            mine = expected_sums(cfg, xing, groups[period])
            assert found == mine, (xing.number, found, mine)
            if period:
                checked += 1
                told += int(expected_sums(cfg, xing, groups[period - 1]) != mine)
        assert period == len(swaps)
        assert checked > 200 and told > checked // 2, (told, checked)

        # The last crossing of each retiring bank would change with the first values written
        # into that bank after the commit, had it read them.
        first_row = ROWS[1] - cfg.halo_rows
        for swap, old, late in zip(swaps, groups, groups[2:]):
            xing = model.crossing(swap - 1)
            rank11 = jet_words(cfg, xing)[11]
            assert rank11.phi == first_row
            assert rank11.cal_et > max(old["ht_thr"], late["ht_thr"]), swap
            mixed = dict(old, ht_thr=late["ht_thr"], coefs=list(old["coefs"]))
            mixed["coefs"][first_row] = late["coefs"][first_row]
            assert expected_sums(cfg, xing, mixed) != expected_sums(cfg, xing, old), swap
        assert all(op.resp == OKAY for op in first_writes)

    sc.check(one_bank_per_crossing)
