from dtau_model import *  # noqa: F401,F403

SEED = 53
ORBIT = 16
FIRST = 12
MASKED = (11, 33)            # one link in each validity word
FAULTS = ("crc", "gap", "early_sof", "missing_sof", "id", "bx")
PAYLOAD_CUT = 23             # RAM crossing whose payload words are cut
PAYLOAD_STEP = 5             # reset in cycle R + 5 of that crossing
RELEASE_CUT = 9              # reset in the release cycle of this RAM crossing
LAST = SPY_CROSSINGS - 1     # reset in cycle R + 10 of the last crossing of a capture
SETTLE = 10                  # crossings from a lock to the arm, so the lanes are UP again

# A reset in cycle c may leave the slots of the crossings released in c - 10 to c
# partly written. Every other slot is read back and compared after each reset.
CUT_SLOTS = [[LAST], [PAYLOAD_CUT], [RELEASE_CUT - 1, RELEASE_CUT]]
SKIPPED = [{LAST}, {PAYLOAD_CUT, LAST}, {RELEASE_CUT - 1, RELEASE_CUT, PAYLOAD_CUT, LAST}]


def crossing_after(sc, margin=2):
    sc.sync()
    return (sc.now - sc.release(0)) // CYCLES_PER_BX + margin


def lock_after(sc, cycle):
    """First crossing of the lock taken at the first bc0_i after cycle."""
    period = CYCLES_PER_BX * ORBIT
    return -(-(cycle + 1 - sc.bc0_cycle(0)) // period) * ORBIT


def mask_links(sc):
    sc.write(REG_LINK_MASK0, sum(1 << k for k in MASKED if k < 32))
    sc.write(REG_LINK_MASK1, sum(1 << (k - 32) for k in MASKED if k >= 32))
    sc.commit(0)


def traffic(sc, first, count):
    """Dense crossings with random frame faults on the unmasked links."""
    cfg, rng = sc.cfg, sc.rng
    sc.random_crossings(first - 2, count + 4, "dense")
    links = [k for k in range(cfg.num_links) if k not in MASKED]
    for number in range(first, first + count):
        if rng.random() < 0.4:
            link = int(rng.choice(links))
            kind = FAULTS[int(rng.integers(0, len(FAULTS)))]
            params = {"word": int(rng.integers(1, 10))} if kind in ("gap", "early_sof", "crc") else {}
            if kind == "crc":
                params["bit"] = int(rng.integers(0, 32))
            sc.inject(link, number, kind, **params)


def read_back(sc):
    """Five words of every RAM crossing: link 0 word 0, the last link's word 7, a word of a
    link that moves with the crossing, and both validity words."""
    cfg = sc.cfg
    ctrl = OKAY if cfg.has_spy else SLVERR
    reads = []
    for x in range(SPY_CROSSINGS):
        for link, word in ((0, 0), (cfg.num_links - 1, 7), (1 + x % (cfg.num_links - 2), x % 8)):
            reads.append(sc.read(spy_addr(x, link, word), resp=ctrl))
        reads.append(sc.read(spy_valid_addr(x), resp=ctrl))
        reads.append(sc.read(spy_valid_addr(x, high=True), resp=ctrl))
    return reads


def reset_and_read(sc, last=False):
    """Resets, reads the RAM back while the links and bc0_i are held off, and returns the
    reads and the first crossing of the next lock."""
    cfg = sc.cfg
    ctrl = OKAY if cfg.has_spy else SLVERR
    silent = (sc.now - sc.release(0)) // CYCLES_PER_BX + 5
    sc.reset(4)

    # The last read-back runs quiet, so the testbench ends the run once it is done.
    if last:
        for link in range(cfg.num_links):
            sc.stop_link(link, silent)
        sc.stop_bc0()
        sc.run_to(silent)
        sc.quiet()
        sc.read(REG_SPY_CTRL, resp=ctrl, expect=0 if cfg.has_spy else None)
        return read_back(sc), None

    sc.read(REG_SPY_CTRL, resp=ctrl, expect=0 if cfg.has_spy else None)
    sc.write(REG_ORBIT_LEN, ORBIT)
    mask_links(sc)
    reads = read_back(sc)
    held = sc.axi_free + 10
    sc.hold_bc0(held)
    relock = lock_after(sc, held)
    for link in range(cfg.num_links):
        sc.stop_link(link, silent, until=relock)
    sc.sync()
    return reads, relock


def build(sc):
    cfg = sc.cfg
    spy = cfg.has_spy
    ctrl = OKAY if spy else SLVERR
    resets, starts, readbacks, arms = [], [], [], []
    sc.wait_lut_init()
    sc.configure(orbit_len=ORBIT)
    mask_links(sc)
    sc.sync()
    sc.lock()

    # full capture
    traffic(sc, FIRST, SPY_CROSSINGS)
    arms.append(sc.spy_arm(FIRST))
    if spy:
        sc.spy_wait_done(FIRST)
    else:
        sc.run_to(FIRST + SPY_CROSSINGS + 1)
    sc.read(REG_SPY_CTRL, resp=ctrl, expect=SPY_DONE if spy else None)

    # reset in R + 10 of the last crossing of a second capture
    starts.append(crossing_after(sc))
    traffic(sc, starts[-1], SPY_CROSSINGS)
    arms.append(sc.spy_arm(starts[-1]))
    sc.run_to(starts[-1] + LAST, CYCLES_PER_BX)
    resets.append(sc.now)
    reads, relock = reset_and_read(sc)
    readbacks.append(reads)

    def cut_capture(relock, cut, step, last=False):
        starts.append(relock + SETTLE)
        traffic(sc, relock, SETTLE + cut + 2)
        arms.append(sc.spy_arm(starts[-1]))
        sc.run_to(starts[-1] + cut, step)
        resets.append(sc.now)
        reads, relock = reset_and_read(sc, last=last)
        readbacks.append(reads)
        return relock

    # reset while a payload word is stored
    relock = cut_capture(relock, PAYLOAD_CUT, PAYLOAD_STEP)

    # reset in a release cycle, while the crossing before stores its validity
    cut_capture(relock, RELEASE_CUT, 0, last=True)
    sc.end()

    # slots of the crossings released from c - 10 to c, by the case's own timeline
    rule = [[n - first for n in range(first, first + SPY_CROSSINGS)
             if cut - CYCLES_PER_BX <= sc.release(n) <= cut]
            for cut, first in zip(resets, starts)]

    def slots_kept_across_resets(model):
        assert all(op.resp == ctrl for op in arms)
        assert [cycle for cycle, _ in model.spy_cuts] == resets
        cuts = [slots for _, slots in model.spy_cuts]
        if not spy:
            assert all(op.resp == SLVERR for reads in readbacks for op in reads)
            assert all(x.spy_slot is None for x in model.crossings) and cuts == [[]] * 3
            return
        assert rule == CUT_SLOTS and cuts == CUT_SLOTS, (rule, cuts)

        # captures in order, each ended where the case placed its reset
        captures = []
        for xing in model.crossings:
            if xing.spy_slot == 0:
                captures.append([])
            if xing.spy_slot is not None:
                captures[-1].append(xing)
        stored = [SPY_CROSSINGS, SPY_CROSSINGS, PAYLOAD_CUT + 1, RELEASE_CUT]
        assert [[x.spy_slot for x in c] for c in captures] == [list(range(n)) for n in stored]
        assert [c[0].release for c in captures] == [sc.release(n) for n in [FIRST] + starts]

        # RAM after each reset, replayed from the captures and the rule
        timeline = sorted([(x.release, 0, x) for c in captures for x in c]
                          + [(cut, 1, index) for index, cut in enumerate(resets)], key=lambda e: e[:2])
        ram, skipped, after = {}, set(), []
        for _, kind, item in timeline:
            if kind == 0:
                ram[item.spy_slot] = item
                skipped.discard(item.spy_slot)
            else:
                skipped |= set(rule[item])
                after.append((dict(ram), set(skipped)))

        checked = []
        for index, ((ram, skipped), reads) in enumerate(zip(after, readbacks)):
            assert skipped == SKIPPED[index] and len(skipped) == (1, 2, 4)[index], (index, skipped)
            assert sorted(ram) == list(range(SPY_CROSSINGS))
            for op in reads:
                slot, word = divmod(((op.addr & ADDR_MASK) - WIN_SPY) // 4, SPY_WORDS)
                assert op.resp == OKAY
                if slot in skipped:
                    assert op.mask == 0, (index, hex(op.addr))
                    continue
                xing = ram[slot]
                if word == SPY_VALID_WORD:
                    expected = xing.link_valid_mask & 0xFFFFFFFF
                elif word == SPY_VALID_WORD + 1:
                    expected = xing.link_valid_mask >> 32
                else:
                    expected = xing.lane_payload[word // 8][word % 8]
                assert op.mask == 0xFFFFFFFF and op.seen == expected, (index, hex(op.addr), op.seen)
                checked.append((index, word, expected))
            assert sum(1 for c in checked if c[0] == index) == 5 * (SPY_CROSSINGS - len(skipped))

        # the last read-back holds three captures, and the compared words vary
        capture_of = {id(x): n for n, c in enumerate(captures) for x in c}
        assert {capture_of[id(x)] for s, x in ram.items() if s not in skipped} == {1, 2, 3}
        for word in (SPY_VALID_WORD, SPY_VALID_WORD + 1):
            assert len({c[2] for c in checked if c[1] == word}) > 2, word
        assert sum(1 for c in checked if c[2]) > len(checked) // 2

    sc.check(slots_kept_across_resets)
