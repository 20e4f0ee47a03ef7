from dtau_model import REG_LUT_STATUS


def build(sc):
    sc.configure(orbit_len=16)
    sc.lock()
    for number in range(12, 24):
        sc.deposit(number, 4 + number % 8, 6 + 2 * (number % 12), 30 + 20 * (number - 12))
    sc.run_to(20)
    sc.read(REG_LUT_STATUS, expect=0)
    sc.end_after(23)

    def defaults_before_init(model):
        seen = 0
        for xing in model.crossings:
            assert xing.lut_ready is False
            for cand in xing.result.sent:
                assert cand.iso == 0 and cand.q_lut and not cand.tight and not cand.loose
                assert cand.cal_et == cand.raw_et
                seen += 1
        assert seen >= 12

    sc.check(defaults_before_init)
