from dtau_model import *  # noqa: F401,F403
from dtau_model import generators
from dtau_model.frames import ieta_bin
from dtau_model.lut_errors import PILEUP, check_irq, scrub_pass_cycles, upset

SEED = 19
ORBIT = 16
ACTIVE = 1
SHADOW = 0
SINGLE_AT = 20    # a single-bit upset in the entry of the candidate's column
DOUBLE_AT = 26    # a double-bit upset, read by every crossing from here on
MASS_AT = 40
SINGLE_COL = 9
DOUBLE_COL = 24


def build(sc):
    cfg = sc.cfg
    rng = sc.rng

    # ABSENT OPTION
    if not cfg.has_pileup:
        sc.read(REG_CAPS, mask=2, expect=0)
        sc.wait_lut_init()
        for base in (WIN_PU_SHADOW, WIN_PU_ACTIVE):
            for index in (0, 32 * 7 + 17):
                sc.read(base + 4 * index, resp=SLVERR)
                sc.write(base + 4 * index, 5, resp=SLVERR)
        sc.end()
        return

    # PILE-UP LUT UPSETS
    sc.read(REG_CAPS, mask=2, expect=2)
    sc.random_crossings(MASS_AT, 40, "sparse", deposits=(1, 3), halo=False)
    # Crossings in flight when an upset is made carry no tower, because every crossing
    # reads the pile-up LUT and may or may not meet it.
    for number in range(SINGLE_AT - 2, MASS_AT + 1):
        sc.towers(number, generators.empty(cfg))
        if number not in range(DOUBLE_AT - 5, DOUBLE_AT) and number < MASS_AT - 4:
            sc.deposit(number, 6, SINGLE_COL, 60)
            sc.deposit(number, 9, DOUBLE_COL, 70)
    single = ieta_bin(cfg, SINGLE_COL)
    double = ieta_bin(cfg, DOUBLE_COL)
    assert single != double

    sc.wait_lut_init()
    sc.write(REG_NTT_THR, 40)
    # Each write waits for the one before, so the scrub phase of bank 1 stays known to a
    # few cycles.
    for index in sorted(32 * b + i for b in range(8) for i in (single, double)):
        sc.write(WIN_PU_SHADOW + 4 * index, 3 + index % 32)
        sc.sync()
    sc.write(REG_IRQ_ENABLE, 1 << ERR_LUT_DED)
    sc.configure(orbit_len=ORBIT)
    sc.commit(0)
    sc.write(WIN_PU_SHADOW + 4 * single, 1, resp=SLVERR, note="pending")
    sc.sync()
    sc.lock()

    sc.run_to(10)
    sc.read(WIN_PU_SHADOW + 4 * single, expect=0)
    sc.read(WIN_PU_ACTIVE + 4 * (32 * 5 + single), expect=3 + single)
    sc.run_to(SINGLE_AT, -3)
    upset(sc, PILEUP, ACTIVE, 0, single, [int(rng.integers(0, 13))])
    sc.run_to(DOUBLE_AT, -12)
    check_irq(sc, 0)
    # Each crossing since the single-bit upset has counted it once, and the count climbs
    # at every lookup, so the read is checked at its own AR handshake cycle.
    sc.read(REG_LUT_ERR_COUNT)
    sc.run_to(DOUBLE_AT, -3)
    upset(sc, PILEUP, ACTIVE, 0, double, [1, 12])
    sc.run_to(DOUBLE_AT, 60)
    check_irq(sc, 1)

    # Every entry of both banks but those that crossings read, for the scrub pass
    # length. Only the scrub reads count these, once each.
    sc.run_to(MASS_AT, -2)
    for bank in (ACTIVE, SHADOW):
        for b in range(8):
            for i in range(cfg.pileup_bins):
                if bank == SHADOW or b > 0:
                    upset(sc, PILEUP, bank, 0, 32 * b + i, [int(rng.integers(0, 13))])

    # Every crossing since the single-bit upset may have met it until the scrubber
    # rewrote it, so the count is cleared once that is over and read again.
    sc.at(sc.release(MASS_AT) + scrub_pass_cycles(cfg, PILEUP) + 20)
    sc.read(REG_LUT_ERR_CAPTURE, expect=1 << 31 | PILEUP << 29 | ACTIVE << 28 | double)
    sc.read(REG_ERR_STICKY, mask=1 << ERR_LUT_DED, expect=1 << ERR_LUT_DED)
    sc.sync()
    clear_at = (sc.now - sc.release(0)) // CYCLES_PER_BX + 1
    sc.run_to(clear_at, 18)
    sc.write(REG_LUT_ERR_COUNT, 0)
    sc.run_to(clear_at + 30, 18)
    sc.read(REG_LUT_ERR_COUNT)
    sc.read(WIN_PU_ACTIVE + 4 * double, resp=SLVERR)
    sc.read(WIN_PU_ACTIVE + 4 * single, expect=3 + single)
    sc.end()

    def pileup_upsets_seen(model):
        for number in range(SINGLE_AT, MASS_AT - 4):
            if number in range(DOUBLE_AT - 5, DOUBLE_AT):
                continue
            result = model.crossing(number).result
            assert result.ntt_comp == 0
            by_col = {c.col: c for c in result.sent}
            assert by_col[SINGLE_COL].raw_et == 60 - 3 - single
            if number < DOUBLE_AT:
                assert by_col[DOUBLE_COL].raw_et == 70 - 3 - double
                assert not by_col[SINGLE_COL].q_lut
            else:
                assert by_col[DOUBLE_COL].raw_et == 70
                assert all(c.q_lut for c in result.sent)
                assert result.lut_flags & 1 << 5
        assert model.crossing(SINGLE_AT).result.lut_flags == 1 << 4
        first = [op for op in model.stim.axi if op.addr == REG_LUT_ERR_COUNT][0]
        values = [data for data, _ in first.timed[1]] if first.timed else [first.data]
        assert all(data >> 16 == 0 and data & 0xFFFF > 0 for data in values), values

    sc.check(pileup_upsets_seen)
