from dtau_model import prbs

ORBIT = 16
ZERO_LANE = 1
ONE_LANE = 2
EMPTY_LANE = 3                  # keeps its frames, which carry no towers
OTHER_LANE = 4                  # any other constant word
EXCH_ZERO = 0
EXCH_ONE = 3


def build(sc):
    sc.wait_lut_init()
    sc.wait(20)
    sc.configure(orbit_len=ORBIT)
    sc.lock()
    sc.run_to(ORBIT + 2)
    lanes = 1 << ZERO_LANE | 1 << ONE_LANE | 1 << EMPTY_LANE | 1 << OTHER_LANE
    prbs.test_write(sc, prbs.REG_LINK_TEST0, lanes)
    prbs.test_write(sc, prbs.REG_EXCH_TEST, 1 << EXCH_ZERO | 1 << EXCH_ONE)
    start = sc.now + 5
    sc.run_to(5 * ORBIT)
    reads = {lane: prbs.read_status(sc, lane) for lane in (ZERO_LANE, ONE_LANE, EMPTY_LANE,
                                                           OTHER_LANE)}
    reads.update({100 + lane: prbs.read_status(sc, lane, exchange=True)
                  for lane in (EXCH_ZERO, EXCH_ONE)})
    end = sc.end()
    count = end - start
    for lane, word, kind in ((ZERO_LANE, 0, "L"), (ONE_LANE, 0xFFFFFFFF, "L"),
                             (OTHER_LANE, 0x5A5A5A5A, "L"), (EXCH_ZERO, 0, "E"),
                             (EXCH_ONE, 0xFFFFFFFF, "E")):
        sc.link_words(lane, prbs.stream(start, count, words=[word] * count), kind=kind)

    def never_locked(model):
        for lane, ops in reads.items():
            seen = prbs.decoded(ops)
            assert seen["state"] == prbs.SEARCH, (lane, seen)
            assert seen["words"] == 0 and seen["errors"] == 0, (lane, seen)
        for xing in model.crossings:
            if xing.release > start + 20:
                assert not any(xing.lane_valid[k] for k in (ZERO_LANE, ONE_LANE, EMPTY_LANE,
                                                            OTHER_LANE)), xing.number

    sc.check(never_locked)
