import numpy as np

from dtau_model import *  # noqa: F401,F403
from dtau_model import algorithm, generators, secded
from dtau_model.lut_errors import (CAL, ISO, REPLICAS, check_irq, scrub_pass_cycles, upset,
                                   upset_all_replicas)

SEED = 5
ORBIT = 16
ACTIVE = 1
SHADOW = 0
QUIET_FROM = 110  # links stop, so the long scrub wait carries no link words
MASS_AT = 116     # crossing whose release sees the mass upsets, with no candidate left

# crossing -> (row, col, ET, LUT, kind)
TARGETS = {
    12: (6, 8, 120, CAL, "single"),
    13: (9, 8, 120, CAL, "single"),
    14: (7, 12, 90, ISO, "single"),
    16: (5, 20, 200, CAL, "double"),
    24: (10, 27, 150, ISO, "double"),
}


def lookups(cfg, grid, cal, iso):
    valid = np.ones(grid.shape, dtype=bool)
    pileup = np.zeros((8, cfg.pileup_bins), dtype=np.int64)
    result = algorithm.process(cfg, grid & cfg.et_mask, valid, 0, 0, cal, iso, pileup, True)
    return result.kept[0].cal_addr, result.sent[0].iso_addr


def build(sc):
    cfg = sc.cfg
    rng = sc.rng
    cal = np.full(cfg.cal_words, CAL_DEFAULT, dtype=np.int64)
    iso = np.zeros(cfg.iso_words, dtype=np.int64)

    # one isolated tower per target crossing, random sparse traffic elsewhere
    sc.random_crossings(40, QUIET_FROM - 40, "sparse", deposits=(2, 8), halo=False)
    addresses = {}
    for number, (row, col, et, lut, kind) in TARGETS.items():
        sc.towers(number, generators.empty(cfg))
        sc.deposit(number, row, col, et)
        cal_addr, _ = lookups(cfg, sc.content[number], cal, iso)
        cal[cal_addr] = 300 + 7 * number
        _, iso_addr = lookups(cfg, sc.content[number], cal, iso)
        iso[iso_addr] = 400 << 9 | 480
        addresses[number] = cal_addr if lut == CAL else iso_addr
    assert addresses[12] == addresses[13]
    for link in range(cfg.num_links):
        sc.stop_link(link, QUIET_FROM)

    sc.wait_lut_init()
    sc.load_lut("cal", {a: int(cal[a]) for a in np.nonzero(cal != CAL_DEFAULT)[0]})
    sc.load_lut("iso", {a: int(iso[a]) for a in np.nonzero(iso)[0]})
    sc.write(REG_IRQ_ENABLE, 1 << ERR_LUT_DED)
    sc.configure(orbit_len=ORBIT)
    sc.commit(0)
    sc.sync()
    sc.lock()

    # targeted upsets just before the release of the crossing that looks them up
    sc.run_to(11)
    check_irq(sc, 0)
    for number, (row, col, et, lut, kind) in TARGETS.items():
        if number == 13:
            continue
        sc.run_to(number, -3)
        bits = {CAL: 15, ISO: 24}[lut]
        flips = [int(rng.integers(0, bits))]
        if kind == "double":
            flips.append((flips[0] + 1 + int(rng.integers(0, bits - 1))) % bits)
        upset_all_replicas(sc, lut, ACTIVE, addresses[number], flips)
        if number == 16:
            sc.at(sc.release(16) + 60)
            check_irq(sc, 1)

    # the shadow bank: a single-bit upset in every replica and one double-bit upset
    sc.run_to(30)
    shadow_words = {CAL: [], ISO: []}
    for lut, bits in ((CAL, 15), (ISO, 24)):
        for replica in range(REPLICAS[lut]):
            addr = int(rng.integers(0, cfg.cal_words if lut == CAL else cfg.iso_words))
            upset(sc, lut, SHADOW, replica, addr, [int(rng.integers(0, bits))])
            shadow_words[lut].append(addr)
    shadow_double = 1000
    upset(sc, CAL, SHADOW, 2, shadow_double, [0, 9])

    # Every other word of one replica per bank and LUT, for the scrub pass length. No
    # candidate is looked up from here on, so only the scrub reads count them.
    sc.run_to(MASS_AT, -2)
    taken = {(CAL, ACTIVE): {addresses[n] for n in (12, 16)}, (ISO, ACTIVE): {addresses[n] for n in (14, 24)},
             (CAL, SHADOW): set(shadow_words[CAL]) | {shadow_double}, (ISO, SHADOW): set(shadow_words[ISO])}
    mass = {(CAL, ACTIVE): 1, (CAL, SHADOW): 3, (ISO, ACTIVE): 0, (ISO, SHADOW): 1}
    for (lut, bank), replica in mass.items():
        words = cfg.cal_words if lut == CAL else cfg.iso_words
        bits = 15 if lut == CAL else 24
        for addr in range(words):
            if addr not in taken[(lut, bank)]:
                upset(sc, lut, bank, replica, addr, [int(rng.integers(0, bits))])

    # counts and capture once the calibration upsets are gone, then again after the
    # isolation upsets, when every uncorrectable calibration word is reported again
    sc.at(sc.release(MASS_AT) + scrub_pass_cycles(cfg, CAL) + 20)
    sc.read(REG_ERR_STICKY, mask=1 << ERR_LUT_DED, expect=1 << ERR_LUT_DED)
    sc.read(REG_LUT_ERR_CAPTURE)
    sc.read(REG_LUT_ERR_COUNT)
    sc.write(REG_LUT_ERR_COUNT, 0)
    sc.at(sc.release(MASS_AT) + scrub_pass_cycles(cfg, ISO) + 200)
    sc.read(REG_LUT_ERR_COUNT)
    sc.read(WIN_CAL_SHADOW + 4 * shadow_double, expect=CAL_DEFAULT)
    sc.read(WIN_ISO_ACTIVE + 4 * addresses[24], resp=SLVERR)
    sc.read(WIN_CAL_ACTIVE + 4 * addresses[12], expect=int(cal[addresses[12]]))
    check_irq(sc, 1)
    sc.end()

    def upsets_seen(model):
        lut_flags = {n: model.crossing(n).result.lut_flags for n in TARGETS}
        assert lut_flags == {12: 1, 13: 1, 14: 4, 16: 2, 24: 8}, lut_flags
        cand = model.crossing(16).result.sent[0]
        assert cand.q_lut and cand.cal_et == cand.raw_et == 200
        cand = model.crossing(24).result.sent[0]
        assert cand.q_lut and not cand.tight and not cand.loose
        for number in (12, 13, 14):
            cand = model.crossing(number).result.sent[0]
            assert not cand.q_lut and cand.tight and cand.loose
        assert model.crossing(12).result.sent[0].cal_et == (120 * int(cal[addresses[12]])) >> 8
        counts = [op for op in model.stim.axi if op.addr == REG_LUT_ERR_COUNT and op.kind != "W"]
        assert all(op.kind == "R" and op.mask == 0xFFFFFFFF for op in counts)
        assert counts[-1].data >> 16 >= 5, "uncorrectable words not reported again"
        # the lone seed of crossing 16 has rank 0 in its row and reads replica 0
        capture = [op for op in model.stim.axi if op.addr == REG_LUT_ERR_CAPTURE]
        assert [(op.kind, op.mask) for op in capture] == [("R", 0xFFFFFFFF)]
        assert capture[0].data == 1 << 31 | ACTIVE << 28 | addresses[16]
        opened = [w for w in model.lut_errors.open_words.values() if w != "crc"]
        assert sum(1 for w in opened if w.upsets) >= 3
        masses = [u for u in model.stim.upsets if u.cycle == sc.release(MASS_AT) - 2]
        assert len(masses) == sum((cfg.cal_words if lut == CAL else cfg.iso_words) - len(words)
                                  for (lut, bank), words in taken.items())

    sc.check(upsets_seen)
