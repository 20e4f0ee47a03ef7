from dtau_model import REG_LINK_STATUS

ALIGN_LINK = 3
DOWN_LINK = 7


def build(sc):
    sc.random_crossings(-2, 76, "sparse")
    sc.configure(orbit_len=16)
    sc.lock()

    # an ID, a framing and a BX error each end one alignment
    sc.inject(ALIGN_LINK, 2, "id")
    sc.inject(ALIGN_LINK, 18, "gap", word=5)
    sc.inject(ALIGN_LINK, 34, "bx")

    # a BX error takes the lane down, the CRC and ID errors then meet a DOWN lane
    sc.inject(DOWN_LINK, 1, "bx")
    sc.inject(DOWN_LINK, 3, "crc", word=2, bit=11)
    sc.inject(DOWN_LINK, 5, "id")

    sc.run_to(72, 3)
    sc.read(REG_LINK_STATUS + 4 * ALIGN_LINK, expect=2 | 1 << 12 | 1 << 20 | 1 << 28)
    sc.read(REG_LINK_STATUS + 4 * DOWN_LINK, expect=2 | 1 << 12)
    sc.end()

    def rejoin(model):
        assert min(model.valid_numbers(ALIGN_LINK)) == 57
        assert min(model.valid_numbers(DOWN_LINK)) == 25

    sc.check(rejoin)
