import importlib.util
import pathlib

from dtau_model import prbs, readout

LINKS = (0, 6, 7)
HERE = pathlib.Path(__file__).resolve().parent


def readout_case(name):
    spec = importlib.util.spec_from_file_location(name, HERE / f"{name}.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


BASE = readout_case("readout_back_to_back")


def build(sc):
    """The stimulus and checks of readout_back_to_back, with OUT_TEST on links 0, 6 and 7 in
    turn while its fragments are recorded."""
    windows = {link: [] for link in LINKS}
    lock = sc.lock

    def lock_then_test(at=None):
        cycle = lock(at)
        # the accepted crossings leave from about R(FIRST - L1A_LAT) + 46 on
        accepted = BASE.FIRST - readout.lat_window(sc.cfg, sc.latency)[0]
        first = sc.release(accepted) + 40
        span = 10 * sc.cfg.payload_slots // len(LINKS)
        for turn, link in enumerate(LINKS):
            op = prbs.test_write(sc, prbs.REG_OUT_TEST, 1 << link, at=first + turn * span)
            if turn:
                windows[LINKS[turn - 1]].append((windows[LINKS[turn - 1]].pop()[0],
                                                 op.taken_at + 2))
            windows[link].append((op.taken_at + 2, None))
            sc.wait(20)
            prbs.test_write(sc, prbs.REG_OUT_TEST_INJECT, 1 << link)
        op = prbs.test_write(sc, prbs.REG_OUT_TEST, 0, at=first + len(LINKS) * span)
        windows[LINKS[-1]].append((windows[LINKS[-1]].pop()[0], op.taken_at + 2))
        sc.sync()
        return cycle

    sc.lock = lock_then_test
    BASE.build(sc)

    def test_bits(model):
        checked, marked = prbs.check_test_bits(model, windows)
        print(f"output test bits checked in {checked} fragments, links marked {sorted(marked)}")
        assert checked > 0 and marked == set(LINKS), marked

    sc.check(test_bits)
