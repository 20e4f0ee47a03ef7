import numpy as np

from dtau_model import *  # noqa: F401,F403
from dtau_model.frames import link_slots

SEED = 43
ORBIT = 16
CAPTURE = 12
PLAYED_UP = SPY_CROSSINGS + 2   # crossings replayed while the links are up, wrapping once
PLAYED_DOWN = 8
EXTRA_BITS = 0x1E00             # H/E code and fine grain, ignored by the block


def crafted(cfg):
    """RAM crossing -> (grid, valid links)."""
    shape = (cfg.grid_rows, cfg.grid_cols)

    # 2 x 2 plateaus across the top and bottom core edges
    plateaus = np.zeros(shape, dtype=np.int64)
    plateaus[3:5, 10:12] = 50
    plateaus[11:13, 20:22] = 60 | EXTRA_BITS
    links_plateaus = list(range(8, 14)) + list(range(18, 24))

    # fully saturated window around (8, 15)
    saturated = np.zeros(shape, dtype=np.int64)
    saturated[:, 12:19] = 510
    saturated[8, 15] = 511
    links_saturated = list(range(12, 19))

    # invalid towers in a window and next to a seed, and large towers on invalid link 18
    invalid = np.zeros(shape, dtype=np.int64)
    invalid[7, 20] = 200
    invalid[7, 21] = 90
    invalid[:, 18] = 0x1FF
    invalid[6, 28] = 150
    invalid[5, 28] = 30
    links_invalid = [17, 19, 20, 21, 22, 23, 26, 28, 29, 30]
    return {1: (plateaus, links_plateaus), 2: (saturated, links_saturated),
            3: (invalid, links_invalid), 5: (np.zeros(shape, dtype=np.int64), [])}


def expected_result(cfg, grid, links):
    valid = np.zeros(grid.shape, dtype=bool)
    valid[:, links] = True
    et = np.where(valid, grid & cfg.et_mask, 0)
    cal = np.full(cfg.cal_words, CAL_DEFAULT)
    iso = np.zeros(cfg.iso_words, dtype=np.int64)
    pileup = np.zeros((8, cfg.pileup_bins), dtype=np.int64)
    return algorithm.process(cfg, et, valid, 0, 0, cal, iso, pileup, True)


def build(sc):
    cfg = sc.cfg
    spy = cfg.has_spy
    sc.random_crossings(-2, CAPTURE + SPY_CROSSINGS + 2, "sparse")
    sc.wait_lut_init()
    sc.configure(orbit_len=ORBIT)
    sc.lock()

    # fill the RAM by a capture, then write the crafted crossings over it
    sc.spy_arm(CAPTURE)
    if spy:
        sc.spy_wait_done(CAPTURE)
    ram = crafted(cfg)
    writes = []
    for x, (grid, links) in ram.items():
        mask = sum(1 << k for k in links)
        writes.append(sc.write(spy_valid_addr(x), mask & 0xFFFFFFFF))
        writes.append(sc.write(spy_valid_addr(x, high=True), mask >> 32))
        for link in links + ([18] if x == 3 else []):
            slots = link_slots(cfg, grid, link)
            for word in range(8):
                value = slots[2 * word] | slots[2 * word + 1] << 16
                writes.append(sc.write(spy_addr(x, link, word), value))
    sc.read(spy_addr(3, 18, 0), expect=0x01FF01FF if spy else None)

    # playback with the links up, across the wrap of the RAM
    sc.sync()
    start_up = (sc.now - sc.release(0)) // 10 + 2
    sc.spy_playback(start_up)
    sc.spy_stop(start_up + PLAYED_UP)
    sc.run_to(start_up + PLAYED_UP + 3)
    sc.read(REG_SPY_CTRL, resp=OKAY if spy else SLVERR, expect=SPY_DONE if spy else None)
    sc.read(REG_LINK_STATUS + 4 * 20, mask=3, expect=2)

    # every link stopped, then playback again
    sc.sync()
    down = (sc.now - sc.release(0)) // 10 + 2
    for link in range(cfg.num_links):
        sc.stop_link(link, down)
    start_down = down + 8
    sc.spy_playback(start_down)
    sc.run_to(start_down + 2)
    sc.read(REG_LINK_STATUS + 4 * 20, mask=3, expect=0)
    sc.spy_stop(start_down + PLAYED_DOWN)
    sc.end_after(start_down + PLAYED_DOWN + 1)

    def replay_matches_ram(model):
        played = [x for x in model.crossings if x.playback_slot is not None]
        if not spy:
            assert not played and all(op.resp == SLVERR for op in writes)
            return
        assert all(op.resp == OKAY for op in writes)
        numbers = [x.number for x in played]
        assert numbers == (list(range(start_up, start_up + PLAYED_UP))
                           + list(range(start_down, start_down + PLAYED_DOWN)))
        assert [x.playback_slot for x in played] == ([n % SPY_CROSSINGS for n in range(PLAYED_UP)]
                                                     + list(range(PLAYED_DOWN)))
        seen = {}
        for xing in played:
            up = xing.number < down
            assert all(state == (2 if up else 0) for state in xing.lane_state), xing.number
            if xing.playback_slot not in ram:
                continue
            grid, links = ram[xing.playback_slot]
            assert [k for k in range(cfg.num_links) if xing.lane_valid[k]] == links
            reference = expected_result(cfg, grid, links)
            got = [(c.phi, c.eta, c.raw_et, c.iso, c.q_core, c.q_window) for c in xing.result.sent]
            want = [(c.phi, c.eta, c.raw_et, c.iso, c.q_core, c.q_window) for c in reference.sent]
            assert got == want, (xing.number, got, want)
            seen.setdefault(xing.playback_slot, []).append(up)
        assert seen[1] == [True, True, False] and seen[2] == [True, False]
        results = {x.playback_slot: x.result for x in played if x.number < down}
        assert [(m.row, m.col) for m in results[1].maxima] == [(11, 20), (3, 10)]
        assert [(c.phi, c.eta) for c in results[1].sent] == [(7, 16)]
        assert [(c.raw_et, c.iso) for c in results[2].sent] == [(1021, ISO_MAX)]
        flags = {(c.phi, c.eta): (c.q_core, c.q_window) for c in results[3].sent}
        assert flags == {(3, 16): (False, True), (2, 24): (True, True)}, flags
        assert not results[5].sent and results[5].ntt == 0

    sc.check(replay_matches_ram)
