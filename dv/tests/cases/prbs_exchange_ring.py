from dtau_model import prbs
from dtau_model.ring import NUM_REGIONS, lane_source, set_region

SEED = 43
ORBIT = 16
LAST = 5 * ORBIT
SOURCE = 0                      # region whose link 0 sends the pattern
RECEIVERS = ((1, 0), (2, 2))    # (region, exchange lane) fed by that link
INJECTS = 3


def build(ring):
    ring.random_strips(-2, LAST + 4, "sparse", deposits=(6, 12), halo=False)
    ring.each(lambda sc: sc.wait_lut_init())
    for region in range(NUM_REGIONS):
        set_region(ring[region], region + 1, lane_source(region, 0) + 1,
                   lane_source(region, 2) + 1)
    ring.each(lambda sc: sc.configure(orbit_len=ORBIT))
    ring.lock()
    ring.run_to(ORBIT + 2)

    # receivers first, then the pattern
    for region, lane in RECEIVERS:
        prbs.test_write(ring[region], prbs.REG_EXCH_TEST, 1 << lane)
    ring.align()
    prbs.test_write(ring[SOURCE], prbs.REG_OUT_TEST, 1 << 0)
    ring.run_to(ORBIT + 10)
    clean = [prbs.read_status(ring[region], lane, exchange=True) for region, lane in RECEIVERS]
    ring.align()
    for _ in range(INJECTS):
        prbs.test_write(ring[SOURCE], prbs.REG_OUT_TEST_INJECT, 1 << 0)
        ring[SOURCE].wait(25)
    ring.run_to(ORBIT + 20)
    injected = [prbs.read_status(ring[region], lane, exchange=True)
                for region, lane in RECEIVERS]

    # the receivers leave test before the source goes back to frames
    ring.align()
    for region, lane in RECEIVERS:
        prbs.test_write(ring[region], prbs.REG_EXCH_TEST, 0)
    ring.align()
    prbs.test_write(ring[SOURCE], prbs.REG_OUT_TEST, 0)
    ring.end_after(LAST)

    def counts(models):
        for ops in clean:
            seen = prbs.decoded(ops)
            assert seen["state"] == prbs.LOCKED and seen["errors"] == 0, seen
            assert seen["losses"] == 0 and seen["words"] > 0, seen
        for ops in injected:
            seen = prbs.decoded(ops)
            assert seen["state"] == prbs.LOCKED, seen
            assert (seen["errors"], seen["losses"]) == (INJECTS, 0), seen

    ring.check(counts)
