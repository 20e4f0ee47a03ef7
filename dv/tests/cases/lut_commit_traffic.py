import numpy as np

from dtau_model import *  # noqa: F401,F403
from dtau_model import algorithm

SEED = 13
ORBIT = 16
ROUNDS = 6


def build(sc):
    cfg = sc.cfg
    rng = sc.rng
    sc.random_crossings(-2, 60 * ORBIT, "sparse", deposits=(3, 10), halo=False)
    banks = [dict(cal=np.full(cfg.cal_words, CAL_DEFAULT, dtype=np.int64),
                  iso=np.zeros(cfg.iso_words, dtype=np.int64), seed=0, ntt=0, mask=0)
             for _ in range(2)]
    swaps = []
    groups = [dict(banks[0], cal=banks[0]["cal"].copy(), iso=banks[0]["iso"].copy())]

    sc.wait_lut_init()
    sc.configure(orbit_len=ORBIT)
    sc.lock()
    shadow = 1
    for _ in range(ROUNDS):
        # a new configuration group in the shadow bank
        first = max(10, (sc.sync() - sc.release(0)) // CYCLES_PER_BX + 2)
        cal_words, iso_words = sc.random_luts(range(first, first + 6 * ORBIT), entries=6)
        bank = banks[shadow]
        for addr, value in cal_words.items():
            bank["cal"][addr] = value
        for addr, value in iso_words.items():
            bank["iso"][addr] = value
        bank["seed"] = int(rng.integers(5, 60))
        bank["ntt"] = int(rng.integers(0, 30))
        while bank["mask"] in (0, banks[1 - shadow]["mask"]):
            bank["mask"] = 1 << int(rng.integers(0, cfg.num_links))
        sc.write(REG_SEED_THR, bank["seed"])
        sc.write(REG_NTT_THR, bank["ntt"])
        sc.write(REG_LINK_MASK0, bank["mask"] & 0xFFFFFFFF)
        sc.write(REG_LINK_MASK1, bank["mask"] >> 32)

        # commit at a random orbit ahead, away from every BX 0 release
        now = sc.sync()
        if not 6 <= (now - sc.release(0)) % (CYCLES_PER_BX * ORBIT) < CYCLES_PER_BX * ORBIT - 12:
            now = sc.wait(20)
        orbit = (now - sc.release(0)) // (CYCLES_PER_BX * ORBIT) + 1 + int(rng.integers(0, 3))
        if sc.release(orbit * ORBIT) - now < 30:
            orbit += 1
        sc.commit(orbit)
        swaps.append(orbit * ORBIT)
        groups.append(dict(bank, cal=bank["cal"].copy(), iso=bank["iso"].copy()))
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
            if xing.frames is None:
                continue
            checked += 1
            mine = groups[period]
            other = groups[period - 1] if period else banks[1]
            assert xing.link_valid_mask & mine["mask"] == 0, xing.number
            assert xing.link_valid_mask & other["mask"] or not other["mask"], xing.number
            pileup = np.zeros((8, cfg.pileup_bins), dtype=np.int64)
            again = algorithm.process(cfg, xing.et, xing.valid, other["seed"], other["ntt"],
                                      other["cal"], other["iso"], pileup, True)
            ours = [(c.cal_et, c.tight, c.loose) for c in xing.result.sent]
            theirs = [(c.cal_et, c.tight, c.loose) for c in again.sent]
            told += int(ours != theirs or again.ntt != xing.result.ntt)
        assert period == len(swaps)
        assert checked > 300 and told > checked // 2, (told, checked)

    sc.check(one_bank_per_crossing)
