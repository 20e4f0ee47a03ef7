LINK = 12
NUMBER = 14


def build(sc):
    # the large tower sits on the faulty link, seeds beside it see an invalid window
    sc.deposit(NUMBER, 7, LINK, 300)
    sc.deposit(NUMBER, 7, LINK - 2, 90)
    sc.deposit(NUMBER, 3 + 7, LINK + 1, 80)
    sc.deposit(NUMBER, 5, LINK + 5, 70)
    sc.deposit(NUMBER + 1, 7, LINK, 300)
    sc.wait_lut_init()
    sc.configure(orbit_len=16)
    sc.lock()
    sc.inject(LINK, NUMBER, "crc", word=4, bit=8)
    sc.end_after(NUMBER + 1)

    def no_candidate_from_it(model):
        sent = model.crossing(NUMBER).result.sent
        assert [(c.col, c.q_window) for c in sent] == [(LINK - 2, True), (LINK + 1, True),
                                                         (LINK + 5, False)], sent
        assert [c.cal_et for c in model.crossing(NUMBER + 1).result.sent] == [300]

    sc.check(no_candidate_from_it)
