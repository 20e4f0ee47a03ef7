from dtau_model import REG_ERR_STICKY, REG_LINK_STATUS

ORBIT = 64
LINK = 7
STOP = 20
RESTORE = ORBIT + 1    # the BC0 frame of the second orbit is the last one lost


def build(sc):
    sc.random_crossings(-2, 2 * ORBIT + 20, "sparse")
    sc.configure(orbit_len=ORBIT)
    sc.lock()
    sc.stop_link(LINK, STOP, word=3, until=RESTORE)
    sc.run_to(2 * ORBIT + 12, 3)
    sc.read(REG_LINK_STATUS + 4 * LINK, expect=2 | 4 << 20)
    sc.read(REG_ERR_STICKY, expect=1 << 2 | 1 << 5 | 1 << 6)
    sc.end()

    def recovery_bound(model):
        valid = model.valid_numbers(LINK)
        first_again = min(n for n in valid if n >= RESTORE)
        bound = RESTORE + ORBIT + 8
        print(f"link {LINK}: first good crossing {RESTORE}, towers valid again at "
              f"{first_again}, bound {bound}")
        assert first_again <= bound
        assert first_again == bound, "worst case must meet the bound exactly"
        assert not [n for n in valid if STOP <= n < first_again]
        assert {9, STOP - 1} <= set(valid)

    sc.check(recovery_bound)
