from dtau_model import REG_LINK_STATUS

ORBIT = 64
LINK = 17


def build(sc):
    sc.set_skew(LINK, 20)
    sc.random_crossings(-2, ORBIT + 30, "sparse")
    sc.configure(orbit_len=ORBIT)
    sc.lock()
    sc.stop_link(LINK, ORBIT - 3, until=ORBIT - 2)
    sc.slip(LINK, ORBIT - 2, 1)
    sc.run_to(ORBIT + 14, 3)
    sc.read(REG_LINK_STATUS + 4 * LINK, expect=2 | 3 << 20)
    sc.end()

    def valid_from_bx9(model):
        valid = set(model.valid_numbers(LINK))
        assert ORBIT - 4 in valid
        assert not valid & set(range(ORBIT - 3, ORBIT + 9))
        assert ORBIT + 9 in valid

    sc.check(valid_from_bx9)
