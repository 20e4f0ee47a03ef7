from dtau_model import *  # noqa: F401,F403
from dtau_model.block import AXI_WIN_DONE
from dtau_model.scenario import jet_words

SEED = 53
ORBIT = 16
WORD = 0x9C
EARLY_WORD = 7
JET_THR = 33


def bx0(sc, orbit):
    return sc.release(orbit * ORBIT)


def at_quiet(sc, cycle):
    assert sc.axi_free <= cycle, (sc.axi_free, cycle)
    return sc.at(cycle)


def build(sc):
    cfg = sc.cfg
    last = cfg.jet_words - 1

    # during the init pass: accesses wait for it and see the default, bits [31:20] read 0
    sc.read(REG_CAPS, mask=1 << 3, expect=1 << 3)
    sc.read(WIN_JET_SHADOW + 4 * WORD, expect=JET_DEFAULT, note="during init")
    sc.write(WIN_JET_SHADOW + 4 * EARLY_WORD, 0xFFFFFFFF, note="during init")
    sc.read(WIN_JET_SHADOW + 4 * EARLY_WORD, expect=0xFFFFF)
    sc.read(WIN_JET_ACTIVE + 4 * last, expect=JET_DEFAULT)
    sc.wait_lut_init()

    # read-only copies and addresses beyond the LUT
    sc.write(WIN_JET_ACTIVE + 4 * EARLY_WORD, 1, resp=SLVERR)
    for addr in (WIN_JET_SHADOW + 4 * cfg.jet_words, WIN_JET_SHADOW + 0xFFC,
                 WIN_JET_ACTIVE + 4 * cfg.jet_words, WIN_JET_ACTIVE + 0xFFC,
                 WIN_JET_ACTIVE + 0x1000):
        sc.write(addr, 1, resp=SLVERR)
        sc.read(addr, resp=SLVERR)
    sc.read(WIN_JET_ACTIVE + 4 * EARLY_WORD, expect=JET_DEFAULT)
    sc.write(REG_JET_THR, 0xFFFFFFFF)
    sc.read(REG_JET_THR, expect=0x1FF)
    sc.read(REG_JET_DROP_COUNT, expect=0)
    sc.write(REG_JET_DROP_COUNT, 0)

    # a commit: shadow writes of the group are refused while it is pending
    sc.random_crossings(-2, 16 * ORBIT, "sparse", deposits=(2, 8), halo=False)
    sc.write(REG_JET_THR, JET_THR)
    sc.write(WIN_JET_SHADOW + 4 * WORD, 0x12345)
    sc.configure(orbit_len=ORBIT)
    sc.lock()
    swap = 8
    at_quiet(sc, bx0(sc, swap) - 6 * ORBIT * CYCLES_PER_BX + 40)
    sc.read(WIN_JET_ACTIVE + 4 * WORD, expect=JET_DEFAULT, note="under traffic")
    sc.commit(swap)
    for addr in (REG_JET_THR, WIN_JET_SHADOW + 4 * WORD, WIN_JET_SHADOW):
        sc.write(addr, 5, resp=SLVERR, note="pending")
    sc.read(REG_JET_THR, expect=JET_THR)
    sc.read(WIN_JET_SHADOW + 4 * WORD, expect=0x12345)
    sc.read(WIN_JET_ACTIVE + 4 * WORD, expect=JET_DEFAULT)
    at_quiet(sc, bx0(sc, swap) + COMMIT_HOLD - AXI_WIN_DONE - 20)
    sc.write(WIN_JET_SHADOW + 4 * WORD, 7, resp=SLVERR, note="just before the swap")
    at_quiet(sc, bx0(sc, swap) + COMMIT_HOLD - 6)
    sc.write(REG_JET_THR, 7, resp=SLVERR, note="last pending cycles")

    # after the commit: the retired bank is the shadow
    at_quiet(sc, bx0(sc, swap) + COMMIT_HOLD + 8)
    sc.read(REG_JET_THR, expect=0)
    sc.write(REG_JET_THR, 44, resp=OKAY, note="first cycles after pending")
    sc.read(WIN_JET_ACTIVE + 4 * WORD, expect=0x12345)
    sc.read(WIN_JET_SHADOW + 4 * WORD, expect=JET_DEFAULT)
    sc.read(WIN_JET_ACTIVE + 4 * EARLY_WORD, expect=0xFFFFF)
    sc.write(WIN_JET_SHADOW + 4 * WORD, 0xFFF00ABC, resp=OKAY)
    sc.read(WIN_JET_SHADOW + 4 * WORD, expect=0xABC)
    sc.read(REG_JET_THR, expect=44)
    sc.end_after(14 * ORBIT)

    def threshold_by_bank(model):
        low = {0: 0, 1: 0}
        for xing in model.crossings:
            bank = int(xing.number >= swap * ORBIT)
            assert xing.bank == bank
            if xing.frames is None or xing.number < 10:
                continue
            for jet in jet_words(cfg, xing):
                seed = xing.et[jet.phi + cfg.halo_rows, jet.eta + cfg.halo_cols]
                low[bank] += int(seed <= JET_THR)
        assert low[0] > 0 and low[1] == 0, low

    sc.check(threshold_by_bank)
