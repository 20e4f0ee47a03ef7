from dtau_model import *  # noqa: F401,F403
from dtau_model import generators
from dtau_model.lut_errors import (JET, REPLICAS, check_irq, lut_words, scrub_pass_cycles, upset,
                                   upset_all_replicas)
from dtau_model.scenario import jet_factors, jet_summary, jet_words

SEED = 47
ORBIT = 16
ACTIVE = 1
SHADOW = 0
QUIET_FROM = 110  # links stop, so the scrub wait carries no link words
MASS_AT = 116     # crossing whose release sees the mass upsets, with no jet left
CODE_BITS = 26
CAPTURE_VALID = 1 << 31

# crossing -> (row, col, ET, kind), one jet each on its own LUT word
TARGETS = {
    12: (6, 8, 120, "single"),
    16: (5, 20, 200, "double"),
    20: (10, 27, 260, "single"),
    24: (9, 14, 90, "double"),
}

# Ranks 5 and 6 of this crossing read one jet word, through port 0 and port 1, and only
# replica 1 of it is upset. (row, col, ET) by rank, the last two in mirror columns.
PORTS_AT = 28
PORTS_TOWERS = [(4, 4, 240), (4, 9, 230), (4, 14, 220), (4, 19, 210), (4, 24, 200),
                (9, 9, 110), (9, 26, 105)]


def flips(rng, kind):
    first = int(rng.integers(0, CODE_BITS))
    if kind == "single":
        return [first]
    return [first, (first + 1 + int(rng.integers(0, CODE_BITS - 1))) % CODE_BITS]


def factor_pair(rng):
    # never the default, so a default lookup shows
    return jet_factors(int(rng.integers(300, 1024)), int(rng.integers(300, 1024)))


def capture(bank, replica, addr):
    return CAPTURE_VALID | (JET & 3) << 29 | bank << 28 | replica << 26 | (JET >> 2) << 25 | addr


def build(sc):
    cfg = sc.cfg
    rng = sc.rng

    # one isolated jet per target crossing, random sparse traffic elsewhere
    sc.random_crossings(40, QUIET_FROM - 40, "sparse", deposits=(2, 8), halo=False)
    words = {}
    addresses = {}
    for number, (row, col, et, kind) in TARGETS.items():
        sc.towers(number, generators.empty(cfg))
        sc.deposit(number, row, col, et)
        addresses[number] = list(sc.jet_addresses([number]))[0]
        words[addresses[number]] = factor_pair(rng)
    assert len(words) == len(TARGETS)

    sc.towers(PORTS_AT, generators.empty(cfg))
    for row, col, et in PORTS_TOWERS:
        sc.deposit(PORTS_AT, row, col, et)
    used = sc.jet_addresses([PORTS_AT])
    ports_word = list(used)[0]
    assert used[ports_word] == [1] and ports_word not in words
    for addr in used:
        words.setdefault(addr, factor_pair(rng))
    for link in range(cfg.num_links):
        sc.stop_link(link, QUIET_FROM)

    # Each write waits for the one before, so the scrub phase of the bank stays known to a
    # few cycles and the counts stay exact.
    sc.wait_lut_init()
    for addr, value in sorted(words.items()):
        sc.load_lut("jet", {addr: value})
        sc.sync()
    sc.write(REG_IRQ_ENABLE, 1 << ERR_LUT_DED)
    sc.configure(orbit_len=ORBIT)
    sc.commit(0)
    sc.sync()
    sc.lock()

    # targeted upsets in every replica just before the release of the crossing that reads them
    sc.run_to(11)
    check_irq(sc, 0)
    for number, (row, col, et, kind) in TARGETS.items():
        sc.run_to(number, -3)
        upset_all_replicas(sc, JET, ACTIVE, addresses[number], flips(rng, kind))
        if number == 16:
            sc.at(sc.release(16) + 60)
            check_irq(sc, 1)

    # replica 1 only, which rank 6 reads and rank 5 does not
    sc.run_to(PORTS_AT, -3)
    upset(sc, JET, ACTIVE, 1, ports_word, flips(rng, "double"))

    # the shadow bank: a single-bit upset in every replica and one double-bit upset
    sc.run_to(30)
    taken = {ACTIVE: set(addresses.values()) | {ports_word}, SHADOW: set()}

    def free_word(bank):
        addr = int(rng.integers(0, lut_words(cfg, JET)))
        while addr in taken[bank]:
            addr = int(rng.integers(0, lut_words(cfg, JET)))
        taken[bank].add(addr)
        return addr

    for replica in range(REPLICAS[JET]):
        upset(sc, JET, SHADOW, replica, free_word(SHADOW), flips(rng, "single"))
    upset(sc, JET, SHADOW, 1, free_word(SHADOW), flips(rng, "double"))

    # every other word of one replica per bank, for the scrub pass length
    sc.run_to(MASS_AT, -2)
    for bank, replica in ((ACTIVE, 1), (SHADOW, 0)):
        for addr in range(lut_words(cfg, JET)):
            if addr not in taken[bank]:
                upset(sc, JET, bank, replica, addr, flips(rng, "single"))

    # Counts once every single-bit upset is rewritten, and again after a clear, when only
    # the uncorrectable words left in place have counted.
    rewritten = sc.release(MASS_AT) + scrub_pass_cycles(cfg, JET) + 20
    sc.at(rewritten)
    sc.read(REG_LUT_ERR_COUNT)
    sc.sync()
    sc.write(REG_LUT_ERR_COUNT, 0)
    sc.read(REG_ERR_STICKY, mask=1 << ERR_LUT_DED, expect=1 << ERR_LUT_DED)
    sc.read(REG_LUT_ERR_CAPTURE, expect=capture(ACTIVE, 0, addresses[16]))
    sc.at(rewritten + scrub_pass_cycles(cfg, JET) + 200)
    sc.read(REG_LUT_ERR_COUNT)
    sc.read(REG_LUT_ERR_CAPTURE, expect=capture(ACTIVE, 0, addresses[16]))
    sc.read(WIN_JET_ACTIVE + 4 * addresses[16], resp=SLVERR)
    sc.read(WIN_JET_ACTIVE + 4 * addresses[24], resp=SLVERR)
    sc.read(WIN_JET_ACTIVE + 4 * addresses[12], expect=words[addresses[12]])
    sc.read(WIN_JET_ACTIVE + 4 * addresses[20], expect=words[addresses[20]])
    check_irq(sc, 1)
    sc.end()

    def upsets_seen(model):
        for number, (row, col, et, kind) in TARGETS.items():
            xing = model.crossing(number)
            summary = jet_summary(xing)
            flags = (summary["lut_sec"], summary["lut_ded"], summary["pileup_sec"],
                     summary["pileup_ded"])
            assert flags == ((1, 0, 0, 0) if kind == "single" else (0, 1, 0, 0)), number
            assert xing.result.lut_flags == 0 and xing.result.eg_lut_flags == 0, number
            [jet] = jet_words(cfg, xing)
            factor = 256 if kind == "double" else words[addresses[number]] >> 10 * (
                xing.result.jet_sent[0].comp_et & 1) & 0x3FF
            assert (jet.phi, jet.eta) == (row - cfg.halo_rows, col - cfg.halo_cols)
            assert jet.q_lut == (kind == "double") and jet.cal_et == et * factor >> 8, number

        xing = model.crossing(PORTS_AT)
        found = jet_words(cfg, xing)
        assert [(j.phi, j.eta) for j in found] == [
            (row - cfg.halo_rows, col - cfg.halo_cols) for row, col, _ in PORTS_TOWERS]
        assert [j.q_lut for j in found] == [False] * 6 + [True]
        factor = words[ports_word] >> 10 & 0x3FF
        assert [j.cal_et for j in found[5:]] == [110 * factor >> 8, 105]
        summary = jet_summary(xing)
        assert (summary["lut_sec"], summary["lut_ded"]) == (0, 1)

        counts = [op for op in model.stim.axi if op.addr == REG_LUT_ERR_COUNT and op.kind != "W"]
        assert all(op.kind == "R" and op.mask == 0xFFFFFFFF for op in counts)
        assert counts[-1].data >> 16 >= 3, "uncorrectable words not reported again"

    sc.check(upsets_seen)
