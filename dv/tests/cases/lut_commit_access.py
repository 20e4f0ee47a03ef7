from dtau_model import *  # noqa: F401,F403

SEED = 17
ORBIT = 16
CAL_WORD = 300
ISO_WORD = 1500


def bx0(sc, orbit):
    return sc.release(orbit * ORBIT)


def refused_group(sc, note):
    sc.write(REG_SEED_THR, 99, resp=SLVERR, note=note)
    sc.write(REG_NTT_THR, 99, resp=SLVERR, note=note)
    sc.write(REG_LINK_MASK0, 1, resp=SLVERR, note=note)
    sc.write(REG_LINK_MASK1, 1, resp=SLVERR, note=note)
    sc.write(WIN_CAL_SHADOW + 4 * CAL_WORD, 99, resp=SLVERR, note=note)
    sc.write(WIN_ISO_SHADOW + 4 * ISO_WORD, 99, resp=SLVERR, note=note)
    sc.write(REG_LUT_COMMIT, 40, resp=SLVERR, note=note)


def at_quiet(sc, cycle):
    """Moves to cycle with the AXI queue surely idle, so the next command starts there."""
    assert sc.axi_free <= cycle, (sc.axi_free, cycle)
    return sc.at(cycle)


def build(sc):
    cfg = sc.cfg
    sc.random_crossings(-2, 24 * ORBIT, "sparse", deposits=(2, 8), halo=False)
    sc.wait_lut_init()
    sc.configure(orbit_len=ORBIT)
    sc.lock()

    # FIRST COMMIT
    # The group goes to the shadow bank, and the commit is taken well before its BX 0.
    sc.write(REG_SEED_THR, 50)
    sc.write(WIN_CAL_SHADOW + 4 * CAL_WORD, 500)
    sc.write(WIN_ISO_SHADOW + 4 * ISO_WORD, 200 << 9 | 300)
    sc.read(REG_SEED_THR, expect=50)
    sc.read(REG_LUT_COMMIT, expect=0)
    swap = 8
    at_quiet(sc, bx0(sc, swap) - 4 * ORBIT * CYCLES_PER_BX + 50)
    sc.commit(swap)
    sc.read(REG_LUT_STATUS, expect=1 | 2)
    refused_group(sc, "pending")
    sc.read(REG_LUT_COMMIT, expect=swap)
    sc.read(REG_SEED_THR, expect=50)
    sc.read(WIN_CAL_SHADOW + 4 * CAL_WORD, expect=500)

    # in the cycles around the swap
    at_quiet(sc, bx0(sc, swap) - 12)
    sc.write(REG_SEED_THR, 98, resp=SLVERR, note="just before the swap")
    at_quiet(sc, bx0(sc, swap) + 6)
    sc.read(REG_SEED_THR, expect=0)
    sc.read(REG_LUT_STATUS, expect=1 | 2 | 4)

    # the last cycles of pending, then the first ones after it
    at_quiet(sc, bx0(sc, swap) + COMMIT_HOLD - 6)
    sc.write(REG_NTT_THR, 97, resp=SLVERR, note="last pending cycles")
    at_quiet(sc, bx0(sc, swap) + COMMIT_HOLD + 8)
    sc.write(REG_NTT_THR, 12, note="first cycles after pending")
    sc.read(REG_LUT_STATUS, expect=1 | 4)
    sc.read(REG_NTT_THR, expect=12)
    sc.read(WIN_CAL_SHADOW + 4 * CAL_WORD, expect=CAL_DEFAULT)
    sc.read(WIN_CAL_ACTIVE + 4 * CAL_WORD, expect=500)
    sc.read(WIN_ISO_ACTIVE + 4 * ISO_WORD, expect=200 << 9 | 300)
    sc.write(WIN_CAL_SHADOW + 4 * CAL_WORD, 600)
    sc.read(WIN_CAL_SHADOW + 4 * CAL_WORD, expect=600)

    # SECOND COMMIT, FOR AN ORBIT ALREADY PAST
    # It swaps at the next BX 0, and is taken a few cycles before that release.
    now = sc.sync()
    second = (now - sc.release(0)) // (CYCLES_PER_BX * ORBIT) + 1
    at_quiet(sc, bx0(sc, second) - 10)
    sc.commit(1)
    at_quiet(sc, bx0(sc, second) + 3)
    sc.write(WIN_CAL_SHADOW + 4 * CAL_WORD, 98, resp=SLVERR, note="just after the swap")
    sc.sync()
    sc.read(REG_LUT_COMMIT, expect=1)
    sc.read(REG_LUT_STATUS, expect=1)
    sc.read(REG_SEED_THR, expect=50)
    sc.read(REG_NTT_THR, expect=0)
    sc.read(WIN_CAL_ACTIVE + 4 * CAL_WORD, expect=600)

    # THIRD COMMIT, JUST AFTER A BX 0
    # Taken three cycles after a BX 0 release, it waits for the next orbit.
    now = sc.sync()
    third = (now - sc.release(0)) // (CYCLES_PER_BX * ORBIT) + 1
    at_quiet(sc, bx0(sc, third) + 3)
    sc.commit(third)
    sc.end_after((third + 2) * ORBIT)

    def banks_in_order(model):
        swaps = [swap * ORBIT, second * ORBIT, (third + 1) * ORBIT]
        for xing in model.crossings:
            expected = sum(1 for s in swaps if xing.number >= s) % 2
            assert xing.bank == expected, (xing.number, xing.bank)
        refused = [op for op in model.stim.axi if op.kind == "W" and op.resp == SLVERR]
        assert len(refused) == 10, len(refused)

    sc.check(banks_in_order)
