from dtau_model import *  # noqa: F401,F403

SEED = 29
CROSSINGS = 100
SEED_THR = 15
EG_THR = 12


def build(sc):
    sc.random_crossings(-2, CROSSINGS + 12, "dense")
    numbers = range(10, CROSSINGS + 10)
    sc.wait_lut_init()
    sc.random_luts(numbers)
    sc.random_eg_luts(numbers, entries=48, eg_thr=EG_THR, seed_thr=SEED_THR)
    sc.write(REG_SEED_THR, SEED_THR)
    sc.write(REG_EG_THR, EG_THR)
    sc.configure(orbit_len=32)
    sc.commit(0)
    sc.sync()
    sc.lock()
    sc.end_after(CROSSINGS + 9)

    def merges_and_decisions(model):
        xings = [model.crossing(n) for n in numbers]
        assert all(all(x.lane_valid) for x in xings)
        sent = [c for x in xings for c in x.result.eg_sent]
        merged = sum(1 for c in sent if c.merged)
        assert merged > CROSSINGS, f"only {merged} merged e/gamma candidates"
        assert sum(x.result.eg_sort_overflow for x in xings) > 0
        for x in xings:
            result = x.result
            assert result.seeds == len(result.eg_sent) + result.presort_overflow \
                + result.eg_sort_overflow
        for field in ("shape_pass", "hoe_pass", "fine_grain"):
            hits = sum(1 for c in sent if getattr(c, field))
            assert 20 < hits < len(sent) - 20, (field, hits, len(sent))
        assert len({c.shape for c in sent}) > 100

    sc.check(merges_and_decisions)
