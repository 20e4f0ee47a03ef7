import numpy as np

from dtau_model import *  # noqa: F401,F403
from dtau_model import generators
from dtau_model.frames import ieta_bin
from dtau_model.scenario import jet_words, sums_summary, sums_words

SEED = 71
ORBIT = 32
CROSSINGS = 48     # per bank
NTT_THR = 10
JET_THR = 40


def value(code):
    return code - 0x10000 if code >> 15 else code


def rounded(total):
    half = 1 << 13
    return (total + half) >> 14 if total >= 0 else -((-total + half) >> 14)


def random_bank(cfg, rng):
    return dict(coefs=[int(w) for w in rng.integers(0, 1 << 32, size=cfg.core_rows)],
                sum_thr=int(rng.integers(0, 60)), ht_thr=int(rng.integers(1000, 4000)),
                pileup=rng.integers(0, 41, size=(8, cfg.pileup_bins)))


def build(sc):
    cfg = sc.cfg
    rng = sc.rng
    banks = [random_bank(cfg, rng) for _ in range(2)]
    core_towers = cfg.core_rows * cfg.core_cols

    sc.wait_lut_init()
    sc.configure(orbit_len=ORBIT)
    sc.write(REG_NTT_THR, NTT_THR)
    sc.write(REG_JET_THR, JET_THR)
    sc.lock()
    swaps = []
    for index, bank in enumerate(banks):
        if index:
            sc.write(REG_NTT_THR, NTT_THR)
            sc.write(REG_JET_THR, JET_THR)
        sc.set_sums(sum_thr=bank["sum_thr"], ht_thr=bank["ht_thr"], coefs=bank["coefs"])
        if cfg.has_pileup:
            for nbin in range(8):
                for entry in range(cfg.pileup_bins):
                    sc.write(WIN_PU_SHADOW + 4 * (32 * nbin + entry), int(bank["pileup"][nbin, entry]))
        now = sc.sync()
        orbit = max(0, (now - sc.release(0)) // (CYCLES_PER_BX * ORBIT) + 1)
        if swaps:
            orbit = max(orbit, -(-(swaps[-1] + 2 + CROSSINGS) // ORBIT))
        if sc.release(orbit * ORBIT) - now < 30:
            orbit += 1
        sc.commit(orbit)
        swaps.append(orbit * ORBIT)
        # dense grids over every nTT bin
        for number in range(swaps[-1] + 2, swaps[-1] + 2 + CROSSINGS):
            nbin = number % 8
            ntt = core_towers if nbin == 7 else int(rng.integers(32 * nbin, 32 * nbin + 32))
            sc.towers(number, generators.dense_ntt(cfg, rng, ntt, NTT_THR))
        sc.poll(REG_LUT_STATUS, 0, mask=2, ready_by=sc.release(swaps[-1]) + COMMIT_HOLD)
        sc.sync()
    sc.end_after(swaps[-1] + 1 + CROSSINGS)

    def sums_from_towers_and_jets(model):
        entered = below = 0
        for bank, swap in zip(banks, swaps):
            pairs = [(value(w & 0xFFFF), value(w >> 16)) for w in bank["coefs"]]
            for number in range(swap + 2, swap + 2 + CROSSINGS):
                xing = model.crossing(number)
                found = sums_words(xing)
                assert all(xing.lane_valid) and xing.bank == (swaps.index(swap) + 1) % 2
                et = xing.et.copy()
                if cfg.has_pileup:
                    ntt_comp = xing.frames[0][8] >> 27 & 7
                    for col in range(cfg.grid_cols):
                        loss = int(bank["pileup"][ntt_comp, ieta_bin(cfg, col)])
                        et[:, col] = np.maximum(et[:, col] - loss, 0)
                core = et[cfg.halo_rows:cfg.grid_rows - cfg.halo_rows,
                          cfg.halo_cols:cfg.grid_cols - cfg.halo_cols]
                rows = [int(line[line > bank["sum_thr"]].sum()) for line in core]
                expected = (sum(rows), rounded(sum(t * c for t, (c, _) in zip(rows, pairs))),
                            rounded(sum(t * s for t, (_, s) in zip(rows, pairs))))
                assert (found["et"], found["ex"], found["ey"]) == expected, number

                sent = jet_words(cfg, xing)
                jets = [j for j in sent if j.cal_et > bank["ht_thr"]]
                expected = (sum(j.cal_et for j in jets),
                            rounded(sum(j.cal_et * pairs[j.phi][0] for j in jets)),
                            rounded(sum(j.cal_et * pairs[j.phi][1] for j in jets)))
                assert (found["ht"], found["mhtx"], found["mhty"]) == expected, number
                summary = sums_summary(xing)
                assert (summary["jet_count"], summary["ht_count"]) == (len(sent), len(jets)), number
                entered += len(jets)
                below += len(sent) - len(jets)
        assert entered > 50 and below > 10, (entered, below)

    sc.check(sums_from_towers_and_jets)
