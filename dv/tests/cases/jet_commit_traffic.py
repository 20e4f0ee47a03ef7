import numpy as np

from dtau_model import *  # noqa: F401,F403
from dtau_model import jets
from dtau_model.scenario import jet_words

SEED = 37
ORBIT = 16
ROUNDS = 5


def recompute(cfg, xing, group):
    found = jets.find_jets(cfg, xing.et, xing.et, xing.valid, group["thr"])
    sent, _ = jets.sort_jets(cfg, found)
    jets.calibrate_jets(sent, group["table"], True, CAL_DEFAULT)
    return [(j.phi, j.eta, j.cal_et) for j in sent]


def build(sc):
    cfg = sc.cfg
    rng = sc.rng
    sc.random_crossings(-2, 50 * ORBIT, "sparse", deposits=(4, 10), halo=False)
    banks = [dict(table=np.full(cfg.jet_words, JET_DEFAULT, dtype=np.int64), thr=0)
             for _ in range(2)]
    swaps = []
    groups = [{key: np.copy(value) for key, value in banks[0].items()}]
    checks = []

    sc.wait_lut_init()
    sc.configure(orbit_len=ORBIT)
    sc.lock()
    shadow = 1
    for _ in range(ROUNDS):
        # New jet words and JET_THR in the shadow bank. The first write follows the end of
        # the last commit at once and must be taken.
        bank = banks[shadow]
        first = max(10, (sc.sync() - sc.release(0)) // CYCLES_PER_BX + 2)
        while bank["thr"] == banks[1 - shadow]["thr"]:
            bank["thr"] = int(rng.integers(0, 60))
        used = sc.jet_addresses(range(first, first + 8 * ORBIT), jet_thr=bank["thr"])
        words = {a: int(rng.integers(0, 1 << 20)) for a in list(used)[:10]}
        addr = next(iter(words))
        sc.write(WIN_JET_SHADOW + 4 * addr, words[addr], resp=OKAY)
        checks.append(sc.read(WIN_JET_SHADOW + 4 * addr, expect=words[addr]))
        sc.load_lut("jet", words)
        for addr, value in words.items():
            bank["table"][addr] = value
        sc.write(REG_JET_THR, bank["thr"], resp=OKAY)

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
        told = checked = 0
        for xing in model.crossings:
            if xing.number < 10:
                continue
            while period < len(swaps) and xing.number >= swaps[period]:
                period += 1
            assert xing.bank == period % 2, xing.number
            if xing.frames is None:
                continue
            found = [(j.phi, j.eta, j.cal_et) for j in jet_words(cfg, xing)]
            mine = recompute(cfg, xing, groups[period])
            other = recompute(cfg, xing, groups[period - 1] if period else banks[1])
            assert found == mine, xing.number
            if found:
                checked += 1
                told += int(other != mine)
        assert period == len(swaps)
        assert checked > 300 and told > checked // 2, (told, checked)
        assert all(op.resp == OKAY for op in checks)

    sc.check(one_bank_per_crossing)
