from dtau_model import REG_DROP_COUNT, REG_ERR_STICKY

# core row 2: six seeds, equal ET 90 on columns 8 and 14
ROW_A = {5: 100, 8: 90, 11: 120, 14: 90, 17: 80, 20: 110}
# core row 6: five equal seeds
ROW_B = {6: 60, 10: 60, 14: 60, 18: 60, 22: 60}


def build(sc):
    for col, et in ROW_A.items():
        sc.deposit(12, 6, col, et)
    for col, et in ROW_B.items():
        sc.deposit(12, 10, col, et)
    sc.deposit(13, 6, 9, 50)
    sc.wait_lut_init()
    sc.configure(orbit_len=16)
    sc.lock()
    sc.run_to(20)
    sc.read(REG_DROP_COUNT, expect=3)
    sc.read(REG_ERR_STICKY, expect=1 << 8)
    sc.write(REG_DROP_COUNT, 0)
    sc.read(REG_DROP_COUNT, expect=0)
    sc.end()

    def presort(model):
        result = model.crossing(12).result
        kept = sorted((c.row, c.col) for c in result.kept)
        assert kept == [(6, 5), (6, 8), (6, 11), (6, 20), (10, 6), (10, 10), (10, 14), (10, 18)]
        assert result.seeds == 11 and result.presort_overflow == 3 and result.sort_overflow == 0
        assert model.crossing(13).result.presort_overflow == 0

    sc.check(presort)
