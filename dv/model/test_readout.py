import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

from dtau_model import FULL, MIN, REDUCED, Scenario, secded  # noqa: E402
from dtau_model import readout as ro  # noqa: E402
from dtau_model.config import *  # noqa: E402,F401,F403

ORBIT = 16


def bitwise_crc(words):
    """IEEE 802.3 CRC-32, one bit at a time, as a second reference beside zlib."""
    crc = 0xFFFFFFFF
    for word in words:
        for bit in range(32):
            feedback = (crc ^ word >> bit) & 1
            crc = crc >> 1 ^ (0xEDB88320 if feedback else 0)
    return crc ^ 0xFFFFFFFF


def numbered_frames():
    """Eight frames whose words name their link and word: 0xL0W."""
    return [[0x1000 * (link + 1) + word for word in range(FRAME_WORDS)] for link in range(8)]


def locked_scenario(build="full", ctrl=None, seed=1):
    """Scenario locked on a 16-crossing orbit, with no random strobes and the DAQ ready."""
    sc = Scenario(build, seed)
    sc.timing.off()
    sc.daq.always_high()
    sc.wait_lut_init()
    if ctrl is None:
        ctrl = ro.Ctrl(True, 12, ro.busy_on_max(sc.cfg), sc.cfg.payload_slots // 4)
    sc.configure(orbit_len=ORBIT, readout_ctrl=ctrl.word)
    sc.lock()
    return sc


# CONTROL REGISTER

def test_ctrl_reset_and_layout():
    assert ro.ctrl_reset(FULL).word == 0 | 20 << 4 | 8 << 16 | 4 << 24 == 0x04080140
    assert ro.ctrl_reset(REDUCED).word == 20 << 4 | 2 << 16 | 1 << 24 == 0x01020140
    word = 0xFFFFFFFF
    ctrl = ro.Ctrl.from_word(word)
    assert (ctrl.enable, ctrl.l1a_lat, ctrl.busy_on, ctrl.busy_off) == (True, 1023, 63, 63)
    assert ro.Ctrl(True, 523, 8, 4).word == 0x040820B1


def test_ctrl_bounds():
    def refused(cfg, lat, on, off):
        return ro.ctrl_refused(cfg, ro.Ctrl(True, lat, on, off).word)

    # L1A_LAT from 6 to D + 107, BUSY_ON from 1 to Fp - K, BUSY_OFF from 1 to BUSY_ON
    for cfg, top_lat, top_on in ((FULL, 619, 8), (MIN, 619, 8), (REDUCED, 123, 2)):
        assert not refused(cfg, 6, 1, 1) and not refused(cfg, top_lat, top_on, top_on)
        assert refused(cfg, 5, 1, 1) and refused(cfg, top_lat + 1, 1, 1)
        assert refused(cfg, 6, 0, 1) and refused(cfg, 6, top_on + 1, 1)
        assert refused(cfg, 6, 1, 0) and refused(cfg, 6, top_on, top_on + 1)
        assert not refused(cfg, 6, top_on, 1)


# RECORDED WINDOW

def test_window_at_reset_latency():
    # RELEASE_LAT 64: q = 6, A from 12 to 523 (12 to 27 in the reduced build)
    assert ro.lat_window(FULL, 64) == (12, 523)
    assert ro.lat_window(REDUCED, 64) == (12, 27)
    assert ro.recorded(FULL, 0, 12, 64) and ro.recorded(FULL, 0, 523, 64)
    assert not ro.recorded(FULL, 0, 11, 64) and not ro.recorded(FULL, 0, 524, 64)
    assert not ro.recorded(FULL, -1, 12, 64)


def test_window_ends_of_release_latency():
    # RELEASE_LAT 0 is used as 1, so q = 0; L = 8 still has q = 0, L = 9 has q = 1
    assert ro.lat_window(FULL, 0) == (6, 517)
    assert ro.lat_window(FULL, 8) == (6, 517)
    assert ro.lat_window(FULL, 9) == (7, 518)
    # the register's top, D + 107, is reached with q = 102 (L = 1019 to 1023)
    assert ro.lat_window(FULL, 1019) == (108, 619)
    assert ro.lat_window(FULL, 1023) == (108, 619)
    assert ro.lat_window(FULL, 1018) == (107, 618)


def test_window_against_buffer_schedule():
    """Recorded means every read of the L1A comes after the crossing's own write of that
    row and before the write of the crossing D later. Checked cycle by cycle."""
    for cfg in (FULL, REDUCED):
        depth = cfg.readout_depth
        for latency in (1, 8, 9, 10, 17, 64, 65, 300, 1019, 1023):
            t0, m = 1000, depth + 200
            c = t0 + 10 * m
            lag = ro.read_lag(latency)
            reads = ro.read_cycles(t0 + latency + 10 * (m - lag))
            assert c + 2 <= reads[0] <= c + 11 and reads[-1] <= c + 20, (latency, reads, c)
            # rows read in phases that differ from every row write
            for a in range(0, depth + 130):
                n = m - a

                def written(number, row):
                    return ro.write_cycle(t0 + latency + 10 * number, row)

                ok = all(written(n, row) < reads[row] < written(n + depth, row)
                         for row in range(READOUT_ROWS))
                assert ok == ro.recorded(cfg, n, a, latency), (cfg.name, latency, a)


def test_addresses():
    assert ro.buffer_address(FULL, 0, 5) == 5
    assert ro.buffer_address(FULL, 4, 512 + 7) == 4 * 512 + 7
    assert ro.buffer_address(REDUCED, 2, 17) == 2 * 16 + 1
    assert ro.derand_address(FULL, 3, 15) == 3 * 16 + 15
    assert ro.row_bits(7, [0, 71]) == [504, 575]


# FRAGMENT LAYOUT

def test_header_fields():
    assert ro.header_word(0x123, 5, no_data=True, gap=True, not_sync=True) == 0xA505D123
    assert ro.header_word(0xFFF, 0x3F, truncated=True) == 0xA53F2FFF
    assert ro.header_word(0, 0) == 0xA5000000


def test_fragment_with_data():
    frames = numbered_frames()
    pairs = [[ro.pair_data(frames[link], row) for link in range(8)] for row in range(5)]
    words = ro.fragment_words(0xA5000007, 0x123456, 9, pairs)
    assert len(words) == 77
    assert words[:3] == [0xA5000007, 0x123456, 9]
    assert words[3:7] == [0x1000, 0x1001, 0x2000, 0x2001]
    assert words[17:19] == [0x8000, 0x8001]
    assert words[19:21] == [0x1002, 0x1003]
    assert words[66] == 0x8007
    assert words[67] == 0x1008 and words[74] == 0x8008
    assert words[75] == 77
    assert words[76] == bitwise_crc(words[:76])
    for index in range(3, 75):
        row, link, half = ro.word_pair(index)
        assert ro.pair_word_index(row, link, half) == index
        word = 2 * row + half if row < 4 else 8
        assert words[index] == 0x1000 * (link + 1) + word, index


def test_fragment_without_data():
    words = ro.fragment_words(ro.header_word(0, 0, no_data=True, not_sync=True), 0, 0)
    assert words[:4] == [0xA5009000, 0, 0, 5]
    assert words[4] == bitwise_crc(words[:4])
    words = ro.fragment_words(0xA5000000, 0xFFFFFF, 0x12345678, None, True, True)
    assert words[1:4] == [0xFFFFFF, 0x12345678, 5 | 3 << 16]


def test_pair_code():
    assert secded.code_bits(64) == 72
    data = 0x0123456789ABCDEF
    code = secded.encode(data, 64)
    assert code >> 72 == 0
    assert ro.decode_pair(code) == (data, secded.OK)
    for bit in range(72):
        assert ro.decode_pair(code ^ 1 << bit) == (data, secded.CORRECTED), bit
    for first, second in ((0, 1), (3, 70), (64, 71), (5, 6)):
        sent, status = ro.decode_pair(code ^ 1 << first ^ 1 << second)
        assert status == secded.UNCORRECTABLE
        assert sent == secded.extract(code ^ 1 << first ^ 1 << second, 64)
    # word 8 of a link is paired with zero
    assert ro.pair_data([0] * 8 + [0xDEADBEEF, 0], 4) == 0xDEADBEEF


# STROBES AND DECISIONS

def test_latency_and_event_numbers():
    sc = locked_scenario()
    first = sc.local_cycle(20)
    for m in (20, 21, 22):
        sc.l1a(sc.local_cycle(m))
    sc.ecr(sc.local_cycle(22))
    sc.l1a(sc.local_cycle(30))
    sc.run_to(50)
    sc.end()
    model = sc.finish()
    readout = model.readout
    records = readout.l1as
    assert [r.event for r in records] == [0, 1, 0, 1]
    assert [r.not_sync for r in records] == [True, True, False, False]
    assert [r.number for r in records] == [8, 9, 10, 18]
    fragment = records[0].fragment
    assert fragment.start == first + READOUT_LATENCY
    # the second waits for the 77 words of the first, with no idle cycle between
    assert records[1].fragment.start == fragment.start + 77
    assert records[2].fragment.start == records[1].fragment.start + 77
    assert fragment.words[0] == ro.header_word(8, 0, not_sync=True)
    assert records[2].fragment.words[0] == ro.header_word(10, 0)
    assert readout.counts["l1a"] == 4 and readout.counts["sent"] == 4
    for record in records:
        xing = model.crossing(record.number)
        words = readout.sent_words(record.fragment)
        assert words[3] == xing.frames[0][0] and words[74] == xing.frames[7][8]
        assert words[76] == bitwise_crc(words[:76])


def test_busy_hysteresis():
    # BUSY_ON 3, BUSY_OFF 2, the DAQ held low until every fragment is queued
    sc = locked_scenario(ctrl=ro.Ctrl(True, 12, 3, 2))
    cycles = [sc.local_cycle(m) for m in (20, 21, 22)]
    for cycle in cycles:
        sc.l1a(cycle)
    ready = cycles[-1] + 100
    sc.daq.hold_low(0, ready - 1)
    sc.run_to(80)
    sc.end()
    model = sc.finish()
    readout = model.readout
    rise = cycles[2] + 3
    # first fragment ends at ready + 76, P falls to 2 (not below BUSY_OFF), second at + 153
    fall = ready + 153 + 2
    assert readout.busy_at(rise - 1) == 0 and readout.busy_at(rise) == 1
    assert readout.busy_at(ready + 78) == 1
    assert readout.busy_at(fall - 1) == 1 and readout.busy_at(fall) == 0
    assert [f.end for f in readout.fragments] == [ready + 76, ready + 153, ready + 230]


def test_busy_from_descriptors():
    # no-data L1As (A too small for the release latency) fill Q to Fd - K = 24
    sc = locked_scenario(ctrl=ro.Ctrl(True, 6, 8, 4))
    cycles = [sc.local_cycle(20 + m) for m in range(24)]
    for cycle in cycles:
        sc.l1a(cycle)
    sc.daq.hold_low(0, cycles[-1] + 50)
    sc.run_to(60)
    sc.end()
    readout = sc.finish().readout
    assert all(not f.data for f in readout.fragments) and readout.payload == 0
    assert readout.busy_at(cycles[-1] + 2) == 0 and readout.busy_at(cycles[-1] + 3) == 1


def test_busy_with_enable_clear():
    # BUSY_ON 1: ENABLE cleared and set again while the fragment waits leaves busy_o high
    sc = locked_scenario(ctrl=ro.Ctrl(True, 12, 1, 1))
    c = sc.local_cycle(20)
    sc.l1a(c)
    ready = c + 200
    sc.daq.hold_low(0, ready - 1)
    sc.at(c + 20)
    sc.write(REG_READOUT_CTRL, ro.Ctrl(False, 12, 1, 1).word)
    sc.at(c + 100)
    sc.write(REG_READOUT_CTRL, ro.Ctrl(True, 12, 1, 1).word)
    sc.run_to(60)
    sc.end()
    readout = sc.finish().readout
    end = ready + FRAGMENT_WORDS - 1
    assert readout.fragments[0].end == end
    assert readout.busy_at(c + 2) == 0
    assert all(readout.busy_at(cycle) == 1 for cycle in range(c + 3, end + 2))
    assert readout.busy_at(end + 2) == 0


def test_gap_and_skipped():
    # ENABLE cleared for two L1As, then set: the next fragment carries the gap flag,
    # an ECR between them leaves it pending, and the one after has none
    sc = locked_scenario()
    sc.l1a(sc.local_cycle(20))
    sc.at(sc.local_cycle(21))
    off = ro.Ctrl(False, 12, 8, 4)
    sc.write(REG_READOUT_CTRL, off.word)
    for m in (24, 25):
        sc.l1a(sc.local_cycle(m))
    sc.ecr(sc.local_cycle(26))
    sc.at(sc.local_cycle(27))
    sc.write(REG_READOUT_CTRL, ro.Ctrl(True, 12, 8, 4).word)
    for m in (30, 31):
        sc.l1a(sc.local_cycle(m))
    sc.run_to(60)
    sc.read(REG_READOUT_SKIP_COUNT, expect=2 << 16)
    sc.read(REG_READOUT_L1A_COUNT, expect=5 | 3 << 16)
    sc.end()
    readout = sc.finish().readout
    fates = [r.fate for r in readout.l1as]
    assert fates == ["queued", "skipped", "skipped", "queued", "queued"]
    assert [r.event for r in readout.l1as] == [0, 1, 2, 0, 1]
    gaps = [f.gap for f in readout.fragments]
    assert gaps == [False, True, False]
    assert readout.fragments[1].words[0] >> 14 & 1 and not readout.fragments[1].words[0] >> 15 & 1


def test_ecr_and_l1a_same_cycle():
    sc = locked_scenario()
    sc.l1a(sc.local_cycle(20))
    sc.ecr(sc.local_cycle(21))
    sc.l1a(sc.local_cycle(21))
    sc.run_to(50)
    sc.end()
    readout = sc.finish().readout
    first, second = readout.l1as
    assert (first.event, first.not_sync) == (0, True)
    assert (second.event, second.not_sync) == (0, False)


def test_strobe_out_of_phase():
    sc = locked_scenario()
    sc.l1a(sc.local_cycle(20) + 3)
    sc.ecr(sc.local_cycle(21) + 9)
    sc.run_to(40)
    sc.read(REG_ERR_STICKY, expect=1 << ERR_STROBE)
    sc.read(REG_READOUT_EVENT, expect=0)
    sc.end()
    readout = sc.finish().readout
    assert readout.l1as == [] and len(readout.strobe_errors) == 2 and readout.not_sync


def test_lost_and_truncated():
    # payload full at Fp, then the descriptors at Fd, with the rule broken
    sc = locked_scenario(ctrl=ro.Ctrl(True, 12, 8, 4))
    cycles = [sc.local_cycle(20 + m) for m in range(34)]
    for cycle in cycles:
        sc.l1a(cycle)
    sc.daq.hold_low(0, cycles[-1] + 20)
    sc.run_to(120)
    sc.end()
    readout = sc.finish().readout
    fates = [r.fate for r in readout.l1as]
    # Fp = 16 with data, then 16 truncated up to Fd = 32, then two lost
    assert fates == ["queued"] * 32 + ["lost"] * 2
    kinds = [(f.data, f.truncated) for f in readout.fragments]
    assert kinds == [(True, False)] * 16 + [(False, True)] * 16
    assert readout.counts["lost"] == 2 and readout.counts["truncated"] == 16
    assert [f.slot for f in readout.fragments[:16]] == list(range(16))


def test_event_register_edge():
    # READOUT_EVENT moves on the edge that ends c + 1: a read taken in c + 1 sees the old
    # number and one taken in c + 2 the new one
    sc = locked_scenario()
    first, second = sc.local_cycle(20), sc.local_cycle(30)
    sc.l1a(first)
    sc.l1a(second)
    sc.at(first)
    early = sc.read(REG_READOUT_EVENT)
    sc.at(second + 1)
    late = sc.read(REG_READOUT_EVENT)
    sc.at(sc.local_cycle(40))
    sc.end()
    sc.finish()
    assert early.handshake == (first + 1, first + 1) and early.seen == 0
    assert late.handshake == (second + 2, second + 2) and late.seen == 2


def test_sent_count_edge():
    # the fragments sent move on the edge that ends the cycle after the last handshake
    sc = locked_scenario()
    c = sc.local_cycle(20)
    sc.l1a(c)
    end = c + READOUT_LATENCY + FRAGMENT_WORDS - 1
    sc.at(end)
    early = sc.read(REG_READOUT_L1A_COUNT)
    sc.at(end + 20)
    late = sc.read(REG_READOUT_L1A_COUNT)
    sc.end()
    readout = sc.finish().readout
    assert readout.fragments[0].end == end
    assert early.handshake == (end + 1, end + 1) and early.seen == 1
    assert late.seen == 1 | 1 << 16


def test_marks_clear_edge():
    # two fragments back to back keep P and Q at 2 until the first ends, and a clear
    # takes them after the edge that ends the cycle after its handshake
    def marks(taken):
        sc = locked_scenario()
        c = sc.local_cycle(20)
        sc.l1a(c)
        sc.l1a(c + CYCLES_PER_BX)
        end = c + READOUT_LATENCY + FRAGMENT_WORDS - 1
        sc.at(end + taken - 1)
        sc.write(REG_READOUT_STATUS, 0, taken_at=end + taken)
        sc.at(end + 20)
        status = sc.read(REG_READOUT_STATUS)
        sc.end()
        sc.finish()
        assert status.seen & 0x3F3F == 1 | 1 << 8
        return status.seen >> 16 & 0x3F, status.seen >> 24 & 0x3F

    assert marks(-2) == (2, 2)
    assert marks(-1) == (1, 1)
    assert marks(0) == (1, 1)


# BACKDOOR UPSETS

def upset_run(ram, row, link, bits, when, ready_at=None):
    """One L1A at local crossing 40 accepting crossing 10 (L1A_LAT 30), and one upset."""
    sc = locked_scenario(ctrl=ro.Ctrl(True, 30, 8, 4))
    c = sc.local_cycle(40)
    sc.l1a(c)
    if ready_at is not None:
        sc.daq.hold_low(0, ready_at - 1)
    if ram == ro.LATENCY_BUFFER:
        addr = ro.buffer_address(sc.cfg, row, 10)
    else:
        addr = ro.derand_address(sc.cfg, row, 0)
    sc.ram_upset(ram, addr, link, bits, cycle=when(sc, c))
    sc.run_to(70)
    sc.end()
    model = sc.finish()
    return model, model.readout.fragments[0], model.crossing(10)


def test_buffer_single_upset():
    model, fragment, xing = upset_run(ro.LATENCY_BUFFER, 2, 3, [9],
                                      lambda sc, c: sc.release(10) + 100)
    words = model.readout.sent_words(fragment)
    assert words[ro.pair_word_index(2, 3, 0)] == xing.frames[3][4]
    assert fragment.errors(secded.CORRECTED) == 1 and words[75] == 77 | 1 << 16
    assert model.readout.counts["corrected"] == 1


def test_buffer_double_upset_last_pair():
    # data bits 0 and 1 of word 8 of link 7 sit at code positions 3 and 5
    model, fragment, xing = upset_run(ro.LATENCY_BUFFER, 4, 7, [3, 5],
                                      lambda sc, c: sc.release(10) + 100)
    words = model.readout.sent_words(fragment)
    assert words[74] == xing.frames[7][8] ^ 3
    assert words[75] == 77 | 1 << 17
    assert model.readout.counts["uncorrectable"] == 1
    assert model.regs[REG_ERR_STICKY] >> ERR_READOUT_DED & 1


def test_buffer_upset_before_write_is_overwritten():
    model, fragment, xing = upset_run(ro.LATENCY_BUFFER, 1, 0, [1, 2],
                                      lambda sc, c: sc.release(10) + 40)
    assert fragment.errors(secded.UNCORRECTABLE) == 0
    assert model.readout.sent_words(fragment)[19] == xing.frames[0][2]


def test_derand_upsets():
    model, fragment, xing = upset_run(ro.DERANDOMIZER, 4, 7, [3, 5],
                                      lambda sc, c: c + 40, ready_at=None)
    assert fragment.errors(secded.UNCORRECTABLE) == 1
    assert model.readout.sent_words(fragment)[74] == xing.frames[7][8] ^ 3


def write_upset_run(row, link, bits, first, last):
    """One L1A at local crossing 40 and one upset of the derandomizer row writes."""
    sc = locked_scenario(ctrl=ro.Ctrl(True, 30, 8, 4))
    c = sc.local_cycle(40)
    sc.l1a(c)
    sc.ram_write_upset(ro.derand_address(sc.cfg, row, 0), link, bits, first(c), last(c))
    sc.run_to(70)
    sc.end()
    model = sc.finish()
    return model, model.readout.fragments[0], model.crossing(10)


def test_derand_write_upsets():
    # row 0, whose first word is on the port at c + 27, with one data bit and with two
    model, fragment, xing = write_upset_run(0, 2, [3], lambda c: c, lambda c: c + 26)
    words = model.readout.sent_words(fragment)
    assert words[ro.pair_word_index(0, 2, 0)] == xing.frames[2][0]
    assert fragment.errors(secded.CORRECTED) == 1 and words[75] == 77 | 1 << 16
    model, fragment, xing = write_upset_run(0, 2, [3, 6], lambda c: c, lambda c: c + 26)
    words = model.readout.sent_words(fragment)
    assert words[ro.pair_word_index(0, 2, 0)] == xing.frames[2][0] ^ 0b101
    assert fragment.errors(secded.UNCORRECTABLE) == 1 and words[75] == 77 | 1 << 17


def test_derand_write_upset_windows_fail():
    # a window that ends before the row must be on the port, one that starts after the
    # L1A is decided, and one that ends before it
    for first, last in ((lambda c: c, lambda c: c + 25), (lambda c: c + 3, lambda c: c + 200),
                        (lambda c: c - 50, lambda c: c)):
        try:
            write_upset_run(0, 0, [1], first, last)
        except Exception as error:  # noqa: BLE001
            assert "may or may not" in str(error) or "meets no" in str(error), error
        else:
            raise AssertionError("a derandomizer write upset window was accepted")


def test_upset_too_close_fails():
    for ram, row, when in ((ro.LATENCY_BUFFER, 0, lambda sc, c: sc.release(10) + 55 + 1),
                           (ro.LATENCY_BUFFER, 4, lambda sc, c: c + 11 + 60 - 59),
                           (ro.DERANDOMIZER, 2, lambda sc, c: c + 20)):
        try:
            upset_run(ram, row, 0, [1], when)
        except Exception as error:  # noqa: BLE001
            assert "too close" in str(error) or "may meet" in str(error), error
        else:
            raise AssertionError(f"upset in RAM {ram} row {row} was accepted")


if __name__ == "__main__":
    from dtau_model import selftest  # noqa: E402

    sys.exit(selftest.run(globals()))
