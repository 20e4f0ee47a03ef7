from dtau_model import prbs

ORBIT = 16
LANE = 11
FLIP = [2, 13, 29]              # three bits, so a clear meeting the add shows all of them
CLEAR_OFFSETS = (-3, -2, -1, 0, 1, 2, 3)
TEST_OFFSETS = (-2, -1, 0, 1, 2)
LOSS_OFFSETS = (-1, 0, 1)
SPACING = 80                    # pattern words between two steps


def clear_expected(offset):
    """Bit errors left by a clear with its handshake offset cycles after the flipped word
    was examined (the Link test section, Counts)."""
    return len(FLIP) if offset < 0 or offset == 2 else 0


def build(sc):
    sc.random_crossings(-2, 60 * ORBIT, "sparse")
    sc.wait_lut_init()
    sc.wait(20)
    sc.configure(orbit_len=ORBIT)
    sc.lock()
    sc.run_to(ORBIT + 2)
    prbs.test_write(sc, prbs.REG_LINK_TEST0, 1 << LANE)
    start = sc.now + 10
    flips = {}
    steps = []
    word = 40

    def examined(index):
        return start + index + 1

    # clears of the status window around a flip, through each of its four words
    for step, offset in enumerate(CLEAR_OFFSETS):
        word += SPACING
        flips[word] = FLIP
        u = examined(word)
        prbs.test_write(sc, prbs.status_addr(LANE, step % 4), 0, at=u + offset)
        sc.at(u + 12)
        steps.append(("clear", offset, sc.read(prbs.status_addr(LANE, prbs.WORD_ERRORS))))

    def near_bx0(cycle):
        number = (cycle - sc.link_origin) // 10
        return any(n % ORBIT == 0 and cycle - 30 <= sc.release(n) <= cycle + 60
                   for n in range(number - 8, number + 9))

    # LINK_TEST cleared around a flip, then set again and relocked. Away from BX 0, where
    # the lane, DOWN but no longer under test, would fail the window check.
    for offset in TEST_OFFSETS:
        word += SPACING
        while near_bx0(examined(word)):
            word += 10
        flips[word] = FLIP
        u = examined(word)
        before = sc.read(prbs.status_addr(LANE, prbs.WORD_ERRORS))
        prbs.test_write(sc, prbs.REG_LINK_TEST0, 0, at=u + offset)
        sc.at(u + 12)
        after = sc.read(prbs.status_addr(LANE, prbs.WORD_ERRORS))
        prbs.test_write(sc, prbs.REG_LINK_TEST0, 1 << LANE)
        steps.append(("test", offset, (before, after)))

    # a clear around the word that loses the lock
    for offset in LOSS_OFFSETS:
        word += SPACING
        for index in range(word - 15, word + 1):
            flips[index] = [0]
        u = examined(word)
        prbs.test_write(sc, prbs.status_addr(LANE, prbs.WORD_STATE), 0, at=u + offset)
        sc.at(u + 12)
        steps.append(("loss", offset, sc.read(prbs.status_addr(LANE, prbs.WORD_STATE))))

    # 48-bit word count of a running checker, low word first
    sc.at(examined(word + 40))
    running = [sc.read(prbs.status_addr(LANE, w)) for w in (prbs.WORD_WORDS_LO,
                                                             prbs.WORD_WORDS_HI)]
    end = sc.end()
    sc.link_words(LANE, prbs.stream(start, end - start, flips=flips))

    def counts(model):
        for kind, offset, ops in steps:
            if kind == "clear":
                assert ops.data == clear_expected(offset), (offset, ops.data)
            elif kind == "test":
                before, after = ops
                added = len(FLIP) if offset >= 0 else 0
                assert after.data == before.data + added, (offset, before.data, after.data)
            else:
                losses = ops.data >> 8 & 0xFF
                assert losses == (1 if offset <= 0 else 0), (offset, hex(ops.data))
        low, high = [op.data for op in running]
        assert high == 0 and low > 0

    sc.check(counts)
