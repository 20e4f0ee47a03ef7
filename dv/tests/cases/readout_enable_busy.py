from dtau_model import *  # noqa: F401,F403
from dtau_model.readout_cases import (ctrl_word, decode, in_lock, link_words, quiet_readout, sent,
                                      set_ctrl)

ORBIT = 16
FIRST = 40                      # local crossing of the first L1A
LAST = FIRST + 195              # local crossing after which the timing system sends none
# ready low, cycles after the first L1A
STALLS = [(0, 500), (1760, 1950)]
# ENABLE clear spans, handshakes that clear and set it, in cycles after the first L1A.
# The first two come with the payload full and busy_o high, the third lets busy_o fall
# while ENABLE is clear, and the last clears it on the edge that raises busy_o in the
# second stall, from the eighth L1A after it (c + 3).
SECOND_RISE = STALLS[1][0] + 7 * CYCLES_PER_BX + 3
OFF_SPANS = [(200, 260), (320, 350), (1420, 1755), (SECOND_RISE - 1, SECOND_RISE + 14)]


def build(sc):
    cfg = sc.cfg
    quiet_readout(sc)
    sc.random_crossings(-2, LAST, "sparse")
    sc.wait_lut_init()
    set_ctrl(sc)
    sc.configure(orbit_len=ORBIT, readout_ctrl=None)
    sc.lock()

    # an L1A in every crossing the rule allows, ready low until the payload is full
    start = sc.local_cycle(FIRST)
    stop = sc.local_cycle(LAST)
    sc.timing.random(rate=1.0, first=start, last=stop)
    for low, high in STALLS:
        sc.daq.hold_low(start + low, start + high)

    # ENABLE cleared and set again
    for off, on in OFF_SPANS:
        sc.sync()
        sc.at(start + off - 1)
        sc.write(REG_READOUT_CTRL, ctrl_word(sc, enable=False), taken_at=start + off)
        sc.sync()
        sc.at(start + on - 1)
        sc.write(REG_READOUT_CTRL, ctrl_word(sc), taken_at=start + on)

    sc.at(start + STALLS[-1][1] + cfg.payload_slots * FRAGMENT_WORDS + 100)
    sc.read(REG_READOUT_LOSS_COUNT, expect=0)
    sc.read(REG_READOUT_SKIP_COUNT)
    sc.read(REG_READOUT_L1A_COUNT)
    sc.read(REG_READOUT_STATUS, mask=0x3F3F0000,
            expect=cfg.payload_slots << 16 | cfg.payload_slots << 24)
    sc.read(REG_ERR_STICKY, expect=0)
    sc.end()

    def busy_across_enable(model):
        ro = model.readout
        busy_on = cfg.payload_slots - cfg.busy_reaction
        window = CYCLES_PER_BX * cfg.busy_reaction
        records = [r for r in ro.l1as if r.cycle >= start]
        spans = [(start + off + 1, start + on + 1) for off, on in OFF_SPANS]

        def enabled(cycle):
            return not any(lo <= cycle < hi for lo, hi in spans)

        def held_high(rise, stall_end):
            """busy_o from rise to its fall, which comes after the stall, and the L1As
            sent in that time: exactly K, all inside the reaction window."""
            assert ro.busy_at(rise - 1) == 0 and ro.busy_at(rise) == 1
            fall = next(c for c, v in ro.busy_changes if c > rise and v == 0)
            assert fall > stall_end, (rise, fall)
            held = [r.cycle for r in records if rise <= r.cycle < fall]
            assert len(held) == cfg.busy_reaction and held[-1] < rise + window, held
            return fall

        # every L1A decided with ENABLE set is queued with its data, the others skipped
        assert all(r.fate == ("queued" if enabled(r.cycle + 1) else "skipped") for r in records)
        assert all(r.fragment.data for r in records if r.fate == "queued")
        assert ro.counts["truncated"] == 0 and ro.counts["lost"] == 0
        assert sc.timing.held_back > 0

        # first stall: the payload fills, and busy_o stays high while ENABLE is cleared
        # and set twice with all Fp fragments queued
        first_rise = records[busy_on - 1].cycle + 3
        fall = held_high(first_rise, start + STALLS[0][1])
        for lo, hi in spans[:2]:
            assert first_rise < lo and hi + 2 < fall
            queued = [f for f in ro.fragments if f.l1a.cycle < lo and f.end > hi + 2]
            assert len(queued) == cfg.payload_slots, (lo, len(queued))

        # busy_o falls with ENABLE clear, two cycles after P drops below BUSY_OFF, and
        # the L1As sent after it are skipped
        lo, hi = spans[2]
        assert lo < fall < hi, (lo, fall, hi)
        skipped = [r for r in records if fall <= r.cycle < hi - 1]
        assert skipped and all(r.fate == "skipped" for r in skipped)
        assert all(f.end < hi for f in ro.fragments if f.l1a.cycle < lo)

        # second stall: ENABLE cleared on the edge that raises busy_o, which stays high
        second = [r for r in records if r.cycle >= hi - 1]
        assert second[0].fate == "queued" and second[0].fragment.gap
        second_rise = second[busy_on - 1].cycle + 3
        assert second_rise == start + SECOND_RISE and spans[3][0] == second_rise
        held_high(second_rise, start + STALLS[1][1])
        assert [r.fate for r in second[busy_on:busy_on + 2]] == ["skipped", "queued"]
        assert second[busy_on + 1].fragment.gap

        # every fragment sent whole, with the payload of its crossing
        crossings = in_lock(model, 1)
        for r in records:
            if r.fate != "queued":
                continue
            fields = decode(sent(model, r))
            assert fields["links"] == link_words(model, crossings[r.number])

    sc.check(busy_across_enable)
