import numpy as np

from dtau_model import *  # noqa: F401,F403
from dtau_model import algorithm, generators, scrub
from dtau_model.lut_errors import CAL, HOE, SHAPE, upset, upset_all_replicas

SEED = 23
ORBIT = 16
CAL_CROSSING = 24      # five candidates in core rows 0 to 2
EG_CROSSING = 40       # three e/gamma candidates, ranks 0 to 2 on port 0
CAL_DEPOSITS = [(4, 6, 120), (4, 22, 90), (5, 12, 150), (5, 28, 60), (6, 17, 200)]
EG_DEPOSITS = [(5, 8, 300), (7, 19, 200), (10, 28, 100)]
# field value before and after the events of each read, in read order
BURSTS = [(0, 8), (0, 4), (4, 9), (8, 14)]


def candidates(sc, number):
    cfg = sc.cfg
    grid = sc.content[number]
    cal = np.full(cfg.cal_words, CAL_DEFAULT, dtype=np.int64)
    iso = np.zeros(cfg.iso_words, dtype=np.int64)
    pileup = np.zeros((8, cfg.pileup_bins), dtype=np.int64)
    valid = np.ones((cfg.grid_rows, cfg.grid_cols), dtype=bool)
    return algorithm.process(cfg, grid & cfg.et_mask, valid, 0, 0, cal, iso, pileup, True,
                             hoe=grid >> HOE_LSB & HOE_MASK,
                             fine_grain=grid >> FINE_GRAIN_BIT & 1)


def shadow_scrub_address(sc, lut, cycle):
    """Address that a bank without lookups or window accesses scrubs in an even cycle."""
    start = sc.reset_release + scrub.CYCLE0_DELAY + scrub.init_words(sc.cfg, lut)
    assert (cycle - start) % 2 == 0 and cycle >= start
    return (cycle - start) // 2 % len(scrub.scrub_order(sc.cfg, lut))


def build(sc):
    cfg = sc.cfg
    for number, deposits in ((CAL_CROSSING, CAL_DEPOSITS), (EG_CROSSING, EG_DEPOSITS)):
        sc.towers(number, generators.empty(cfg))
        for row, col, et in deposits:
            sc.deposit(number, row, col, et)
    cal_result = candidates(sc, CAL_CROSSING)
    eg_result = candidates(sc, EG_CROSSING)
    cal_words = sorted({c.cal_addr for c in cal_result.kept})
    eg_words = [(c.shape_addr, c.hoe_addr) for c in eg_result.eg_sent]

    # No window access is made in this case, so every bank without lookups scrubs in the
    # even cycles from the end of its init pass.
    sc.wait_lut_init()
    sc.wait(40)
    scrub_at = sc.now + 2 + sc.now % 2

    # SCRUB ERRORS, CALIBRATION
    # Single-bit upsets in every replica of both banks meet one scrub read each, so eight
    # corrected events are passed on one per cycle from scrub_at + 3.
    sc.at(scrub_at - 2)
    address = shadow_scrub_address(sc, CAL, scrub_at)
    for bank in (0, 1):
        upset_all_replicas(sc, CAL, bank, address, [int(sc.rng.integers(0, 15))])
    sc.at(scrub_at + 5)
    sc.read(REG_LUT_ERR_COUNT)
    sc.sync()
    sc.wait(40)

    # SCRUB ERRORS, SHOWER SHAPE AND H/E
    # Double-bit upsets in both replicas of bank 1 give four uncorrectable events.
    scrub_at = sc.now + 2 + sc.now % 2
    sc.at(scrub_at - 2)
    upset_all_replicas(sc, SHAPE, 1, shadow_scrub_address(sc, SHAPE, scrub_at), [3, 30])
    upset_all_replicas(sc, HOE, 1, shadow_scrub_address(sc, HOE, scrub_at), [5, 17])
    sc.at(scrub_at + 5)
    sc.read(REG_LUT_ERR_COUNT)
    sc.sync()

    sc.configure(orbit_len=ORBIT)
    sc.lock()

    # LOOKUP ERRORS, CALIBRATION
    # Every replica of each word of the candidates is uncorrectable, so the five lookups
    # at R + 29, 30 and 31 pass on their events from R + 32 to R + 36.
    sc.run_to(CAL_CROSSING, -3)
    for word in cal_words:
        upset_all_replicas(sc, CAL, 0, word, [2, 9])
    sc.run_to(CAL_CROSSING, scrub.CAL_LOOKUP + 5)
    sc.read(REG_LUT_ERR_COUNT)
    sc.sync()

    # LOOKUP ERRORS, SHOWER SHAPE AND H/E
    # Single-bit upsets in replica 0 of the words of ranks 0 to 2, looked up at R + 43, 44
    # and 45 by port 0, give six corrected events passed on from R + 46 to R + 51.
    sc.run_to(EG_CROSSING, -3)
    for word in sorted({shape for shape, _ in eg_words}):
        upset(sc, SHAPE, 0, 0, word, [int(sc.rng.integers(0, 39))])
    for word in sorted({hoe for _, hoe in eg_words}):
        upset(sc, HOE, 0, 0, word, [int(sc.rng.integers(0, 22))])
    sc.run_to(EG_CROSSING, scrub.EG_LOOKUP + 5)
    sc.read(REG_LUT_ERR_COUNT)
    sc.end_after(EG_CROSSING + 1)

    def placed(model):
        kept = model.crossing(CAL_CROSSING).result.kept
        assert sorted(c.phi for c in kept) == [0, 0, 1, 1, 2], kept
        assert all(c.q_lut for c in kept)
        sent = model.crossing(EG_CROSSING).result.eg_sent
        assert len(sent) == len(EG_DEPOSITS)
        assert [(c.shape_addr, c.hoe_addr) for c in sent] == eg_words
        # Each read must fall strictly inside its burst, where the field climbs by one every
        # cycle, so that a delay one cycle off changes the value read.
        reads = [op for op in model.stim.axi if op.addr == REG_LUT_ERR_COUNT]
        assert len(reads) == 4
        for op, shift, (low, high) in zip(reads, (0, 16, 16, 0), BURSTS):
            assert op.timed is None and op.mask == 0xFFFFFFFF, op.timed
            assert low < op.data >> shift & 0xFFFF < high, (hex(op.data), low, high)

    sc.check(placed)
