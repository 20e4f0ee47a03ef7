from dtau_model import *  # noqa: F401,F403
from dtau_model.block import AXI_WIN_DONE

SEED = 19
ORBIT = 16
SHAPE_WORD = 0x5A3
HOE_WORD = 200


def bx0(sc, orbit):
    return sc.release(orbit * ORBIT)


def at_quiet(sc, cycle):
    assert sc.axi_free <= cycle, (sc.axi_free, cycle)
    return sc.at(cycle)


def build(sc):
    cfg = sc.cfg
    shape_last = cfg.eg_shape_words - 1
    hoe_last = cfg.eg_hoe_words - 1

    # during the init pass: accesses wait for it and see the defaults
    sc.read(WIN_EG_SHAPE_SHADOW + 4 * SHAPE_WORD, expect=0, note="during init")
    sc.write(WIN_EG_SHAPE_SHADOW + 4 * 7, 0xDEADBEEF, note="during init")
    sc.read(WIN_EG_SHAPE_SHADOW + 4 * 7, expect=0xDEADBEEF)
    sc.write(WIN_EG_HOE_SHADOW + 4 * 9, 0xFFFFFFFF)
    sc.read(WIN_EG_HOE_SHADOW + 4 * 9, expect=0xFFFF)
    sc.read(WIN_EG_HOE_ACTIVE + 4 * hoe_last, expect=0)
    sc.read(WIN_EG_SHAPE_ACTIVE + 4 * shape_last, expect=0)
    sc.wait_lut_init()

    # read-only copies and addresses beyond the LUTs
    sc.write(WIN_EG_SHAPE_ACTIVE + 4 * 7, 1, resp=SLVERR)
    sc.write(WIN_EG_HOE_ACTIVE + 4 * 9, 1, resp=SLVERR)
    for addr in (WIN_EG_HOE_SHADOW + 4 * cfg.eg_hoe_words, WIN_EG_HOE_SHADOW + 0xFFC,
                 WIN_EG_HOE_ACTIVE + 4 * cfg.eg_hoe_words, WIN_EG_HOE_ACTIVE + 0xFFC):
        sc.write(addr, 1, resp=SLVERR)
        sc.read(addr, resp=SLVERR)
    sc.read(WIN_EG_SHAPE_ACTIVE + 4 * 7, expect=0)

    # a commit: shadow writes of the group are refused while it is pending
    sc.random_crossings(-2, 16 * ORBIT, "sparse", deposits=(2, 8), halo=False)
    sc.write(REG_EG_THR, 33)
    sc.write(WIN_EG_SHAPE_SHADOW + 4 * SHAPE_WORD, 0x12345678)
    sc.write(WIN_EG_HOE_SHADOW + 4 * HOE_WORD, 0xABCD)
    sc.configure(orbit_len=ORBIT)
    sc.lock()
    swap = 8
    at_quiet(sc, bx0(sc, swap) - 6 * ORBIT * CYCLES_PER_BX + 40)
    sc.commit(swap)
    for addr in (REG_EG_THR, WIN_EG_SHAPE_SHADOW + 4 * SHAPE_WORD,
                 WIN_EG_HOE_SHADOW + 4 * HOE_WORD, WIN_EG_HOE_SHADOW):
        sc.write(addr, 5, resp=SLVERR, note="pending")
    sc.read(REG_EG_THR, expect=33)
    sc.read(WIN_EG_SHAPE_SHADOW + 4 * SHAPE_WORD, expect=0x12345678)
    sc.read(WIN_EG_HOE_SHADOW + 4 * HOE_WORD, expect=0xABCD)
    at_quiet(sc, bx0(sc, swap) + COMMIT_HOLD - 8)
    sc.write(WIN_EG_HOE_SHADOW + 4 * HOE_WORD, 7, resp=SLVERR, note="last pending cycles")

    # after the commit: the retired bank is the shadow
    at_quiet(sc, bx0(sc, swap) + COMMIT_HOLD + AXI_WIN_DONE + 8)
    sc.read(REG_EG_THR, expect=0)
    sc.read(WIN_EG_SHAPE_ACTIVE + 4 * SHAPE_WORD, expect=0x12345678)
    sc.read(WIN_EG_SHAPE_SHADOW + 4 * SHAPE_WORD, expect=0)
    sc.read(WIN_EG_HOE_ACTIVE + 4 * HOE_WORD, expect=0xABCD)
    sc.read(WIN_EG_SHAPE_ACTIVE + 4 * 7, expect=0xDEADBEEF)
    sc.write(WIN_EG_HOE_SHADOW + 4 * HOE_WORD, 0x1234)
    sc.read(WIN_EG_HOE_SHADOW + 4 * HOE_WORD, expect=0x1234)
    sc.write(REG_EG_THR, 44)
    sc.read(REG_EG_THR, expect=44)
    sc.end_after(14 * ORBIT)

    def threshold_by_bank(model):
        for xing in model.crossings:
            assert xing.bank == int(xing.number >= swap * ORBIT)
        assert model.crossing(swap * ORBIT).result.eg_sent

    sc.check(threshold_by_bank)
