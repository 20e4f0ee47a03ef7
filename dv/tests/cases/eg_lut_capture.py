from dtau_model import *  # noqa: F401,F403
from dtau_model.lut_errors import HOE, SHAPE, check_irq, scrub_pass_cycles, upset

SEED = 41
SHAPE_WORD = 0x5A3
HOE_WORD = 0x2B
CAPTURE_VALID = 1 << 31


def capture(lut, bank, replica, addr):
    return CAPTURE_VALID | (lut & 3) << 29 | bank << 28 | replica << 26 | (lut >> 2) << 25 | addr


def build(sc):
    cfg = sc.cfg
    rng = sc.rng
    sc.wait_lut_init()
    sc.write(REG_IRQ_ENABLE, 1 << ERR_LUT_DED)
    sc.configure(orbit_len=16)
    sc.lock()
    sc.run_to(10)
    check_irq(sc, 0)
    sc.wait(10)

    # double-bit upset in shower-shape bank 1 (the shadow) replica 1, found by the scrubber
    first = int(rng.integers(0, 39))
    upset(sc, SHAPE, 1, 1, SHAPE_WORD, [first, (first + 1 + int(rng.integers(0, 38))) % 39])
    sc.wait(scrub_pass_cycles(cfg, SHAPE) + 100)
    sc.read(REG_LUT_ERR_CAPTURE, expect=capture(SHAPE, 1, 1, SHAPE_WORD))
    sc.read(REG_ERR_STICKY, mask=1 << ERR_LUT_DED, expect=1 << ERR_LUT_DED)
    sc.read(REG_LUT_ERR_COUNT)
    sc.read(WIN_EG_SHAPE_SHADOW + 4 * SHAPE_WORD, expect=0)
    check_irq(sc, 1)

    # a window write replaces the word, then capture and sticky bit are cleared
    sc.write(WIN_EG_SHAPE_SHADOW + 4 * SHAPE_WORD, 0x0F0F0F0F)
    sc.sync()
    sc.wait(20)
    sc.write(REG_LUT_ERR_CAPTURE, 0)
    sc.write(REG_ERR_STICKY, 1 << ERR_LUT_DED)
    sc.read(REG_LUT_ERR_CAPTURE, expect=0)
    sc.read(WIN_EG_SHAPE_SHADOW + 4 * SHAPE_WORD, expect=0x0F0F0F0F)
    sc.sync()
    sc.wait(20)
    check_irq(sc, 0)
    sc.wait(10)

    # double-bit upset in H/E bank 0 (the active one) replica 0
    first = int(rng.integers(0, 22))
    upset(sc, HOE, 0, 0, HOE_WORD, [first, (first + 1 + int(rng.integers(0, 21))) % 22])
    sc.wait(scrub_pass_cycles(cfg, HOE) + 100)
    sc.read(REG_LUT_ERR_CAPTURE, expect=capture(HOE, 0, 0, HOE_WORD))
    sc.read(REG_ERR_STICKY, mask=1 << ERR_LUT_DED, expect=1 << ERR_LUT_DED)
    sc.read(WIN_EG_HOE_ACTIVE + 4 * HOE_WORD, resp=SLVERR)
    check_irq(sc, 1)
    sc.end(20)

    def capture_codes(model):
        reads = [op for op in model.stim.axi if op.addr == REG_LUT_ERR_CAPTURE and op.kind == "R"]
        assert [(op.data, op.mask) for op in reads] == [
            (capture(SHAPE, 1, 1, SHAPE_WORD), 0xFFFFFFFF), (0, 0xFFFFFFFF),
            (capture(HOE, 0, 0, HOE_WORD), 0xFFFFFFFF)], reads

    sc.check(capture_codes)
