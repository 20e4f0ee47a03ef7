SEED = 11
CROSSINGS = 110


def build(sc):
    sc.random_crossings(-2, CROSSINGS + 12, "sparse", deposits=(3, 16))
    sc.wait_lut_init()
    sc.configure(orbit_len=32)
    sc.lock()
    sc.end_after(CROSSINGS + 9)

    def distinct_and_valid(model):
        xings = [x for x in model.crossings if 10 <= x.number < CROSSINGS + 10]
        assert len(xings) == CROSSINGS
        assert all(all(x.lane_valid) for x in xings), "random errors must be off"
        assert all(x.lut_ready for x in xings)
        sent = [tuple((c.row, c.col, c.cal_et) for c in x.result.sent) for x in xings]
        assert len(set(sent)) > CROSSINGS * 9 // 10, "crossings must carry distinct data"
        assert not any(m.owner for x in xings for m in x.result.maxima), "sparse has no merge"

    sc.check(distinct_and_valid)
