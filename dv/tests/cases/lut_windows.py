from dtau_model import *  # noqa: F401,F403


def build(sc):
    cfg = sc.cfg
    sc.wait_lut_init()

    # values after init in both banks
    for index in (0, 1, cfg.cal_words - 1):
        sc.read(WIN_CAL_SHADOW + 4 * index, expect=CAL_DEFAULT)
        sc.read(WIN_CAL_ACTIVE + 4 * index, expect=CAL_DEFAULT)
    for index in (0, cfg.iso_words - 1):
        sc.read(WIN_ISO_SHADOW + 4 * index, expect=0)
        sc.read(WIN_ISO_ACTIVE + 4 * index, expect=0)
    pileup = OKAY if cfg.has_pileup else SLVERR
    sc.read(WIN_PU_SHADOW + 4 * (32 * 7 + 17), resp=pileup)
    sc.read(WIN_PU_ACTIVE, resp=pileup)

    # shadow writes, active copies read-only
    sc.write(WIN_CAL_SHADOW + 4 * 5, 0xFFFFFFFF)
    sc.read(WIN_CAL_SHADOW + 4 * 5, expect=0x3FF)
    sc.read(WIN_CAL_ACTIVE + 4 * 5, expect=CAL_DEFAULT)
    sc.write(WIN_ISO_SHADOW + 4 * 1234, 0xFFFFFFFF)
    sc.read(WIN_ISO_SHADOW + 4 * 1234, expect=0x3FFFF)
    sc.write(WIN_PU_SHADOW + 4 * (32 * 3 + 2), 0x1AB, resp=pileup)
    sc.write(WIN_CAL_ACTIVE, 1, resp=SLVERR)
    sc.write(WIN_PU_SHADOW + 4 * 18, 1, resp=SLVERR)
    sc.write(WIN_ISO_ACTIVE, 1, resp=SLVERR)
    sc.write(REG_SEED_THR, 77)

    # commit and swap: the active copy takes the new words, the shadow the retired ones
    sc.configure(orbit_len=16)
    sc.lock()
    sc.commit(1)
    sc.run_to(16 + 8)
    sc.read(REG_LUT_STATUS, expect=1 | 4)
    sc.read(WIN_CAL_ACTIVE + 4 * 5, expect=0x3FF)
    sc.read(WIN_CAL_SHADOW + 4 * 5, expect=CAL_DEFAULT)
    sc.read(WIN_ISO_ACTIVE + 4 * 1234, expect=0x3FFFF)
    sc.read(WIN_ISO_SHADOW + 4 * 1234, expect=0)
    sc.read(REG_SEED_THR, expect=0)
    if cfg.has_pileup:
        sc.read(WIN_PU_ACTIVE + 4 * (32 * 3 + 2), expect=0xAB)
    sc.end()

    def bank_in_tag(model):
        for xing in model.crossings:
            assert xing.bank == (1 if xing.number >= 16 else 0)

    sc.check(bank_in_tag)
