from dtau_model import REG_ERR_STICKY, REG_LINK_STATUS

LINK = 11
SLIP_AT = 21


def build(sc):
    sc.set_skew(LINK, 20)
    sc.random_crossings(-2, 60, "sparse")
    sc.configure(orbit_len=16)
    sc.lock()
    sc.slip(LINK, SLIP_AT, 10)
    sc.run_to(44, 3)
    sc.read(REG_LINK_STATUS + 4 * LINK, expect=2 | 1 << 12 | 1 << 20)
    sc.read(REG_ERR_STICKY, expect=1 << 2 | 1 << 4 | 1 << 6)
    sc.end()

    def slipped_crossing_invalid(model):
        xing = model.crossing(SLIP_AT + 1)
        assert xing.lane_class[LINK] == "bx" and not xing.lane_valid[LINK]
        valid = model.valid_numbers(LINK)
        assert SLIP_AT - 1 in valid
        assert min(n for n in valid if n > SLIP_AT) == 41

    sc.check(slipped_crossing_invalid)
