from dtau_model import *  # noqa: F401,F403
from dtau_model import generators
from dtau_model.lut_errors import (HOE, REPLICAS, SHAPE, check_irq, lut_words, scrub_pass_cycles,
                                   upset, upset_all_replicas)

SEED = 43
ORBIT = 16
ACTIVE = 1
SHADOW = 0
QUIET_FROM = 110  # links stop, so the long scrub wait carries no link words
MASS_AT = 116     # crossing whose release sees the mass upsets, with no candidate left
CODE_BITS = {SHAPE: 39, HOE: 22}

# crossing -> (row, col, ET, H/E code, fine grain, LUT, kind)
TARGETS = {
    12: (6, 8, 120, 3, 1, SHAPE, "single"),
    14: (7, 12, 90, 5, 0, HOE, "single"),
    16: (5, 20, 200, 6, 1, SHAPE, "double"),
    24: (10, 27, 150, 2, 1, HOE, "double"),
}

# Ranks 5 and 6 of this crossing read one H/E word, through port 0 and port 1, and only
# replica 1 of it is upset. (row, col, ET) by rank, the last two in mirror columns.
PORTS_AT = 28
PORTS_TOWERS = [(4, 6, 240), (4, 14, 230), (4, 22, 220), (4, 30, 210), (8, 16, 200),
                (8, 9, 110), (11, 26, 105)]
PORTS_HOE = (5, 1)  # H/E code and fine grain of the last two


def flips(rng, lut, kind):
    bits = CODE_BITS[lut]
    first = int(rng.integers(0, bits))
    if kind == "single":
        return [first]
    return [first, (first + 1 + int(rng.integers(0, bits - 1))) % bits]


def build(sc):
    cfg = sc.cfg
    rng = sc.rng

    # one isolated tower per target crossing, random sparse traffic elsewhere
    sc.random_crossings(40, QUIET_FROM - 40, "sparse", deposits=(2, 8), halo=False)
    shape_words = {}
    hoe_words = {}
    addresses = {}
    for number, (row, col, et, hoe, fine, lut, kind) in TARGETS.items():
        sc.towers(number, generators.empty(cfg))
        sc.deposit(number, row, col, et | hoe << 9 | fine << 12)
        used = sc.eg_addresses([number])
        shape_addr, hoe_addr = used["shape"][0], used["hoe"][0]
        # the decision bit of the candidate passes, the other bits are random
        shape_words[shape_addr] = int(rng.integers(0, 1 << 32)) | 1
        hoe_words[hoe_addr] = int(rng.integers(0, 1 << 16)) | 1 << (hoe << 1 | fine)
        addresses[number] = shape_addr if lut == SHAPE else hoe_addr
    assert len(shape_words) == len(hoe_words) == len(TARGETS)

    # seven seeds, ranks 5 and 6 on one H/E word
    sc.towers(PORTS_AT, generators.empty(cfg))
    code, fine = PORTS_HOE
    for row, col, et in PORTS_TOWERS:
        sc.deposit(PORTS_AT, row, col, et | code << 9 | fine << 12)
    used = sc.eg_addresses([PORTS_AT])
    ports_shape, ports_hoe = used["shape"][0], used["hoe"][0]
    assert ports_hoe not in hoe_words and ports_shape not in shape_words
    shape_words[ports_shape] = int(rng.integers(0, 1 << 32)) | 1
    hoe_words[ports_hoe] = int(rng.integers(0, 1 << 16)) | 1 << (code << 1 | fine)
    for link in range(cfg.num_links):
        sc.stop_link(link, QUIET_FROM)

    sc.wait_lut_init()
    sc.load_lut("shape", shape_words)
    sc.load_lut("hoe", hoe_words)
    sc.write(REG_IRQ_ENABLE, 1 << ERR_LUT_DED)
    sc.configure(orbit_len=ORBIT)
    sc.commit(0)
    sc.sync()
    sc.lock()

    # targeted upsets in every replica just before the release of the crossing that reads them
    sc.run_to(11)
    check_irq(sc, 0)
    for number, (row, col, et, hoe, fine, lut, kind) in TARGETS.items():
        sc.run_to(number, -3)
        upset_all_replicas(sc, lut, ACTIVE, addresses[number], flips(rng, lut, kind))
        if number == 16:
            sc.at(sc.release(16) + 60)
            check_irq(sc, 1)

    # replica 1 only, which rank 6 reads and rank 5 does not
    sc.run_to(PORTS_AT, -3)
    upset(sc, HOE, ACTIVE, 1, ports_hoe, flips(rng, HOE, "double"))

    # the shadow bank: a single-bit upset in every replica and one double-bit upset each
    sc.run_to(30)
    taken = {(SHAPE, ACTIVE): {addresses[n] for n in (12, 16)},
             (HOE, ACTIVE): {addresses[n] for n in (14, 24)} | {ports_hoe},
             (SHAPE, SHADOW): set(), (HOE, SHADOW): set()}
    for lut in (SHAPE, HOE):
        for replica in range(REPLICAS[lut]):
            addr = int(rng.integers(0, lut_words(cfg, lut)))
            while addr in taken[(lut, SHADOW)]:
                addr = int(rng.integers(0, lut_words(cfg, lut)))
            upset(sc, lut, SHADOW, replica, addr, flips(rng, lut, "single"))
            taken[(lut, SHADOW)].add(addr)
        addr = int(rng.integers(0, lut_words(cfg, lut)))
        while addr in taken[(lut, SHADOW)]:
            addr = int(rng.integers(0, lut_words(cfg, lut)))
        upset(sc, lut, SHADOW, 1, addr, flips(rng, lut, "double"))
        taken[(lut, SHADOW)].add(addr)

    # every other word of one replica per bank and LUT, for the scrub pass length
    sc.run_to(MASS_AT, -2)
    mass = {(SHAPE, ACTIVE): 0, (SHAPE, SHADOW): 0, (HOE, ACTIVE): 1, (HOE, SHADOW): 0}
    for (lut, bank), replica in mass.items():
        for addr in range(lut_words(cfg, lut)):
            if addr not in taken[(lut, bank)]:
                upset(sc, lut, bank, replica, addr, flips(rng, lut, "single"))

    # Counts once every single-bit upset is rewritten, and again after a clear, when only
    # the uncorrectable words left in place have counted. Each count read and the clear
    # follow a sync, so that their handshakes fall in a few known cycles.
    rewritten = sc.release(MASS_AT) + scrub_pass_cycles(cfg, SHAPE) + 20
    sc.at(rewritten)
    sc.read(REG_LUT_ERR_COUNT)
    sc.sync()
    sc.write(REG_LUT_ERR_COUNT, 0)
    sc.read(REG_ERR_STICKY, mask=1 << ERR_LUT_DED, expect=1 << ERR_LUT_DED)
    sc.read(REG_LUT_ERR_CAPTURE)
    sc.at(rewritten + scrub_pass_cycles(cfg, HOE) + 200)
    sc.read(REG_LUT_ERR_COUNT)
    sc.read(REG_LUT_ERR_CAPTURE)
    sc.read(WIN_EG_SHAPE_ACTIVE + 4 * addresses[16], resp=SLVERR)
    sc.read(WIN_EG_HOE_ACTIVE + 4 * addresses[24], resp=SLVERR)
    sc.read(WIN_EG_SHAPE_ACTIVE + 4 * addresses[12], expect=shape_words[addresses[12]])
    sc.read(WIN_EG_HOE_ACTIVE + 4 * addresses[14], expect=hoe_words[addresses[14]])
    check_irq(sc, 1)
    sc.end()

    def upsets_seen(model):
        flags = {n: model.crossing(n).result.eg_lut_flags for n in TARGETS}
        assert flags == {12: 1, 14: 4, 16: 2, 24: 8}, flags
        for number in (12, 14):
            cand = model.crossing(number).result.eg_sent[0]
            assert not cand.q_lut and cand.shape_pass and cand.hoe_pass
        for number in (16, 24):
            cand = model.crossing(number).result.eg_sent[0]
            assert cand.q_lut and not cand.shape_pass and not cand.hoe_pass
        for number in TARGETS:
            assert model.crossing(number).result.lut_flags == 0
        ports = model.crossing(PORTS_AT).result
        assert ports.eg_lut_flags == 8 and ports.lut_flags == 0
        assert [c.hoe_addr for c in ports.eg_sent[5:7]] == [ports_hoe] * 2
        assert [(c.q_lut, c.shape_pass, c.hoe_pass) for c in ports.eg_sent] == \
            [(False, c.shape_pass, c.hoe_pass) for c in ports.eg_sent[:6]] + [(True, False, False)]
        assert ports.eg_sent[5].shape_pass and ports.eg_sent[5].hoe_pass
        captures = [op for op in model.stim.axi if op.addr == REG_LUT_ERR_CAPTURE]
        assert captures[0].data >> 29 == 0b111 and captures[0].data & 0x7FF == addresses[16]
        counts = [op for op in model.stim.axi if op.addr == REG_LUT_ERR_COUNT and op.kind != "W"]
        assert all(op.kind == "R" and op.mask == 0xFFFFFFFF for op in counts)
        assert counts[-1].data >> 16 >= 3, "uncorrectable words not reported again"

    sc.check(upsets_seen)
