SEED = 23
CROSSINGS = 100


def build(sc):
    sc.random_crossings(-2, CROSSINGS + 12, "dense")
    sc.wait_lut_init()
    sc.random_luts(range(10, CROSSINGS + 10))
    sc.write(0x18, 20)
    sc.write(0x1C, 30)
    sc.configure(orbit_len=32)
    sc.commit(0)
    sc.sync()
    sc.lock()
    sc.end_after(CROSSINGS + 9)

    def merges_happen(model):
        xings = [x for x in model.crossings if 10 <= x.number < CROSSINGS + 10]
        assert all(all(x.lane_valid) for x in xings)
        merged = sum(1 for x in xings for c in x.result.sent if c.merged)
        assert merged > CROSSINGS, f"only {merged} merged candidates"
        assert sum(x.result.sort_overflow for x in xings) > 0

    sc.check(merges_happen)
