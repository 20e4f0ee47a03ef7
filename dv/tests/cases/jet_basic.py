from dtau_model import *  # noqa: F401,F403
from dtau_model.scenario import jet_factors, jet_summary, jet_words

SEED = 5
JET_THR = 30
COMP_TABLE = (10, 20, 30, 40, 50, 60, 70, 80, 100, 120, 140, 160, 180, 200, 240, 280, 320, 360,
              400, 480, 560, 640, 800, 960, 1120, 1280, 1600, 2000, 2400, 3200, 4000)

# crossing -> towers (row, column, ET)
TOWERS = {
    # seeds on the four core corners, with halo towers in their windows; (8, 8) and (7, 27)
    # each lie in the windows of two seeds and count in both
    12: [(4, 4, 120), (3, 3, 40), (4, 5, 60), (8, 8, 20), (0, 0, 10),
         (11, 31, 150), (15, 35, 30), (12, 31, 149), (7, 27, 5),
         (4, 31, 90), (0, 35, 89), (4, 30, 45),
         (11, 4, 200), (15, 0, 100), (11, 3, 199)],
    # a halo tower above a core tower suppresses it, and the threshold is strict
    13: [(5, 15, 100), (2, 17, 101), (9, 10, JET_THR), (9, 24, JET_THR + 1)],
    # a plateau gives its first tower, and an equal tower later in the window is no veto
    14: [(8, 10, 80), (8, 13, 80), (10, 12, 80), (11, 20, 70), (14, 22, 70)],
}

# (phi, eta, raw ET) of every jet, in sort order
JETS = {
    12: [(7, 0, 200 + 100 + 199 + 20), (7, 27, 150 + 30 + 149 + 5), (0, 0, 120 + 40 + 60 + 20 + 10),
         (0, 27, 90 + 89 + 45 + 5)],
    13: [(5, 20, JET_THR + 1)],
    14: [(4, 6, 240), (7, 16, 140)],
}


def compressed(raw):
    return sum(1 for step in COMP_TABLE if step <= raw)


def lut_address(cfg, eta, raw):
    col = eta + cfg.halo_cols
    half = cfg.grid_cols // 2
    ieta = col - half if col < half else col - half + 1
    return (abs(ieta) - 1) << 4 | compressed(raw) >> 1


def build(sc):
    cfg = sc.cfg
    for number, towers in TOWERS.items():
        for row, col, et in towers:
            sc.deposit(number, row, col, et)

    # distinct factors for the even and odd halves of every word the jets use
    words = {}
    for number, found in JETS.items():
        for phi, eta, raw in found:
            addr = lut_address(cfg, eta, raw)
            words[addr] = jet_factors(200 + 3 * addr, 300 + 2 * addr)
    assert set(words) == set(sc.jet_addresses(TOWERS, JET_THR))

    sc.wait_lut_init()
    sc.write(REG_JET_THR, JET_THR | 1 << 9)
    sc.read(REG_JET_THR, expect=JET_THR)
    sc.load_lut("jet", words)
    sc.commit(0)
    sc.configure(orbit_len=16)
    sc.lock()
    sc.end_after(16)

    def jets_on_links(model):
        for number in range(10, 17):
            xing = model.crossing(number)
            expected = JETS.get(number, [])
            found = jet_words(cfg, xing)
            summary = jet_summary(xing)
            assert summary["count"] == len(expected) and summary["overflow"] == 0, number
            assert [(j.phi, j.eta) for j in found] == [(p, e) for p, e, _ in expected], number
            assert [j.raw_et for j in xing.result.jet_sent] == [r for _, _, r in expected]
            for jet, (phi, eta, raw) in zip(found, expected):
                word = words[lut_address(cfg, eta, raw)]
                factor = word >> 10 * (compressed(raw) & 1) & 0x3FF
                assert jet.cal_et == min(raw * factor >> 8, 8191), (number, phi, eta)
                assert not jet.q_lut and not jet.q_window
        halves = {compressed(raw) & 1 for found in JETS.values() for _, _, raw in found}
        assert halves == {0, 1}

    sc.check(jets_on_links)
