import numpy as np

from dtau_model import *  # noqa: F401,F403
from dtau_model import algorithm, generators, scrub
from dtau_model.lut_errors import CAL, check_irq, upset

SEED = 7
ORBIT = 16
FIRST_SWAP = 2 * ORBIT   # to bank 1, the retiring bank 0 meets a lookup error
SECOND_SWAP = 8 * ORBIT  # back to bank 0, the retiring bank 1 meets scrub errors
MASKED_LINK = 3          # masked in bank 1 only, so every header names its bank
PAIR = scrub.CAL_LOOKUP + 8   # scrub pair of the looked-up calibration bank, R + 37


def cal_address(cfg, grid):
    valid = np.ones(grid.shape, dtype=bool)
    cal = np.full(cfg.cal_words, CAL_DEFAULT, dtype=np.int64)
    iso = np.zeros(cfg.iso_words, dtype=np.int64)
    pileup = np.zeros((8, cfg.pileup_bins), dtype=np.int64)
    result = algorithm.process(cfg, grid & cfg.et_mask, valid, 0, 0, cal, iso, pileup, True)
    return result.kept[0].cal_addr


def build(sc):
    cfg = sc.cfg
    sc.random_crossings(-2, SECOND_SWAP + 12, "sparse", deposits=(1, 6), halo=False)

    # the same cluster in the last crossing of the retiring bank and the first of the new one
    for number in (FIRST_SWAP - 1, FIRST_SWAP, SECOND_SWAP, SECOND_SWAP + 1):
        sc.towers(number, generators.empty(cfg))
        sc.deposit(number, 7, 10, 180)
    for number in list(range(FIRST_SWAP - 5, FIRST_SWAP - 1)) + list(range(SECOND_SWAP - 5,
                                                                        SECOND_SWAP)):
        sc.towers(number, generators.empty(cfg))
    addr = cal_address(cfg, sc.content[FIRST_SWAP])

    # Bank 1 gets no window access before its scrub errors but one whose issue cycle is
    # fixed, so its scrub address is known to the cycle.
    sc.wait_lut_init()
    sc.write(REG_LINK_MASK0, 1 << MASKED_LINK)
    sc.write(REG_IRQ_ENABLE, 1 << ERR_LUT_DED)
    sc.configure(orbit_len=ORBIT)
    sc.lock()
    sc.commit(FIRST_SWAP // ORBIT)

    # LOOKUP ERROR IN THE RETIRING BANK
    # The lookups of the last bank-0 crossing run after the swap release. Its only seed
    # has rank 0 in its row and reads replica 0, which the window reads too.
    sc.run_to(FIRST_SWAP - 1, -3)
    upset(sc, CAL, 0, 0, addr, [4, 11])
    sc.run_to(FIRST_SWAP, 50)
    sc.read(REG_LUT_STATUS, expect=1 | 2 | 4)
    sc.run_to(FIRST_SWAP, 75)
    sc.read(REG_LUT_STATUS, expect=1 | 4)
    sc.read(REG_LUT_ERR_CAPTURE, expect=1 << 31 | 0 << 28 | 0 << 26 | addr)
    sc.read(REG_LUT_ERR_COUNT)
    sc.read(REG_ERR_STICKY, mask=1 << ERR_LUT_DED, expect=1 << ERR_LUT_DED)
    check_irq(sc, 1)
    sc.read(WIN_CAL_SHADOW + 4 * addr, resp=SLVERR)

    # A read of the active bank taken at R + 37 reaches it during the next crossing's
    # lookups, so it waits for R + 47 and always takes that crossing's scrub pair.
    sc.sync()
    sc.run_to((sc.now - sc.release(0)) // CYCLES_PER_BX + 1, PAIR)
    sc.read(WIN_CAL_ACTIVE + 4 * addr, expect=CAL_DEFAULT)

    # a window write replaces the word in every replica, then the errors are cleared
    sc.write(WIN_CAL_SHADOW + 4 * addr, CAL_DEFAULT)
    sc.read(WIN_CAL_SHADOW + 4 * addr, expect=CAL_DEFAULT)
    sc.sync()
    sc.wait(20)
    sc.write(REG_LUT_ERR_CAPTURE, 0)
    sc.write(REG_LUT_ERR_COUNT, 0)
    sc.write(REG_ERR_STICKY, 1 << ERR_LUT_DED)
    sc.sync()
    sc.wait(20)
    check_irq(sc, 0)
    sc.read(REG_LUT_ERR_CAPTURE, expect=0)
    sc.read(REG_LUT_ERR_COUNT, expect=0)
    sc.write(REG_LINK_MASK0, 0)
    sc.commit(SECOND_SWAP // ORBIT)

    # SCRUB ERRORS IN THE RETIRING BANK
    # Replica 0 of bank 1 turns uncorrectable in every word during its last crossing, and
    # no crossing that could look it up has a candidate.
    sc.run_to(SECOND_SWAP - 1, -3)
    for word in range(cfg.cal_words):
        upset(sc, CAL, 1, 0, word, [2, 13])
    sc.run_to(SECOND_SWAP, 20)
    check_irq(sc, 1)
    sc.run_to(SECOND_SWAP, 50)
    sc.read(REG_LUT_STATUS, expect=1 | 2)
    sc.run_to(SECOND_SWAP, 75)
    sc.read(REG_LUT_STATUS, expect=1)
    # The scrubber now finds an uncorrectable word every other cycle, so the count read
    # is checked against the value of its own AR handshake cycle. The upsets land in a
    # scrub pair cycle of bank 1, and the capture names the word that this pair reads.
    sc.read(REG_LUT_ERR_COUNT)
    sc.read(REG_LUT_ERR_CAPTURE)
    sc.read(WIN_CAL_SHADOW + 4 * addr, resp=SLVERR)
    sc.read(WIN_CAL_ACTIVE + 4 * addr, expect=CAL_DEFAULT)
    sc.end_after(SECOND_SWAP + 4)

    def one_bank_each(model):
        for number in range(FIRST_SWAP - 4, SECOND_SWAP + 4):
            xing = model.crossing(number)
            assert xing.bank == int(FIRST_SWAP <= number < SECOND_SWAP), number
            assert xing.lane_valid[MASKED_LINK] == (xing.bank == 0), number
        retiring = model.crossing(FIRST_SWAP - 1).result
        assert retiring.lut_flags == 2 and retiring.sent[0].q_lut
        assert retiring.sent[0].cal_et == 180
        new = model.crossing(FIRST_SWAP).result
        assert new.lut_flags == 0 and new.sent[0].cal_et == 180 and not new.sent[0].q_lut
        for number in range(SECOND_SWAP - 5, SECOND_SWAP):
            assert not model.crossing(number).result.kept
        back = model.crossing(SECOND_SWAP).result
        assert back.lut_flags == 0 and back.sent[0].cal_et == 180 and not back.sent[0].q_lut
        counts = [op for op in model.stim.axi if op.addr == REG_LUT_ERR_COUNT and op.kind != "W"]
        assert all(op.kind == "R" and op.mask == 0xFFFFFFFF for op in counts)
        assert counts[0].data >> 16 >= 1 and counts[1].data == 0
        _, values = counts[2].timed
        scrubbed = [data >> 16 for data, _ in values]
        assert all(later - earlier == 1 for earlier, later in zip(scrubbed, scrubbed[2:]))
        assert all(data & 0xFFFF == 0 for data, _ in values)
        capture = [op for op in model.stim.axi if op.addr == REG_LUT_ERR_CAPTURE and op.kind != "W"]
        assert [op.kind for op in capture] == ["R"] * 3
        assert all(op.mask == 0xFFFFFFFF for op in capture)
        assert capture[-1].data >> 11 == (1 << 31 | 1 << 28) >> 11

    sc.check(one_bank_each)
