from dtau_model import *  # noqa: F401,F403

SEED = 41
ORBIT = 32
FIRST = 20
MASKED = 11
UNALIGNED = 9           # anchor never in the window, so the lane reads at its write pointer
LATE = 10               # silent until after the arm, aligned at the next BX 0
LATE_START = FIRST + 3
HELD_GAPS = [(FIRST + 2, 0), (FIRST + 17, 9), (FIRST + 41, 9)]   # header and CRC words
FAULTS = ("crc", "gap", "early_sof", "missing_sof", "id", "bx")
BX_CROSSING = 20        # RAM crossing with a BX mismatch on link 6


def build(sc):
    cfg, rng = sc.cfg, sc.rng
    last = FIRST + SPY_CROSSINGS - 1
    sc.random_crossings(-2, last + 12, "sparse")

    # directed faults, then random ones over the capture
    sc.inject(3, FIRST + 5, "crc", word=4, bit=7)
    sc.inject(4, FIRST + 9, "gap", word=6)
    sc.inject(5, FIRST + 12, "id")
    sc.inject(6, FIRST + BX_CROSSING, "bx")
    sc.stop_link(7, FIRST + 30, word=4, until=FIRST + 36)

    # lanes that have not aligned since reset
    sc.set_skew(UNALIGNED, ANCHOR_AGE_MAX + 7)
    for number, word in HELD_GAPS:
        sc.inject(UNALIGNED, number, "gap", word=word, hold=True)
    sc.stop_link(UNALIGNED, FIRST + 50, word=5, until=FIRST + 52)
    sc.stop_link(LATE, sc.first_crossing, until=LATE_START)

    quiet_links = (6, 7, MASKED, UNALIGNED, LATE)
    for number in range(FIRST, last + 1):
        if rng.random() < 0.4:
            link = int(rng.choice([k for k in range(cfg.num_links) if k not in quiet_links]))
            kind = FAULTS[int(rng.integers(0, len(FAULTS)))]
            params = {"word": int(rng.integers(1, 10))} if kind in ("gap", "early_sof", "crc") else {}
            if kind == "crc":
                params["bit"] = int(rng.integers(0, 32))
            sc.inject(link, number, kind, **params)

    sc.wait_lut_init()
    sc.write(REG_LINK_MASK0, 1 << MASKED)
    sc.configure(orbit_len=ORBIT)
    sc.commit(0)
    sc.sync()
    sc.lock()

    # capture, then read back through the window once idle
    arm = sc.spy_arm(FIRST)
    if cfg.has_spy:
        sc.spy_wait_done(FIRST)
        sc.read(REG_SPY_CTRL, expect=SPY_DONE)
    else:
        sc.run_to(last + 2)
        sc.read(REG_SPY_CTRL, resp=SLVERR)

    # Stop the links and bc0_i and relock, so the block is quiet while every
    # word of the RAM is read back. The testbench can then end the run once the
    # reads are done instead of waiting out the bound of each one.
    sc.sync()
    stop = (sc.now - sc.release(0)) // CYCLES_PER_BX + 2
    for link in range(cfg.num_links):
        sc.stop_link(link, stop)
    sc.run_to(stop, 3)
    sc.relock()
    sc.stop_bc0()
    sc.run_to(stop + 7)
    sc.quiet()
    reads = []
    for x in range(SPY_CROSSINGS):
        for link in range(cfg.num_links):
            for word in range(8):
                reads.append(sc.read(spy_addr(x, link, word)))
        reads.append(sc.read(spy_valid_addr(x)))
        reads.append(sc.read(spy_valid_addr(x, high=True)))
    sc.end()

    def capture_matches_release(model):
        if not cfg.has_spy:
            assert arm.resp == SLVERR and all(op.resp == SLVERR for op in reads)
            return
        assert arm.resp == OKAY
        captured = {x.spy_slot: x for x in model.crossings if x.spy_slot is not None}
        assert sorted(captured) == list(range(SPY_CROSSINGS))
        assert [captured[s].number for s in range(SPY_CROSSINGS)] == list(range(FIRST, last + 1))
        words = list(range(8 * cfg.num_links)) + [SPY_VALID_WORD, SPY_VALID_WORD + 1]
        indices = [((op.addr & ADDR_MASK) - WIN_SPY) // 4 for op in reads]
        assert indices == [SPY_WORDS * x + w for x in range(SPY_CROSSINGS) for w in words]
        # A DOWN lane still releases the words at the read pointer it loaded at BX 0 of
        # crossing 0, so those words are compared like the others.
        down = []
        for op in reads:
            index = ((op.addr & ADDR_MASK) - WIN_SPY) // 4
            xing = captured[index // SPY_WORDS]
            word = index % SPY_WORDS
            assert op.resp == OKAY
            if word == SPY_VALID_WORD:
                expected = xing.link_valid_mask & 0xFFFFFFFF
            elif word == SPY_VALID_WORD + 1:
                expected = xing.link_valid_mask >> 32
            else:
                link = word // 8
                payload = xing.lane_payload[link]
                assert payload is not None, (hex(op.addr), "lane without a read pointer")
                expected = payload[word % 8]
                if xing.lane_state[link] == 0:
                    down.append(expected)
            assert op.mask == 0xFFFFFFFF and op.seen == expected, (hex(op.addr), op.seen, expected)
        # zeros alone would not tell the released words from a cleared lane
        assert down and any(down), len(down)

        # The never-aligned lanes release the pins of ANCHOR_AGE_MAX cycles earlier, held
        # gap words and silent cycles included.
        bc0_crossing = -(-FIRST // ORBIT) * ORBIT
        for x in captured.values():
            assert x.lane_state[UNALIGNED] == 0 and x.lane_payload[UNALIGNED] is not None
            if x.number < bc0_crossing:
                assert x.lane_state[LATE] == 0 and x.lane_payload[LATE] is not None
            else:
                assert x.lane_state[LATE] != 0 or x.number < ORBIT + bc0_crossing
        pins = [x.release - ANCHOR_AGE_MAX + 1 + w for x in captured.values() for w in range(8)]
        held = [c for c in pins if not model.valid[c, UNALIGNED] and model.data[c, UNALIGNED]]
        silent = [c for c in pins if not model.valid[c, UNALIGNED] and not model.data[c, UNALIGNED]]
        assert len(held) == len(HELD_GAPS) and silent, (held, len(silent))
        late = [w for x in captured.values() if x.number < bc0_crossing
                for w in x.lane_payload[LATE]]
        assert any(late) and not all(late), late
        classes = {c for x in captured.values() for c in x.lane_class if c}
        assert {"good", "crc", "framing", "id", "bx"} <= classes, classes
        assert all(not x.lane_valid[MASKED] and x.lane_payload[MASKED] is not None
                   for x in captured.values())
        assert captured[BX_CROSSING].lane_class[6] == "bx"

    sc.check(capture_matches_release)
