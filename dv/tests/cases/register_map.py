from dtau_model import *  # noqa: F401,F403
from dtau_model import readout

RESET_VALUES = {
    REG_ID: ID_VALUE, REG_CTRL: 0, REG_STATUS: 0, REG_ORBIT_LEN: 3564, REG_RELEASE_LAT: 64,
    REG_SEED_THR: 0, REG_NTT_THR: 0, REG_LINK_MASK0: 0, REG_LINK_MASK1: 0, REG_ORBIT_COUNT: 0,
    REG_ERR_STICKY: 0, REG_IRQ_ENABLE: 0, REG_LUT_STATUS: 0, REG_LUT_COMMIT: 0,
    REG_LUT_ERR_COUNT: 0, REG_LUT_ERR_CAPTURE: 0, REG_DROP_COUNT: 0, REG_EG_THR: 0,
    REG_EG_DROP_COUNT: 0, REG_JET_THR: 0, REG_JET_DROP_COUNT: 0, REG_SUM_THR: 0, REG_HT_THR: 0,
    REG_SUM_COEF: 0, REG_SUM_COEF + 4: 0, REG_REGION_ID: 0, REG_EXCH_ID: 0, REG_EXCH_MASK: 0,
    REG_DITAU_THR: 0, REG_DITAU_WP: 0, REG_DITAU_DR2: 0x03FF0000,
    REG_EXCH_STATUS: 0, REG_EXCH_COUNT + 8 * 3: 0,
    REG_READOUT_EVENT: 0, REG_READOUT_L1A_COUNT: 0, REG_READOUT_LOSS_COUNT: 0,
    REG_READOUT_SKIP_COUNT: 0, REG_READOUT_ECC_COUNT: 0,
}
# busy_o is high while unlocked and reset sets the not-synchronised flag
READOUT_STATUS_AFTER_RESET = 0xC0000000
READ_ONLY = (REG_ID, REG_CAPS, REG_STATUS, REG_ORBIT_COUNT, REG_LUT_STATUS, REG_READOUT_EVENT)
WRITE_CLEARS = (REG_LUT_ERR_COUNT, REG_LUT_ERR_CAPTURE, REG_DROP_COUNT, REG_EG_DROP_COUNT,
                REG_JET_DROP_COUNT, REG_LINK_STATUS, REG_EXCH_STATUS + 8 * 2, REG_EXCH_COUNT + 8,
                REG_READOUT_L1A_COUNT, REG_READOUT_LOSS_COUNT, REG_READOUT_SKIP_COUNT,
                REG_READOUT_ECC_COUNT)
READ_WRITE = {
    REG_RELEASE_LAT: 0x3FF, REG_SEED_THR: 0x1FF, REG_NTT_THR: 0x1FF,
    REG_LINK_MASK0: 0xFFFFFFFF, REG_LINK_MASK1: 0xF, REG_IRQ_ENABLE: 0x7FFFF, REG_EG_THR: 0x1FF,
    REG_JET_THR: 0x1FF, REG_SUM_THR: 0x1FF, REG_HT_THR: 0x1FFF, REG_SUM_COEF: 0xFFFFFFFF,
    REG_SUM_COEF + 4 * 7: 0xFFFFFFFF, REG_REGION_ID: 0x3F, REG_EXCH_ID: 0x3F3F, REG_EXCH_MASK: 0xF,
    REG_DITAU_THR: 0xFFF, REG_DITAU_WP: 0xF, REG_DITAU_DR2: 0x03FF03FF,
}
# The last ones are off a word address: a register, a link, a coefficient
# row and the words of two windows.
UNMAPPED = (0x0002C, 0x00220, 0x00204 + 8 * 4, 0x00208 + 8 * 4, 0x000BC, 0x000FC, 0x00FFC, 0x00100 + 4 * 36, 0x09000, 0x11400,
            0x12000, 0x00061, 0x00102, 0x00081, 0x01002, 0x10001)


def build(sc):
    cfg = sc.cfg

    # reset values
    for addr, value in RESET_VALUES.items():
        sc.read(addr, expect=value)
    sc.read(REG_CAPS, expect=caps_value(cfg))
    sc.read(REG_READOUT_CTRL, expect=readout.ctrl_reset(cfg).word)
    sc.read(REG_READOUT_STATUS, expect=READOUT_STATUS_AFTER_RESET)
    sc.read(REG_SPY_CTRL, resp=OKAY if cfg.has_spy else SLVERR)
    for link in range(cfg.num_links):
        sc.read(REG_LINK_STATUS + 4 * link, expect=0)
    sc.read(0x40000 | REG_ID, expect=ID_VALUE)

    # read-only and unmapped
    for addr in READ_ONLY:
        sc.write(addr, 0xFFFFFFFF, resp=SLVERR)
        sc.read(addr, mask=0xFFFFFFFE if addr == REG_LUT_STATUS else 0xFFFFFFFF)
    for addr in UNMAPPED:
        sc.write(addr, 0x12345678, resp=SLVERR)
        sc.read(addr, resp=SLVERR)

    # read-write fields
    for addr, mask in READ_WRITE.items():
        sc.write(addr, 0xFFFFFFFF, resp=OKAY)
        sc.read(addr, expect=mask)
        sc.write(addr, 0x5A5A5A5A & mask)
        sc.read(addr, expect=0x5A5A5A5A & mask)
    sc.write(REG_CTRL, 0xFFFFFFFE)
    sc.read(REG_CTRL, expect=0)
    sc.write(REG_CTRL, 1)
    sc.read(REG_STATUS, expect=0)

    # orbit length limits
    for value, resp in ((15, SLVERR), (16, OKAY), (4095, OKAY), (4096, SLVERR), (0, SLVERR)):
        sc.write(REG_ORBIT_LEN, value, resp=resp)
    sc.read(REG_ORBIT_LEN, expect=4095)

    # write-clears and W1C
    for addr in WRITE_CLEARS:
        sc.write(addr, 0xFFFFFFFF, resp=OKAY)
        sc.read(addr, expect=0)
    sc.write(REG_ERR_STICKY, 0xFFFFFFFF, resp=OKAY)
    sc.read(REG_ERR_STICKY, expect=0)
    if cfg.has_spy:
        sc.write(REG_SPY_CTRL, 0, resp=OKAY)

    # pending commit without lock: shadowed writes refused
    sc.write(REG_LUT_COMMIT, 5, resp=OKAY)
    sc.read(REG_LUT_COMMIT, expect=5)
    sc.read(REG_LUT_STATUS, mask=0x6, expect=2)
    sc.write(REG_SEED_THR, 3, resp=SLVERR)
    sc.write(REG_LINK_MASK0, 3, resp=SLVERR)
    sc.write(REG_EG_THR, 3, resp=SLVERR)
    sc.write(REG_JET_THR, 3, resp=SLVERR)
    sc.write(REG_SUM_THR, 3, resp=SLVERR)
    sc.write(REG_HT_THR, 3, resp=SLVERR)
    sc.write(REG_DITAU_THR, 3, resp=SLVERR)
    sc.write(REG_DITAU_WP, 3, resp=SLVERR)
    sc.write(REG_DITAU_DR2, 3, resp=SLVERR)
    sc.write(REG_REGION_ID, 3, resp=OKAY)
    sc.write(REG_SUM_COEF, 3, resp=SLVERR)
    sc.write(REG_LUT_COMMIT, 6, resp=SLVERR)
    sc.read(REG_SEED_THR, expect=0x5A5A5A5A & 0x1FF)
    sc.read(REG_EG_THR, expect=0x5A5A5A5A & 0x1FF)
    sc.read(REG_JET_THR, expect=0x5A5A5A5A & 0x1FF)
    sc.read(REG_SUM_THR, expect=0x5A5A5A5A & 0x1FF)
    sc.read(REG_HT_THR, expect=0x5A5A5A5A & 0x1FFF)
    sc.read(REG_SUM_COEF, expect=0x5A5A5A5A)
    sc.read(REG_DITAU_THR, expect=0x5A5A5A5A & 0xFFF)
    sc.read(REG_DITAU_DR2, expect=0x5A5A5A5A & 0x03FF03FF)
    sc.read(REG_REGION_ID, expect=3)
    sc.read(REG_LUT_COMMIT, expect=5)
    sc.end(20)
