from dtau_model import REG_DROP_COUNT

# two seeds per core row, with equal ETs across rows to exercise the tie order
COLUMNS = ((5, 19), (9, 23), (13, 27), (17, 31))
DEPOSITS = [(4 + row, col, et) for row in range(8)
            for col, et in zip(COLUMNS[row % 4], (100 + 10 * (row % 3), 150 - 5 * row))]


def build(sc):
    for row, col, et in DEPOSITS:
        sc.deposit(12, row, col, et)
    sc.wait_lut_init()
    sc.configure(orbit_len=16)
    sc.lock()
    sc.run_to(20)
    sc.read(REG_DROP_COUNT, expect=4 << 16)
    sc.end_after(12)

    def top_twelve(model):
        result = model.crossing(12).result
        assert result.seeds == 16 and result.sort_overflow == 4
        order = [(-c.cal_et, c.phi, c.eta) for c in result.sent]
        assert order == sorted(order) and len(result.sent) == 12
        ets = [c.cal_et for c in result.sent]
        assert len(set(ets)) < len(ets), "ties must occur"

    sc.check(top_twelve)
