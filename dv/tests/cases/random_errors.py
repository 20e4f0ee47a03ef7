from dtau_model import REG_ERR_STICKY

CROSSINGS = 160
FAULTS = ("crc", "gap", "early_sof", "missing_sof", "id", "bx")


def build(sc):
    rng = sc.rng
    sc.random_crossings(-2, CROSSINGS + 12, "sparse")
    sc.wait_lut_init()
    sc.configure(orbit_len=32)
    sc.lock()

    # Faults from crossing 12 on, about one link in eight per crossing.
    for number in range(12, CROSSINGS):
        for link in rng.choice(sc.cfg.num_links, size=int(rng.integers(0, 9)), replace=False):
            link = int(link)
            pick = rng.random()
            if pick < 0.8:
                kind = FAULTS[int(rng.integers(0, len(FAULTS)))]
                params = {}
                if kind in ("gap", "early_sof"):
                    params["word"] = int(rng.integers(1, 10))
                if kind == "crc":
                    params["word"] = int(rng.integers(0, 10))
                    params["bit"] = int(rng.integers(0, 32))
                sc.inject(link, number, kind, **params)
            elif pick < 0.9:
                shift = int(rng.choice([-10, -3, -1, 1, 2, 10]))
                back = number + int(rng.integers(1, 40))
                sc.slip(link, number, shift)
                sc.slip(link, back, -shift)
            else:
                sc.stop_link(link, number, word=int(rng.integers(0, 10)),
                             until=number + int(rng.integers(1, 50)))

    sc.run_to(CROSSINGS + 10)
    sc.read(REG_ERR_STICKY, mask=0x01E)
    sc.end()

    def every_class_seen(model):
        classes = {c for x in model.crossings for c in x.lane_class if c}
        assert {"good", "crc", "framing", "id", "bx"} <= classes, classes

    sc.check(every_class_seen)
