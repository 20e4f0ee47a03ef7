from dtau_model import *  # noqa: F401,F403
from dtau_model.lut_errors import HOE, JET, check_irq, scrub_pass_cycles, upset, upset_all_replicas
from dtau_model.scenario import jet_summary, jet_words

SEED = 67
SHADOW_WORD = 0xA7
CAPTURE_VALID = 1 << 31
TOWER = (7, 13, 150)
CODE_BITS = {HOE: 22, JET: 26}


def capture(lut, bank, replica, addr):
    return CAPTURE_VALID | (lut & 3) << 29 | bank << 28 | replica << 26 | (lut >> 2) << 25 | addr


def double(rng, lut):
    bits = CODE_BITS[lut]
    first = int(rng.integers(0, bits))
    return [first, (first + 1 + int(rng.integers(0, bits - 1))) % bits]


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

    # double-bit upset in jet bank 1 (the shadow) replica 1, found by the scrubber; window
    # reads take replica 0 and do not see it
    upset(sc, JET, 1, 1, SHADOW_WORD, double(rng, JET))
    sc.wait(scrub_pass_cycles(cfg, JET) + 100)
    sc.read(REG_LUT_ERR_CAPTURE, expect=capture(JET, 1, 1, SHADOW_WORD))
    sc.read(REG_ERR_STICKY, mask=1 << ERR_LUT_DED, expect=1 << ERR_LUT_DED)
    sc.read(REG_LUT_ERR_COUNT)
    sc.read(WIN_JET_SHADOW + 4 * SHADOW_WORD, expect=JET_DEFAULT)
    check_irq(sc, 1)

    # a window write replaces the word, then capture and sticky bit are cleared
    sc.write(WIN_JET_SHADOW + 4 * SHADOW_WORD, 0x0F0F0)
    sc.sync()
    sc.wait(20)
    sc.write(REG_LUT_ERR_CAPTURE, 0)
    sc.write(REG_ERR_STICKY, 1 << ERR_LUT_DED)
    sc.read(REG_LUT_ERR_CAPTURE, expect=0)
    sc.read(WIN_JET_SHADOW + 4 * SHADOW_WORD, expect=0x0F0F0)
    sc.sync()
    sc.wait(20)
    check_irq(sc, 0)

    # H/E and jet words of one crossing, both uncorrectable in every replica of the active
    # bank: rank 0 of each reads them in the same cycle, and H/E comes first in the capture
    both = (sc.now - sc.release(0)) // CYCLES_PER_BX + 2
    sc.deposit(both, *TOWER)
    hoe_word = sc.eg_addresses([both])["hoe"][0]
    jet_word = list(sc.jet_addresses([both]))[0]
    sc.run_to(both, -3)
    upset_all_replicas(sc, HOE, 0, hoe_word, double(rng, HOE))
    upset_all_replicas(sc, JET, 0, jet_word, double(rng, JET))
    sc.run_to(both, 60)
    check_irq(sc, 1)
    sc.read(REG_LUT_ERR_CAPTURE, expect=capture(HOE, 0, 0, hoe_word))
    sc.read(WIN_JET_ACTIVE + 4 * jet_word, resp=SLVERR)
    sc.end(20)

    def capture_codes(model):
        reads = [op for op in model.stim.axi if op.addr == REG_LUT_ERR_CAPTURE and op.kind == "R"]
        assert [(op.data, op.mask) for op in reads] == [
            (capture(JET, 1, 1, SHADOW_WORD), 0xFFFFFFFF), (0, 0xFFFFFFFF),
            (capture(HOE, 0, 0, hoe_word), 0xFFFFFFFF)], reads
        xing = model.crossing(both)
        [jet] = jet_words(cfg, xing)
        summary = jet_summary(xing)
        assert jet.q_lut and jet.cal_et == TOWER[2] and summary["lut_ded"] == 1
        assert xing.result.eg_lut_flags == 1 << 3 and xing.result.lut_flags == 0

    sc.check(capture_codes)
