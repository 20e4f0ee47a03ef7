import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

from dtau_model import Scenario  # noqa: E402
from dtau_model import prbs  # noqa: E402
from dtau_model.config import REG_CAPS  # noqa: E402


def recurrence_bits(count):
    bits = [1] * 31
    while len(bits) < count:
        bits.append(bits[-28] ^ bits[-31])
    return bits


def test_pattern_from_recurrence():
    words = prbs.pattern(200)
    bits = recurrence_bits(32 * 200)
    for j, word in enumerate(words):
        assert word == sum(bits[32 * j + i] << i for i in range(32)), j
    assert words[:2] == [0x7FFFFFFF, 0x38000000]


def run(checker, words):
    results = [checker.examine(word) for word in words]
    return results


def test_lock_on_eighth_match():
    checker = prbs.Checker(state=prbs.SEARCH)
    words = prbs.pattern(20, first=0x12345678)
    run(checker, words[:8])
    assert checker.state == prbs.SEARCH and checker.run == 7
    run(checker, words[8:9])
    assert checker.state == prbs.LOCKED


def test_one_flip_one_error_and_loss_after_sixteen():
    checker = prbs.Checker(state=prbs.SEARCH)
    words = prbs.pattern(60, first=0x0BADF00D)
    run(checker, words[:9])
    bits, counted, lost = checker.examine(words[9] ^ 1 << 17)
    assert (bits, counted, lost) == (1, True, False)
    results = run(checker, [w ^ 3 for w in words[10:24]])
    assert all(r == (2, True, False) for r in results)
    assert checker.examine(words[24] ^ 3) == (2, True, True)
    assert checker.state == prbs.SEARCH and checker.seed is None


def test_short_burst_keeps_lock():
    checker = prbs.Checker(state=prbs.SEARCH)
    words = prbs.pattern(60, first=0x55AA55AA)
    run(checker, words[:9])
    run(checker, [w ^ 1 for w in words[9:24]])
    assert checker.state == prbs.LOCKED
    assert checker.examine(words[24]) == (0, True, False)


def test_constants_never_lock():
    for word in (0, 0xFFFFFFFF, 0xA5A5A5A5, 0x00000001):
        checker = prbs.Checker(state=prbs.SEARCH)
        run(checker, [word] * 100)
        assert checker.state == prbs.SEARCH, hex(word)


def test_status_reads_in_a_run():
    sc = Scenario("full", 1)
    sc.timing.off()
    sc.daq.always_high()
    sc.wait_lut_init()
    sc.wait(20)
    caps = sc.read(REG_CAPS)
    sc.sync()
    sc.write(prbs.REG_LINK_TEST0, 1 << 3)
    start = sc.sync() + 10
    sc.link_words(3, prbs.stream(start, 40, flips={20: [5, 9]}))
    sc.at(start + 60)
    reads = [sc.read(prbs.status_addr(3, word)) for word in range(4)]
    sc.sync()
    sc.end(5)
    sc.finish()
    assert caps.data >> 7 & 1
    state, errors, words_lo, words_hi = [op.data for op in reads]
    assert state == prbs.LOCKED and errors == 2 and words_hi == 0
    # words 0 to 8 lock the checker, the other 31 are counted
    assert words_lo == 31, words_lo


if __name__ == "__main__":
    failed = 0
    tests = [(name, f) for name, f in sorted(globals().items()) if name.startswith("test_")]
    for name, function in tests:
        try:
            function()
            print(f"PASS {name}")
        except AssertionError as error:
            failed += 1
            print(f"FAIL {name}: {error}")
    print(f"{len(tests) - failed} passed, {failed} failed")
    sys.exit(1 if failed else 0)
