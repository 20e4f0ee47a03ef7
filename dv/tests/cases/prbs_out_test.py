from dtau_model import prbs

ORBIT = 16
INJECTS = 3
SPAN = 260                      # cycles each link spends under test


def build(sc):
    sc.random_crossings(-2, 40 * ORBIT, "sparse")
    sc.timing.random(rate=0.25)
    sc.wait_lut_init()
    sc.wait(20)
    sc.configure(orbit_len=ORBIT)
    sc.lock()
    sc.run_to(ORBIT + 3)
    windows = {}
    for link in range(8):
        set_op = prbs.test_write(sc, prbs.REG_OUT_TEST, 1 << link)
        first = set_op.taken_at + 2
        sc.far_end_clear(link, first - 1)
        sc.at(first + 20)
        for _ in range(INJECTS):
            # every bit set, so the links that do not send the pattern must ignore it
            prbs.test_write(sc, prbs.REG_OUT_TEST_INJECT, 0xFF)
            sc.wait(30)
        sc.read(prbs.REG_OUT_TEST, expect=1 << link)
        sc.at(first + SPAN)
        clear_op = prbs.test_write(sc, prbs.REG_OUT_TEST, 0)
        sc.far_end_check(link, clear_op.taken_at + 1, True, INJECTS)
        windows[link] = (first, clear_op.taken_at + 2)
        sc.wait(40)
    sc.end_after((sc.now - sc.link_origin) // 10 + 4)

    def trailer_bits(model):
        checked, marked = prbs.check_test_bits(model, {k: [w] for k, w in windows.items()})
        print(f"output test bits checked in {checked} fragments, links marked {sorted(marked)}")
        assert checked > 20 and len(marked) >= 4

    sc.check(trailer_bits)
