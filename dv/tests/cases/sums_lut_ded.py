from dtau_model import *  # noqa: F401,F403
from dtau_model import generators
from dtau_model.frames import ieta_bin
from dtau_model.jets import compress_jet_et
from dtau_model.lut_errors import JET, PILEUP, upset, upset_all_replicas
from dtau_model.scenario import jet_factors, jet_words, sums_summary, sums_words

SEED = 61
ORBIT = 16
ACTIVE = 1
PILEUP_AT = 20     # the pile-up entry of the first jet's bin is uncorrectable from here on
JET_AT = 28        # the jet word of the second jet is uncorrectable from here on
LAST = 34
QUIET = 5          # crossings before each upset carry no tower
JET_CODE_BITS = 26
PILEUP_CODE_BITS = 13
# (row, col, ET) of three jets in three |ieta| bins
JETS = [(6, 9, 300), (6, 24, 200), (11, 15, 100)]
SUBTRACTED = 6
FACTOR = 384
COS_CODES = (0x4000, 0x3B21, 0x2D41, 0x187E, 0x0000, 0xE782, 0xD2BF, 0xC4DF)
SIN_CODES = (0x0000, 0x187E, 0x2D41, 0x3B21, 0x4000, 0x3B21, 0x2D41, 0x187E)


def value(code):
    return code - 0x10000 if code >> 15 else code


def rounded(total):
    half = 1 << 13
    return (total + half) >> 14 if total >= 0 else -((-total + half) >> 14)


def two_bits(rng, width):
    first = int(rng.integers(0, width))
    return [first, (first + 1 + int(rng.integers(0, width - 1))) % width]


def build(sc):
    cfg = sc.cfg
    rng = sc.rng
    subtract = SUBTRACTED if cfg.has_pileup else 0
    bins = [ieta_bin(cfg, col) for _, col, _ in JETS]
    assert len(set(bins)) == len(JETS)
    bad_word = bins[1] << 4 | compress_jet_et(JETS[1][2] - subtract) >> 1

    quiet = set(range(PILEUP_AT - QUIET, PILEUP_AT)) | set(range(JET_AT - QUIET, JET_AT))
    for number in range(10, LAST + 1):
        sc.towers(number, generators.empty(cfg))
        if number not in quiet:
            for row, col, et in JETS:
                sc.deposit(number, row, col, et)

    # nTT stays in bin 0, where every jet column loses SUBTRACTED
    sc.wait_lut_init()
    sc.read(REG_CAPS, mask=2, expect=int(cfg.has_pileup) << 1)
    sc.write(REG_NTT_THR, 400)
    if cfg.has_pileup:
        for index in bins:
            sc.write(WIN_PU_SHADOW + 4 * index, SUBTRACTED)
            sc.sync()
    sc.load_lut("jet", {b << 4 | k: jet_factors(FACTOR, FACTOR) for b in bins for k in range(16)})
    sc.set_sums(coefs=[c | s << 16 for c, s in zip(COS_CODES, SIN_CODES)])
    sc.configure(orbit_len=ORBIT)
    sc.commit(0)
    sc.sync()
    sc.lock()

    if cfg.has_pileup:
        sc.run_to(PILEUP_AT, -3)
        upset(sc, PILEUP, ACTIVE, 0, bins[0], two_bits(rng, PILEUP_CODE_BITS))
    sc.run_to(JET_AT, -3)
    upset_all_replicas(sc, JET, ACTIVE, bad_word, two_bits(rng, JET_CODE_BITS))
    sc.run_to(LAST, 20)
    sc.read(REG_ERR_STICKY, mask=1 << ERR_LUT_DED, expect=1 << ERR_LUT_DED)
    sc.end_after(LAST)

    def flags_and_factors(model):
        for number in sorted(set(range(10, LAST + 1)) - quiet):
            xing = model.crossing(number)
            pileup_bad = cfg.has_pileup and number >= PILEUP_AT
            jet_bad = number >= JET_AT
            summary = sums_summary(xing)
            assert (summary["lut_sec"], summary["lut_ded"], summary["pileup_sec"],
                    summary["pileup_ded"]) == (0, int(jet_bad), 0, int(pileup_bad)), number

            rows = [0] * cfg.core_rows
            expected = []
            for index, (row, col, et) in enumerate(JETS):
                raw = et if pileup_bad and index == 0 else et - subtract
                rows[row - cfg.halo_rows] += raw
                factor = CAL_DEFAULT if jet_bad and index == 1 else FACTOR
                expected.append((row - cfg.halo_rows, col - cfg.halo_cols, raw * factor >> 8,
                                 pileup_bad or (jet_bad and index == 1)))
            jets = jet_words(cfg, xing)
            assert [(j.phi, j.eta, j.cal_et, j.q_lut) for j in jets] == expected, number

            ex = rounded(sum(t * value(c) for t, c in zip(rows, COS_CODES)))
            ey = rounded(sum(t * value(s) for t, s in zip(rows, SIN_CODES)))
            found = sums_words(xing)
            assert (found["et"], found["ex"], found["ey"]) == (sum(rows), ex, ey), number
            cal = [(phi, et) for phi, _, et, _ in expected]
            mhtx = rounded(sum(et * value(COS_CODES[phi]) for phi, et in cal))
            mhty = rounded(sum(et * value(SIN_CODES[phi]) for phi, et in cal))
            assert (found["ht"], found["mhtx"], found["mhty"]) == (
                sum(et for _, et in cal), mhtx, mhty), number
            assert summary["jet_count"] == summary["ht_count"] == 3

    sc.check(flags_and_factors)
