from dtau_model import *  # noqa: F401,F403
from dtau_model import generators
from dtau_model.frames import ieta_bin
from dtau_model.lut_errors import PILEUP, check_irq, upset
from dtau_model.scenario import jet_factors, jet_summary, jet_words

SEED = 23
ORBIT = 16
ACTIVE = 1
DOUBLE_AT = 20    # the pile-up entry is uncorrectable from this crossing on
LAST = 28
# (row, col, ET) of three jets; only the first sits in the column of the bad entry
JETS = [(6, 9, 300), (6, 24, 200), (11, 15, 100)]
SUBTRACTED = 6
FACTOR = 384


def build(sc):
    cfg = sc.cfg
    rng = sc.rng
    bad_bin = ieta_bin(cfg, JETS[0][1])

    if not cfg.has_pileup:
        sc.read(REG_CAPS, mask=2, expect=0)
        sc.wait_lut_init()
        sc.read(WIN_PU_SHADOW + 4 * bad_bin, resp=SLVERR)
        sc.end()
        return

    # Crossings in flight at the upset carry no tower, because each reads the whole bin
    # and may or may not meet it.
    for number in range(10, LAST + 1):
        sc.towers(number, generators.empty(cfg))
        if number not in range(DOUBLE_AT - 5, DOUBLE_AT):
            for row, col, et in JETS:
                sc.deposit(number, row, col, et)
    bins = {ieta_bin(cfg, col) for _, col, _ in JETS}
    assert len(bins) == len(JETS)

    # nTT stays in bin 0, where every jet column loses SUBTRACTED
    sc.wait_lut_init()
    sc.write(REG_NTT_THR, 400)
    for index in sorted(bins):
        sc.write(WIN_PU_SHADOW + 4 * index, SUBTRACTED)
        sc.sync()
    sc.load_lut("jet", {b << 4 | k: jet_factors(FACTOR, FACTOR) for b in bins for k in range(16)})
    sc.write(REG_IRQ_ENABLE, 1 << ERR_LUT_DED)
    sc.configure(orbit_len=ORBIT)
    sc.commit(0)
    sc.sync()
    sc.lock()

    sc.run_to(DOUBLE_AT - 1)
    check_irq(sc, 0)
    sc.run_to(DOUBLE_AT, -3)
    first = int(rng.integers(0, 13))
    upset(sc, PILEUP, ACTIVE, 0, bad_bin, [first, (first + 1 + int(rng.integers(0, 12))) % 13])
    sc.run_to(DOUBLE_AT, 60)
    check_irq(sc, 1)
    sc.run_to(LAST, 20)
    sc.read(REG_LUT_ERR_CAPTURE, expect=1 << 31 | PILEUP << 29 | ACTIVE << 28 | bad_bin)
    sc.read(REG_ERR_STICKY, mask=1 << ERR_LUT_DED, expect=1 << ERR_LUT_DED)
    sc.end_after(LAST)

    def every_jet_flagged(model):
        for number in list(range(10, DOUBLE_AT - 5)) + list(range(DOUBLE_AT, LAST + 1)):
            xing = model.crossing(number)
            bad = number >= DOUBLE_AT
            summary = jet_summary(xing)
            assert (summary["pileup_ded"], summary["lut_ded"], summary["lut_sec"]) == (
                int(bad), 0, 0), number
            assert xing.result.lut_flags >> 5 & 1 == int(bad)
            found = jet_words(cfg, xing)
            expected = []
            for row, col, et in JETS:
                raw = et - (0 if bad and col == JETS[0][1] else SUBTRACTED)
                expected.append((row - cfg.halo_rows, col - cfg.halo_cols, raw * FACTOR >> 8))
            assert [(j.phi, j.eta, j.cal_et) for j in found] == expected, number
            assert all(j.q_lut == bad and not j.q_window for j in found), number

    sc.check(every_jet_flagged)
