from dtau_model import *  # noqa: F401,F403
from dtau_model import scrub
from dtau_model.lut_errors import HOE, upset

SEED = 3
BANK = 1        # the shadow bank after reset, which no crossing looks up
# AR handshake of each count read after the scrub read of its upset word, and the count
TRIALS = [(4, 0), (5, 2)]


def build(sc):
    cfg = sc.cfg
    words = len(scrub.scrub_order(cfg, HOE))

    # With no lookup and no window access the bank starts a pair every other cycle from
    # the end of its init pass, and each pair reads the next address.
    origin = sc.reset_release + scrub.CYCLE0_DELAY + scrub.init_words(cfg, HOE)
    address = 0

    sc.wait_lut_init()
    for trial, (offset, count) in enumerate(TRIALS):
        sc.sync()
        sc.wait(40)
        steps = (sc.now + 4 - origin + 1) // 2
        pair = origin + 2 * steps
        address = (address + steps) % words
        target = (address + 5) % words
        upset(sc, HOE, BANK, 0, target, [int(sc.rng.integers(0, 21))])

        # The write arrives at pair + 1, the second cycle of a clean pair, and is issued
        # at pair + 2, so the pairs run on from pair + 3 and the target is read at
        # pair + 11, one cycle later than with the write issued on arrival.
        sc.at(pair - 2)
        sc.write(WIN_EG_HOE_SHADOW + 4 * ((address + 100) % words), 0x1234 + trial,
                 taken_at=pair - 1)
        origin, address = pair + 3, (address + 1) % words
        found = pair + 11

        # one count read with its AR handshake at found + offset
        sc.at(found + offset - 1)
        read = sc.read(REG_LUT_ERR_COUNT)
        sc.check(lambda model, read=read, handshake=found + offset, count=count:
                 count_at(read, handshake, count))
    sc.sync()
    sc.wait(40)
    sc.end()


def count_at(read, handshake, count):
    """The testbench checks a T line at the cycle of the AR handshake, which falls at the
    first cycle of its interval because the write ahead has surely answered."""
    assert read.handshake[0] == handshake, read.handshake
    if read.timed is None:
        value = read.data
    else:
        first, values = read.timed
        assert first == handshake
        value = values[0][0] & values[0][1]
    assert value == count, (handshake, hex(value))
