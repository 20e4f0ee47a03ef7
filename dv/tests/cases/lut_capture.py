import numpy as np

from dtau_model import *  # noqa: F401,F403
from dtau_model import algorithm, generators, scrub
from dtau_model.block import AXI_READY
from dtau_model.lut_errors import CAL, upset, upset_all_replicas

SEED = 31
ORBIT = 16
ACTIVE = 1
ROW_CROSSING = 20
ROW_SEEDS = [(6, 6, 300), (6, 12, 250), (6, 18, 200), (6, 24, 150)]   # ranks 0 to 3
DELAY_SEED = (8, 15, 220)
DELAY_CROSSINGS = [30, 36]
CAPTURE_DELAY = 5     # AR handshake cycles after the lookup from which the capture is seen
LAST = DELAY_CROSSINGS[-1] + 4
CAPTURE_VALID = 1 << 31


def capture(lut, bank, replica, addr):
    return CAPTURE_VALID | (lut & 3) << 29 | bank << 28 | replica << 26 | (lut >> 2) << 25 | addr


def kept_seeds(cfg, grid):
    cal = np.full(cfg.cal_words, CAL_DEFAULT, dtype=np.int64)
    iso = np.zeros(cfg.iso_words, dtype=np.int64)
    pileup = np.zeros((8, cfg.pileup_bins), dtype=np.int64)
    valid = np.ones(grid.shape, dtype=bool)
    return algorithm.process(cfg, grid & cfg.et_mask, valid, 0, 0, cal, iso, pileup, True).kept


def lookup_cycle(sc, number, row):
    return sc.release(number) + scrub.CAL_LOOKUP + row - sc.cfg.halo_rows


def build(sc):
    cfg = sc.cfg
    rng = sc.rng

    # four seeds in one row, then one lone seed per delay crossing
    for number in range(-2, LAST + 1):
        sc.towers(number, generators.empty(cfg))
    for row, col, et in ROW_SEEDS:
        sc.deposit(ROW_CROSSING, row, col, et)
    for number in DELAY_CROSSINGS:
        sc.deposit(number, *DELAY_SEED)
    ranked = kept_seeds(cfg, sc.content[ROW_CROSSING])
    assert [(c.row, c.col, c.row_rank) for c in ranked] == [
        (row, col, rank) for rank, (row, col, _) in enumerate(ROW_SEEDS)]
    words = [c.cal_addr for c in ranked]
    delay_word = kept_seeds(cfg, sc.content[DELAY_CROSSINGS[0]])[0].cal_addr
    assert len(set(words + [delay_word])) == len(words) + 1

    # factors away from 1.0, so a defaulted lookup shows in the calibrated ET
    factors = {addr: int(rng.integers(300, 1000)) for addr in words + [delay_word]}
    sc.wait_lut_init()
    sc.load_lut("cal", factors)
    sc.configure(orbit_len=ORBIT)
    sc.commit(0)
    sc.sync()
    sc.lock()

    # PORT OF EACH RANK
    # Rank 2 reads replica 2, the only bad copy of its word. Rank 1 reads replica 1, the
    # only good copy of its word. The capture therefore names replica 2.
    sc.run_to(ROW_CROSSING, -3)
    upset(sc, CAL, ACTIVE, 2, words[2], [1, 8])
    for replica in (0, 2, 3):
        upset(sc, CAL, ACTIVE, replica, words[1], [3, 12])
    sc.run_to(ROW_CROSSING, 60)
    sc.read(REG_LUT_ERR_CAPTURE, expect=capture(CAL, ACTIVE, 2, words[2]))
    sc.read(REG_ERR_STICKY, mask=1 << ERR_LUT_DED, expect=1 << ERR_LUT_DED)

    # CAPTURE DELAY
    # One lookup error in each delay crossing, read once with the AR handshake in the first
    # cycle that sees the capture and once in the cycle before, so a capture written one
    # edge early or late fails the case.
    sc.run_to(DELAY_CROSSINGS[0], -3)
    upset_all_replicas(sc, CAL, ACTIVE, delay_word, [5, 10])
    expected = capture(CAL, ACTIVE, 0, delay_word)
    reads = []
    for number, offset in zip(DELAY_CROSSINGS, (CAPTURE_DELAY, CAPTURE_DELAY - 1)):
        sc.sync()
        sc.run_to(number, -10)
        sc.write(REG_LUT_ERR_CAPTURE, 0)
        sc.sync()
        handshake = lookup_cycle(sc, number, DELAY_SEED[0]) + offset
        sc.at(handshake - AXI_READY)
        value = expected if offset == CAPTURE_DELAY else 0
        reads.append((handshake, value, sc.read(REG_LUT_ERR_CAPTURE, expect=value)))
    sc.end_after(LAST)

    def ports_and_delay(model):
        row = {c.row_rank: c for c in model.crossing(ROW_CROSSING).result.kept}
        assert sorted(row) == [0, 1, 2, 3]
        for rank, cand in row.items():
            factor = CAL_DEFAULT if rank == 2 else factors[cand.cal_addr]
            assert cand.q_lut == (rank == 2), rank
            assert cand.cal_et == min(cand.raw_et * factor >> 8, CAL_MAX), rank
        assert model.crossing(ROW_CROSSING).result.lut_flags == 2

        for handshake, value, op in reads:
            assert op.timed is None and op.handshake == (handshake, handshake), op.handshake
            assert op.mask == 0xFFFFFFFF and op.data == value, (handshake, hex(op.data))

    sc.check(ports_and_delay)
