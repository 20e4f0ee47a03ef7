from dtau_model import REG_LINK_STATUS


def build(sc):
    sc.wait_lut_init()
    sc.configure(orbit_len=16)
    sc.lock()

    sc.deposit(12, 6, 10, 120)
    sc.deposit(12, 7, 10, 40)
    sc.deposit(12, 6, 11, 15)
    sc.deposit(12, 9, 25, 300)
    sc.deposit(12, 9, 24, 80)

    sc.run_to(14)
    for link in range(sc.cfg.num_links):
        sc.read(REG_LINK_STATUS + 4 * link)
    sc.run_to(16)
    sc.end()

    def one_candidate_pair(model):
        xing = next(x for x in model.crossings if x.number == 12)
        assert all(xing.lane_valid), "every link must be valid by crossing 12"
        assert [c.cal_et for c in xing.result.sent] == [380, 160], xing.result.sent
        others = [x for x in model.crossings if x.number != 12 and x.result.sent]
        assert not others, "only crossing 12 carries towers"

    sc.check(one_candidate_pair)
