import numpy as np

from dtau_model import *  # noqa: F401,F403
from dtau_model import algorithm

SEED = 17
ORBIT = 16
ROUNDS = 5


def recompute(cfg, xing, group):
    return algorithm.process(
        cfg, xing.et, xing.valid, 0, 0, np.full(cfg.cal_words, CAL_DEFAULT),
        np.zeros(cfg.iso_words, dtype=np.int64), np.zeros((8, cfg.pileup_bins), dtype=np.int64),
        True, hoe=xing.hoe, fine_grain=xing.fine_grain, eg_thr=group["thr"],
        shape_lut=group["shape"], hoe_lut=group["hoe"])


def build(sc):
    cfg = sc.cfg
    rng = sc.rng
    sc.random_crossings(-2, 50 * ORBIT, "sparse", deposits=(4, 10), halo=False)
    banks = [dict(shape=np.zeros(cfg.eg_shape_words, dtype=np.int64),
                  hoe=np.zeros(cfg.eg_hoe_words, dtype=np.int64), thr=0) for _ in range(2)]
    swaps = []
    groups = [{key: np.copy(value) for key, value in banks[0].items()}]

    sc.wait_lut_init()
    sc.configure(orbit_len=ORBIT)
    sc.lock()
    shadow = 1
    for _ in range(ROUNDS):
        # new e/gamma tables and threshold in the shadow bank
        bank = banks[shadow]
        first = max(10, (sc.sync() - sc.release(0)) // CYCLES_PER_BX + 2)
        while bank["thr"] == banks[1 - shadow]["thr"]:
            bank["thr"] = int(rng.integers(0, 40))
        used = sc.eg_addresses(range(first, first + 8 * ORBIT), eg_thr=bank["thr"])
        shape_words = {a: int(rng.integers(0, 1 << 32)) for a in used["shape"][:8]}
        hoe_words = {a: int(rng.integers(0, 1 << 16)) for a in used["hoe"][:8]}
        sc.load_lut("shape", shape_words)
        sc.load_lut("hoe", hoe_words)
        for addr, value in shape_words.items():
            bank["shape"][addr] = value
        for addr, value in hoe_words.items():
            bank["hoe"][addr] = value
        sc.write(REG_EG_THR, bank["thr"])

        # commit at a random orbit ahead, away from every BX 0 release
        now = sc.sync()
        if not 6 <= (now - sc.release(0)) % (CYCLES_PER_BX * ORBIT) < CYCLES_PER_BX * ORBIT - 12:
            now = sc.wait(20)
        orbit = (now - sc.release(0)) // (CYCLES_PER_BX * ORBIT) + 1 + int(rng.integers(0, 3))
        if sc.release(orbit * ORBIT) - now < 30:
            orbit += 1
        sc.commit(orbit)
        swaps.append(orbit * ORBIT)
        groups.append({key: np.copy(value) for key, value in bank.items()})
        sc.poll(REG_LUT_STATUS, 0, mask=2, ready_by=sc.release(orbit * ORBIT) + COMMIT_HOLD)
        sc.sync()
        shadow ^= 1
    sc.end_after(swaps[-1] + 2 * ORBIT)

    def one_bank_per_crossing(model):
        period = 0
        told = 0
        checked = 0
        for xing in model.crossings:
            if xing.number < 10:
                continue
            while period < len(swaps) and xing.number >= swaps[period]:
                period += 1
            assert xing.bank == period % 2, xing.number
            if xing.frames is None or not xing.result.eg_sent:
                continue
            checked += 1
            mine = recompute(cfg, xing, groups[period])
            other = recompute(cfg, xing, groups[period - 1] if period else banks[1])

            def key(result):
                return [(c.et, c.shape, c.shape_pass, c.hoe_pass) for c in result.eg_sent]

            assert key(mine) == key(xing.result), xing.number
            told += int(key(other) != key(mine))
        assert period == len(swaps)
        assert checked > 300 and told > checked // 2, (told, checked)

    sc.check(one_bank_per_crossing)
