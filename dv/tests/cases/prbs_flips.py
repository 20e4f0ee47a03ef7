import numpy as np

from dtau_model import REG_ERR_STICKY, REG_LINK_STATUS, prbs

ORBIT = 16
LANE = 9
EXCH_LANE = 1
SINGLES = {60: [0], 75: [31], 90: [16]}
BURST = {word: [1, 7, 30] for word in range(120, 126)}
GAPS = (150, 151, 300)
LOSS = range(700, 720)          # twenty errored words, the sixteenth loses the lock


def flip_plan():
    rng = np.random.default_rng(20)
    flips = dict(SINGLES)
    flips.update(BURST)
    for word in sorted(rng.choice(np.arange(200, 600), size=24, replace=False)):
        bits = rng.choice(32, size=int(rng.integers(1, 5)), replace=False)
        flips[int(word)] = [int(b) for b in bits]
    for word in LOSS:
        flips[word] = [int(rng.integers(0, 32))]
    return flips


def expected_counts(flips):
    """Bit errors and lock losses by the rules of the Link test section, counted by hand:
    words 0 to 8 lock the checker, the sixteenth errored word in a row loses it, and the
    checker locks again on the eighth match after the burst."""
    errors = sum(len(bits) for word, bits in flips.items() if word < LOSS.start + 16 and word > 8)
    return errors, 1


def build(sc):
    sc.random_crossings(-2, 14 * ORBIT, "sparse")
    sc.wait_lut_init()
    sc.wait(20)
    sc.configure(orbit_len=ORBIT)
    sc.lock()
    sc.run_to(ORBIT + 2)
    prbs.test_write(sc, prbs.REG_LINK_TEST0, 1 << LANE)
    prbs.test_write(sc, prbs.REG_EXCH_TEST, 1 << EXCH_LANE)
    start = sc.now + 10
    flips = flip_plan()

    sc.at(start + 40)
    early = [prbs.read_status(sc, LANE), prbs.read_status(sc, EXCH_LANE, exchange=True)]
    sc.at(start + 1000)
    late = [prbs.read_status(sc, LANE), prbs.read_status(sc, EXCH_LANE, exchange=True)]
    sc.read(REG_LINK_STATUS + 4 * LANE)
    sc.read(REG_ERR_STICKY)
    end = sc.end()
    count = end - start - len(GAPS)
    sc.link_words(LANE, prbs.stream(start, count, flips=flips, gaps=GAPS))
    sc.link_words(EXCH_LANE, prbs.stream(start + 3, count - 3, flips=flips, gaps=GAPS, start=77),
                  kind="E")

    def counts(model):
        errors, losses = expected_counts(flips)
        for ops in early:
            seen = prbs.decoded(ops)
            assert seen["state"] == prbs.LOCKED and seen["errors"] == 0, seen
        for ops in late:
            seen = prbs.decoded(ops)
            assert seen["state"] == prbs.LOCKED, seen
            assert (seen["errors"], seen["losses"]) == (errors, losses), (seen, errors)

    sc.check(counts)
