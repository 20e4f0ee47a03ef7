from dtau_model import REG_ERR_STICKY, REG_LINK_STATUS

AGES = {0: 3, 1: 34, 2: 2, 3: 35, 20: 3, 21: 34}


def build(sc):
    for link, age in AGES.items():
        sc.set_skew(link, age)
    sc.random_crossings(-2, 60, "sparse")
    sc.configure(orbit_len=16)
    sc.lock()
    sc.run_to(36, 3)
    for link, age in AGES.items():
        state = 2 if 3 <= age <= 34 else 4
        sc.read(REG_LINK_STATUS + 4 * link, expect=state)
    sc.read(REG_ERR_STICKY, expect=1 << 5)
    sc.end()

    def window_edges(model):
        for link, age in AGES.items():
            valid = model.valid_numbers(link)
            if 3 <= age <= 34:
                assert valid and min(valid) == 9, (link, valid[:3])
            else:
                assert not valid, link

    sc.check(window_edges)
