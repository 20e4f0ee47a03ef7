from dtau_model import *  # noqa: F401,F403

SEED = 31
CROSSINGS = 120
EG_THR = 8


def build(sc):
    cfg = sc.cfg
    rng = sc.rng
    sc.random_crossings(-2, CROSSINGS + 12, "sparse", deposits=(6, 14))
    numbers = range(10, CROSSINGS + 10)
    used = sc.eg_addresses(numbers, eg_thr=EG_THR)
    shape_words = {a: int(rng.integers(0, 1 << 32)) for a in used["shape"][:128]}
    hoe_words = {a: int(rng.integers(0, 1 << 16)) for a in range(cfg.eg_hoe_words)}

    sc.wait_lut_init()
    sc.load_lut("shape", shape_words)
    sc.load_lut("hoe", hoe_words)
    sc.write(REG_EG_THR, EG_THR)
    sc.configure(orbit_len=32)
    sc.commit(0)
    sc.sync()
    sc.lock()
    sc.run_to(40)
    for addr in list(shape_words)[:8]:
        sc.read(WIN_EG_SHAPE_ACTIVE + 4 * addr, expect=shape_words[addr])
        sc.read(WIN_EG_SHAPE_SHADOW + 4 * addr, expect=0)
    for addr in (0, 1, cfg.eg_hoe_words - 1):
        sc.read(WIN_EG_HOE_ACTIVE + 4 * addr, expect=hoe_words[addr])
    sc.end_after(CROSSINGS + 9)

    def decisions_follow_tables(model):
        sent = [c for n in numbers for c in model.crossing(n).result.eg_sent]
        loaded = [c for c in sent if c.shape_addr in shape_words]
        assert len(loaded) > len(sent) // 2, (len(loaded), len(sent))
        for field in ("shape_pass", "hoe_pass"):
            hits = sum(1 for c in loaded if getattr(c, field))
            assert 20 < hits < len(loaded) - 20, (field, hits, len(loaded))
        assert len({c.hoe_bit for c in sent}) == 16

    sc.check(decisions_follow_tables)
