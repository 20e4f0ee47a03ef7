from dtau_model import *  # noqa: F401,F403
from dtau_model.scenario import jet_words

SEED = 61
CROSSINGS = 120
COMP_TABLE = (10, 20, 30, 40, 50, 60, 70, 80, 100, 120, 140, 160, 180, 200, 240, 280, 320, 360,
              400, 480, 560, 640, 800, 960, 1120, 1280, 1600, 2000, 2400, 3200, 4000)


def build(sc):
    cfg = sc.cfg
    rng = sc.rng
    sc.random_crossings(-2, CROSSINGS + 12, "sparse", deposits=(6, 14))
    numbers = range(10, CROSSINGS + 10)
    table = {a: int(rng.integers(0, 1 << 20)) for a in range(cfg.jet_words)}

    sc.wait_lut_init()
    sc.load_lut("jet", table)
    sc.configure(orbit_len=32)
    sc.commit(0)
    sc.sync()
    sc.lock()
    sc.run_to(40)
    for addr in (0, 1, 0x5A, cfg.jet_words - 1):
        sc.read(WIN_JET_ACTIVE + 4 * addr, expect=table[addr])
        sc.read(WIN_JET_SHADOW + 4 * addr, expect=JET_DEFAULT)
    sc.end_after(CROSSINGS + 9)

    def factors_follow_table(model):
        halves = set()
        used = set()
        for number in numbers:
            xing = model.crossing(number)
            for jet, found in zip(xing.result.jet_sent, jet_words(cfg, xing)):
                comp = sum(1 for step in COMP_TABLE if step <= jet.raw_et)
                col = jet.eta + cfg.halo_cols
                half = cfg.grid_cols // 2
                ieta = col - half if col < half else col - half + 1
                addr = (abs(ieta) - 1) << 4 | comp >> 1
                factor = table[addr] >> 10 * (comp & 1) & 0x3FF
                assert found.cal_et == min(jet.raw_et * factor >> 8, 8191), (number, jet)
                halves.add(comp & 1)
                used.add(addr)
        assert halves == {0, 1} and len(used) > 60, len(used)

    sc.check(factors_follow_table)
