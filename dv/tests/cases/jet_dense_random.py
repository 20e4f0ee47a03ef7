from dtau_model import *  # noqa: F401,F403
from dtau_model.scenario import jet_summary, jet_words

SEED = 59
CROSSINGS = 100
JET_THR = 40
SEED_THR = 15


def seeds_by_brute_force(cfg, raw, threshold):
    half = cfg.jet_half
    found = []
    for row in range(cfg.halo_rows, cfg.grid_rows - cfg.halo_rows):
        for col in range(cfg.halo_cols, cfg.grid_cols - cfg.halo_cols):
            window = raw[row - half:row + half + 1, col - half:col + half + 1].flatten()
            centre = half * (2 * half + 1) + half
            earlier, later = window[:centre], window[centre + 1:]
            value = raw[row, col]
            if value > threshold and (earlier < value).all() and (later <= value).all():
                found.append((row, col))
    return found


def build(sc):
    cfg = sc.cfg
    sc.random_crossings(-2, CROSSINGS + 12, "dense")
    numbers = range(10, CROSSINGS + 10)
    sc.wait_lut_init()
    sc.random_luts(numbers)
    words = sc.random_jet_luts(numbers, entries=48, jet_thr=JET_THR)
    sc.write(REG_SEED_THR, SEED_THR)
    sc.write(REG_JET_THR, JET_THR)
    sc.configure(orbit_len=32)
    sc.commit(0)
    sc.sync()
    sc.lock()
    sc.end_after(CROSSINGS + 9)

    def windows_and_order(model):
        half = cfg.jet_half
        total = loaded = 0
        for number in numbers:
            xing = model.crossing(number)
            assert all(xing.lane_valid)
            raw, sub = xing.et, xing.result.grid
            seeds = seeds_by_brute_force(cfg, raw, JET_THR)
            sent = xing.result.jet_sent
            found = jet_words(cfg, xing)
            assert len(seeds) <= 12 and jet_summary(xing)["count"] == len(seeds) == len(found)
            sums = {spot: int(sub[spot[0] - half:spot[0] + half + 1,
                                  spot[1] - half:spot[1] + half + 1].sum()) for spot in seeds}
            order = sorted(seeds, key=lambda spot: (-sums[spot], spot))
            assert [(j.phi + cfg.halo_rows, j.eta + cfg.halo_cols) for j in found] == order
            assert [j.raw_et for j in sent] == [sums[spot] for spot in order]
            for row, col in seeds:
                group = (row, (col - cfg.halo_cols) // (half + 1))
                assert sum(1 for r, c in seeds
                           if (r, (c - cfg.halo_cols) // (half + 1)) == group) == 1
            total += len(seeds)
            loaded += sum(1 for j in sent if j.lut_addr in words)
        assert total > 2 * CROSSINGS and loaded > total // 2, (total, loaded)

    sc.check(windows_and_order)
