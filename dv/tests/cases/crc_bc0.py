from dtau_model import REG_LINK_STATUS

UP_LINK = 5
ALIGN_LINK = 30


def build(sc):
    sc.random_crossings(-2, 64, "sparse")
    for number in (0, 16):
        sc.deposit(number, 8, UP_LINK, 200)
    sc.configure(orbit_len=16)
    sc.lock()
    sc.inject(ALIGN_LINK, 0, "crc", word=4, bit=7)
    sc.inject(UP_LINK, 16, "crc")
    sc.run_to(44, 3)
    sc.read(REG_LINK_STATUS + 4 * UP_LINK, expect=2 | 1 << 4)
    sc.read(REG_LINK_STATUS + 4 * ALIGN_LINK, expect=2 | 1 << 4)
    sc.end()

    def only_that_crossing(model):
        up = model.valid_numbers(UP_LINK)
        assert 15 in up and 16 not in up and 17 in up
        align = model.valid_numbers(ALIGN_LINK)
        assert min(align) == 25, f"aligning link valid from {min(align)}"
        sent = model.crossing(16).result.sent
        assert not any(c.col == UP_LINK for c in sent)

    sc.check(only_that_crossing)
