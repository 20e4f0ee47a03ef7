from dtau_model import DITAU_OFFSET, OUTPUT_OFFSET, SUMS_OFFSET, prbs

ORBIT = 16
INJECTS = 3
SPAN = 260                      # cycles each link spends under test
OFFSET = {6: SUMS_OFFSET, 7: DITAU_OFFSET}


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
        starts = {link: sorted(xing.release + OFFSET.get(link, OUTPUT_OFFSET)
                               for xing in model.crossings) for link in range(8)}
        back = {}
        for link, (first, cleared) in windows.items():
            back[link] = next(c for c in starts[link] if c >= cleared)
            assert back[link] - cleared < 10, (link, back[link], cleared)
        checked = 0
        marked = set()
        for fragment in model.readout.fragments:
            if not fragment.data or fragment.truncated or 75 not in fragment.words:
                continue
            xing = model.readout.xings[(fragment.l1a.lock, fragment.l1a.number)]
            bits = 0
            for link, (first, cleared) in windows.items():
                word0 = xing.release + OFFSET.get(link, OUTPUT_OFFSET)
                if word0 + 8 >= first and word0 < back[link]:
                    bits |= 1 << link
            assert fragment.words[75] >> 24 == bits, (fragment.l1a.number, hex(bits))
            checked += 1
            marked |= {link for link in range(8) if bits >> link & 1}
        print(f"output test bits checked in {checked} fragments, links marked {sorted(marked)}")
        assert checked > 20 and len(marked) >= 4

    sc.check(trailer_bits)
