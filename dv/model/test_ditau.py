import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import numpy as np  # noqa: E402

from dtau_model import (FULL, REDUCED, REG_EXCH_MASK, REG_REGION_ID, WIN_CAL_SHADOW,  # noqa: E402
                        ModelError, Scenario, exchange)
from dtau_model.block import AXI_READY  # noqa: E402
from dtau_model.frames import crc32_words  # noqa: E402
from dtau_model.ditau import (NO_PAIR, RESET_RULE, DitauResult, PairRule, pair_result,  # noqa: E402
                              tau_word)

ALL_LANES = [True] * 4
NO_LANES = [False] * 4


def own(cfg, *words):
    return list(words) + [0] * (cfg.num_out - len(words))


def lanes(cfg, below0=(), below1=(), above0=(), above1=()):
    pairs = cfg.num_out // 2
    return [list(words) + [0] * (pairs - len(words)) for words in (below0, below1, above0, above1)]


def result(rule, own_words, lane_words=None, used=ALL_LANES, cfg=FULL):
    lane_words = lanes(cfg) if lane_words is None else lane_words
    return pair_result(cfg, rule, own(cfg, *own_words), lane_words, used)


def tag(word, source):
    return word & ~3 | source


# REGISTERS

def test_rule_from_registers():
    assert RESET_RULE == PairRule(0, 0, 0, 0, 1023)
    rule = PairRule.from_registers(0xFFF35, 0xB, 0x0123_0045)
    assert rule == PairRule(0xF35, 3, 2, 0x45, 0x123)
    assert rule.registers() == (0xF35, 0xB, 0x0123_0045)


def test_summary_layout():
    assert DitauResult(1, 2, 354, 954).summary == 354 | 954 << 16


# OWN PAIRS

def test_no_taus():
    assert result(RESET_RULE, []) == NO_PAIR
    assert result(RESET_RULE, [tau_word(100, 3, 1)]) == NO_PAIR


def test_single_own_pair():
    a = tau_word(100, 5, 1)
    b = tau_word(50, 10, 1)
    assert result(RESET_RULE, [a, b]) == DitauResult(tag(a, 1), tag(b, 1), 1, 25)


def test_invalid_word_never_pairs():
    a = tau_word(100, 5, 1)
    b = tau_word(50, 10, 1, valid=False)
    assert result(RESET_RULE, [a, b]) == NO_PAIR


def test_merge_reach():
    a = tau_word(100, 5, 1)
    # deta 1 and dphi 2 is inside the reach
    assert result(RESET_RULE, [a, tau_word(50, 6, 3)]) == NO_PAIR
    assert result(RESET_RULE, [a, tau_word(50, 4, 0)]) == NO_PAIR
    assert result(RESET_RULE, [a, tau_word(50, 7, 1)]).dr2 == 4
    assert result(RESET_RULE, [a, tau_word(50, 5, 4)]).dr2 == 9
    assert result(RESET_RULE, [a, tau_word(50, 6, 4)]).dr2 == 10


def test_threshold_is_strict_on_both_legs():
    a = tau_word(100, 5, 1)
    rule = PairRule(thr=50)
    assert result(rule, [a, tau_word(50, 10, 1)]) == NO_PAIR
    assert result(rule, [a, tau_word(51, 10, 1)]).count == 1
    rule = PairRule(thr=100)
    assert result(rule, [a, tau_word(60, 10, 1)]) == NO_PAIR


def test_working_points():
    loose = dict(loose=True)
    tight = dict(tight=True)
    both = dict(loose=True, tight=True)
    a_far = dict(et=100, eta=5, phi=1)
    b_far = dict(et=50, eta=12, phi=1)
    cases = [
        (0, 0, {}, {}, 1),
        (1, 0, {}, {}, 0),
        (1, 0, loose, {}, 1),
        (2, 0, loose, {}, 0),
        (2, 0, tight, {}, 1),
        (3, 0, tight, {}, 0),
        (3, 0, both, {}, 1),
        (0, 1, {}, tight, 0),
        (0, 1, {}, loose, 1),
        (0, 3, both, loose, 0),
        (0, 3, {}, both, 1),
        (2, 1, tight, loose, 1),
        (2, 1, loose, tight, 0),
    ]
    for wp_lead, wp_sub, lead_bits, sub_bits, count in cases:
        rule = PairRule(wp_lead=wp_lead, wp_sub=wp_sub)
        words = [tau_word(**a_far, **lead_bits), tau_word(**b_far, **sub_bits)]
        assert result(rule, words).count == count, (wp_lead, wp_sub, lead_bits, sub_bits)


def test_dr2_window_is_inclusive():
    a = tau_word(100, 5, 1)
    b = tau_word(50, 8, 5)            # deta 3, dphi 4, DR2 25
    assert result(PairRule(dr2_min=25, dr2_max=25), [a, b]).dr2 == 25
    assert result(PairRule(dr2_min=26), [a, b]) == NO_PAIR
    assert result(PairRule(dr2_max=24), [a, b]) == NO_PAIR
    assert result(PairRule(dr2_min=30, dr2_max=20), [a, b]) == NO_PAIR


def test_own_order_follows_key_not_rank():
    high = tau_word(100, 5, 1)
    low = tau_word(50, 10, 1)
    # ranks swapped: the pair still leads with the higher key
    assert result(RESET_RULE, [low, high]) == DitauResult(tag(high, 1), tag(low, 1), 1, 25)
    # equal ET: lower phi, then lower eta leads
    first = tau_word(70, 9, 2)
    second = tau_word(70, 3, 6)
    assert result(RESET_RULE, [second, first]).lead == tag(first, 1)
    first = tau_word(70, 3, 2)
    second = tau_word(70, 9, 2)
    assert result(RESET_RULE, [second, first]).lead == tag(first, 1)


def test_equal_own_words_never_pair():
    a = tau_word(100, 5, 1)
    assert result(RESET_RULE, [a, a]) == NO_PAIR


# NEIGHBOUR PAIRS

def test_below_relative_phi():
    a = tau_word(100, 10, 0)
    # below phi 7 sits at relative phi -1, next to own phi 0
    assert result(RESET_RULE, [a], lanes(FULL, below0=[tau_word(50, 10, 7)])) == NO_PAIR
    below = tau_word(50, 10, 5)
    got = result(RESET_RULE, [a], lanes(FULL, below1=[0, below]))
    assert got == DitauResult(tag(a, 1), tag(below, 2), 1, 9)


def test_above_relative_phi():
    a = tau_word(100, 10, 7)
    # above phi 0 sits at relative phi 8, next to own phi 7
    assert result(RESET_RULE, [a], lanes(FULL, above0=[tau_word(50, 11, 0)])) == NO_PAIR
    above = tau_word(50, 12, 0)
    got = result(RESET_RULE, [a], lanes(FULL, above1=[above]))
    assert got == DitauResult(tag(a, 1), tag(above, 3), 1, 5)


def test_reduced_relative_phi():
    a = tau_word(10, 3, 0)
    below = tau_word(5, 3, 1)             # relative phi -3
    above = tau_word(6, 3, 3)             # relative phi 7
    got = result(RESET_RULE, [a], lanes(REDUCED, below0=[below], above1=[0, above]), cfg=REDUCED)
    assert got == DitauResult(tag(a, 1), tag(above, 3), 2, 49)


def test_two_merged_legs_across_a_boundary():
    a = tau_word(100, 10, 7, merged=True)
    close = tau_word(50, 10, 2, merged=True)      # relative phi 10, dphi 3
    far = tau_word(50, 10, 4, merged=True)        # relative phi 12, dphi 5
    assert result(RESET_RULE, [a], lanes(FULL, above0=[close])) == NO_PAIR
    assert result(RESET_RULE, [a], lanes(FULL, above0=[far])).dr2 == 25
    plain = tau_word(50, 10, 2)
    assert result(RESET_RULE, [a], lanes(FULL, above0=[plain])).dr2 == 9
    eta_close = tau_word(50, 12, 0, merged=True)  # deta 2, dphi 1
    eta_far = tau_word(50, 13, 0, merged=True)    # deta 3, dphi 1
    assert result(RESET_RULE, [a], lanes(FULL, above0=[eta_close])) == NO_PAIR
    assert result(RESET_RULE, [a], lanes(FULL, above0=[eta_far])).dr2 == 10
    # the wider reach is for legs of two regions only
    own_b = tau_word(50, 10, 4, merged=True)      # dphi 3
    assert result(RESET_RULE, [a, own_b]).dr2 == 9


def test_neighbour_with_greater_key_is_theirs():
    a = tau_word(100, 10, 0)
    below = tau_word(120, 10, 3)
    assert result(RESET_RULE, [a], lanes(FULL, below0=[below])) == NO_PAIR
    # equal ET: below has the lower relative phi, so it leads and the pair is not ours
    below = tau_word(100, 10, 3)
    assert result(RESET_RULE, [a], lanes(FULL, below0=[below])) == NO_PAIR
    above = tau_word(100, 10, 3)
    got = result(RESET_RULE, [a], lanes(FULL, above0=[above]))
    assert got == DitauResult(tag(a, 1), tag(above, 3), 1, 121)


def test_two_neighbour_taus_never_pair():
    below = tau_word(100, 2, 3)
    above = tau_word(90, 20, 3)
    assert result(RESET_RULE, [], lanes(FULL, below0=[below], above0=[above])) == NO_PAIR


def test_unused_lane_is_ignored():
    a = tau_word(100, 10, 7)
    above = tau_word(50, 12, 4)
    words = lanes(FULL, above0=[above])
    assert result(RESET_RULE, [a], words, used=[True, True, False, True]) == NO_PAIR
    assert result(RESET_RULE, [a], words, used=[False, False, True, False]).count == 1
    assert result(RESET_RULE, [a], words, used=NO_LANES) == NO_PAIR


def test_dr2_beyond_ten_bits_never_qualifies():
    # eta field 31 lies outside the core, DR2 31^2 + 15^2 = 1186
    a = tau_word(100, 31, 0)
    above = tau_word(50, 0, 7)
    assert result(RESET_RULE, [a], lanes(FULL, above0=[above])) == NO_PAIR
    a = tau_word(100, 27, 0)
    assert result(RESET_RULE, [a], lanes(FULL, above0=[above])).dr2 == 954
    # 1186 - 1024 = 162 must not pass a window around it
    a = tau_word(100, 31, 0)
    assert result(PairRule(dr2_min=160, dr2_max=170), [a], lanes(FULL, above0=[above])) == NO_PAIR


# BEST PAIR AND COUNT

def test_best_pair_has_greatest_sub_key():
    first = tau_word(100, 2, 1)
    second = tau_word(80, 10, 1)
    third = tau_word(60, 20, 1)
    got = result(RESET_RULE, [first, second, third])
    assert got == DitauResult(tag(first, 1), tag(second, 1), 3, 64)

    # an above tau between the first two takes the sub-leading place
    above = tau_word(90, 14, 5)               # relative phi 13
    got = result(RESET_RULE, [first, second, third], lanes(FULL, above1=[0, 0, above]))
    assert got == DitauResult(tag(first, 1), tag(above, 3), 4, 144 + 144)


def test_best_pair_then_greatest_lead_key():
    first = tau_word(100, 2, 1)
    second = tau_word(80, 3, 1)
    third = tau_word(60, 12, 1)
    # first-second is inside the merge reach, so third pairs with both
    got = result(RESET_RULE, [first, second, third])
    assert got == DitauResult(tag(first, 1), tag(third, 1), 2, 100)
    # first fails the leading working point, so second leads
    second = tau_word(80, 3, 1, loose=True)
    third = tau_word(60, 12, 1, loose=True)
    got = result(PairRule(wp_lead=1), [first, second, third])
    assert got == DitauResult(tag(second, 1), tag(third, 1), 1, 81)


def test_equal_neighbour_words_tie_to_lower_lane():
    a = tau_word(100, 2, 1)
    below = tau_word(50, 12, 1)
    words = lanes(FULL, below0=[0, 0, below], below1=[below])
    got = result(RESET_RULE, [a], words)
    assert got == DitauResult(tag(a, 1), tag(below, 2), 2, 100 + 64)


def test_count_reaches_its_maximum():
    for cfg, total in ((FULL, 354), (REDUCED, 38)):
        pairs = cfg.num_out // 2
        own_words = [tau_word(1000 - rank, 2 * rank, 0) for rank in range(cfg.num_out)]
        below = [tau_word(100 + index, index, 0) for index in range(pairs)]
        above = [tau_word(200 + index, index, cfg.core_rows - 1) for index in range(pairs)]
        got = pair_result(cfg, RESET_RULE, own_words, [below, below, above, above], ALL_LANES)
        assert got.count == total, cfg.name
        assert got.lead == tag(own_words[0], 1) and got.sub == tag(own_words[1], 1)


def test_source_bits_replace_low_bits():
    a = tau_word(100, 5, 1, flags=0x3)
    b = tau_word(50, 10, 1, flags=0x2)
    got = result(RESET_RULE, [a, b])
    assert (got.lead & 3, got.sub & 3) == (1, 1)
    above = tau_word(50, 10, 6, flags=0x1)
    got = result(RESET_RULE, [tau_word(100, 10, 6)], lanes(FULL, above0=[above]))
    assert got.sub == above & ~3 | 3


# EXCHANGE FRAMES

RELEASE = 100


def pins(starts, lane=0, header=None, bad_crc=False, gap=None, extra_sof=()):
    """Pins of one lane with a frame of crossing BX 5, bank 0, region 7 at each start."""
    size = 200
    data = np.zeros((size, 4), dtype=np.uint32)
    valid = np.zeros((size, 4), dtype=bool)
    sof = np.zeros((size, 4), dtype=bool)
    for start in starts:
        words = [5 | 7 << 25 if header is None else header, 0, tau_word(10, 3, 1)] + [0] * 6
        words.append(crc32_words(words) ^ int(bad_crc))
        for index, word in enumerate(words):
            data[start + index, lane] = word
            valid[start + index, lane] = index != gap
            sof[start + index, lane] = index == 0 or index in extra_sof
    return data, valid, sof


def judged(arrays, lane=0, exch_id=7):
    return exchange.classify(*arrays, lane, RELEASE, 5, 0, exch_id)


def test_window_takes_the_last_sof():
    for offset in (46, 47, 48):
        cls, words, start = judged(pins([RELEASE + offset]))
        assert (cls, start) == (exchange.GOOD, RELEASE + offset)
    for offset in (45, 49):
        assert judged(pins([RELEASE + offset]))[0] == exchange.WINDOW
    # a second sof at R + 48 starts the frame there, and the first frame is cut
    data, valid, sof = pins([RELEASE + 46])
    sof[RELEASE + 48, 0] = valid[RELEASE + 48, 0] = True
    assert judged((data, valid, sof))[2] == RELEASE + 48


def test_classes_in_priority_order():
    start = [RELEASE + 47]
    assert judged(pins(start, gap=9))[0] == exchange.FRAMING
    assert judged(pins(start, extra_sof=(5,)))[0] == exchange.FRAMING
    assert judged(pins(start, bad_crc=True))[0] == exchange.CRC
    assert judged(pins(start, gap=9, bad_crc=True))[0] == exchange.FRAMING
    assert judged(pins(start), exch_id=6)[0] == exchange.ID
    assert judged(pins(start, header=5 | 7 << 25 | 1 << 13))[0] == exchange.ID
    assert judged(pins(start, header=5 | 7 << 25 | 1 << 22))[0] == exchange.ID
    assert judged(pins(start, header=6 | 7 << 25))[0] == exchange.BX
    assert judged(pins(start, header=5 | 1 << 12 | 7 << 25))[0] == exchange.BX
    assert judged(pins(start, header=6 | 7 << 25 | 1 << 31))[0] == exchange.BX
    assert judged(pins(start, header=5 | 7 << 25 | 1 << 31 | 1 << 19))[0] == exchange.PLAYBACK
    assert judged(pins(start, header=5 | 7 << 25 | 1 << 19))[0] == exchange.BANK
    # lane 1 expects link index 1, lanes 2 and 3 the ID in EXCH_ID [13:8]
    header = 5 | 7 << 25 | 1 << 13
    assert judged(pins(start, lane=1, header=header), lane=1)[0] == exchange.GOOD
    assert judged(pins(start, lane=2), lane=2, exch_id=7 << 8)[0] == exchange.GOOD
    assert judged(pins(start, lane=2), lane=2, exch_id=7)[0] == exchange.ID


def run_lane(classes, first_bx=0, masked=False, playback=False):
    lane = exchange.ExchLane(0)
    seen = []
    for step, cls in enumerate(classes):
        seen.append(exchange.lane_step(lane, cls, (first_bx + step) % 16, masked, playback))
    return lane, seen


def test_lane_aligns_at_bx0_and_is_up_for_bx9():
    good = exchange.GOOD
    lane, seen = run_lane([good] * 11, first_bx=15)
    assert [s[0] for s in seen] == [0] + [1] * 9 + [2]
    assert [s[1] for s in seen] == [False] * 10 + [True]
    assert lane.state == exchange.UP
    # a window frame at BX 0 leaves the lane DOWN, and nothing is counted
    lane, seen = run_lane([exchange.WINDOW] + [good] * 10)
    assert lane.state == exchange.DOWN and lane.status_word() == 0
    assert not any(s[2] for s in seen)


def test_lane_drops_and_counts():
    good, crc, bx = exchange.GOOD, exchange.CRC, exchange.BX
    up = [good] * 9
    lane, seen = run_lane(up + [crc, crc, crc, good, crc, crc, crc, crc, good])
    assert [s[0] for s in seen[9:]] == [2] * 8 + [0]
    assert seen[16][3] and lane.state == exchange.DOWN
    assert lane.counts[crc] == 7 and lane.status_word() == 7 << 8
    lane, seen = run_lane(up + [bx, good])
    assert seen[9][3] and lane.counts[bx] == 1 and lane.count_word() == 1 << 8
    # an ALIGNING lane falls back at its first bad frame
    lane, seen = run_lane([good] * 3 + [exchange.ID])
    assert lane.state == exchange.DOWN and lane.count_word() == 1


def test_unusable_frames_change_no_state():
    good = exchange.GOOD
    playback, bank = exchange.PLAYBACK, exchange.BANK
    # the ninth good frame comes two frames late
    lane, seen = run_lane([good] * 4 + [playback, bank] + [good] * 6)
    assert [s[0] for s in seen] == [1] * 11 + [2]
    lane, seen = run_lane([good] * 9 + [exchange.FRAMING] * 3 + [bank] + [exchange.FRAMING])
    assert lane.state == exchange.DOWN
    assert lane.count_word() == 1 << 24 and lane.status_word() >> 16 == 4


def test_mask_and_playback_only_stop_use():
    good = exchange.GOOD
    for masked, playback in ((True, False), (False, True)):
        lane, seen = run_lane([good] * 10, masked=masked, playback=playback)
        assert lane.state == exchange.UP and not any(s[1] for s in seen)


def tag_scenario():
    sc = Scenario("full", 1)
    sc.wait_lut_init()
    sc.configure(orbit_len=16)
    sc.lock()
    return sc


def test_tag_takes_writes_up_to_two_cycles_before_the_release():
    # handshake at R(n) + offset, and the first crossing expected to carry the value
    steps = [(4, -3, 4), (6, -2, 6), (8, -1, 9), (11, 0, 12), (14, 1, 15)]
    expected = [sum(1 for _, _, first in steps if first <= number) for number in range(17)]
    for addr, field in ((REG_REGION_ID, "region_id"), (REG_EXCH_MASK, "exch_mask")):
        sc = tag_scenario()
        for value, (number, offset, _) in enumerate(steps, start=1):
            handshake = sc.release(number) + offset
            sc.sync()
            sc.at(handshake - AXI_READY)
            sc.write(addr, value, taken_at=handshake)
        sc.end_after(17)
        model = sc.finish()
        seen = [getattr(model.crossing(number), field) for number in range(17)]
        assert seen == expected, (field, seen)


def test_tag_refuses_a_write_taken_on_either_side():
    sc = tag_scenario()
    sc.sync()
    # the window write ends anywhere in 2 to 80 cycles, so the next handshake is open
    sc.at(sc.release(6) - 30)
    sc.write(WIN_CAL_SHADOW, 1)
    sc.write(REG_EXCH_MASK, 1)
    sc.end_after(12)
    try:
        sc.finish()
    except ModelError as error:
        assert "on either side of the tag" in str(error), error
    else:
        raise AssertionError("a write open across the tag sample was taken")


if __name__ == "__main__":
    from dtau_model import selftest  # noqa: E402

    sys.exit(selftest.run(globals()))
