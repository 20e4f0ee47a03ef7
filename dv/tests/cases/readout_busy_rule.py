from dtau_model import *  # noqa: F401,F403
from dtau_model.readout_cases import decode, quiet_readout, sent, set_ctrl

ORBIT = 16
FIRST = 20                      # local crossing of the first L1A
HELD = 400                      # cycles the DAQ holds ready low after the first L1A


def build(sc):
    cfg = sc.cfg
    quiet_readout(sc)
    sc.random_crossings(-2, FIRST + 240, "sparse")
    sc.wait_lut_init()
    set_ctrl(sc)
    sc.configure(orbit_len=ORBIT, readout_ctrl=None)
    sc.lock()

    # an L1A in every crossing the rule allows, the DAQ not ready until well after busy_o
    start = sc.local_cycle(FIRST)
    stop = sc.local_cycle(FIRST + 200)
    sc.timing.random(rate=1.0, first=start, last=stop)
    sc.daq.hold_low(0, start + HELD)
    sc.at(stop + 4 * FRAGMENT_WORDS)
    sc.read(REG_READOUT_LOSS_COUNT, expect=0)
    # P and Q both reached Fp, the fragments queued before busy_o plus the K after it
    full = cfg.payload_slots
    sc.read(REG_READOUT_STATUS, mask=0x3F3F0000, expect=full << 16 | full << 24)
    sc.read(REG_ERR_STICKY, expect=0)
    sc.end()

    def k_more_and_no_loss(model):
        ro = model.readout
        busy_on = cfg.payload_slots - cfg.busy_reaction
        records = [r for r in ro.l1as if r.cycle >= start]
        assert all(r.fate == "queued" for r in records)
        assert all(r.fragment.data and not r.fragment.truncated for r in records)
        rise = records[busy_on - 1].cycle + 3
        assert ro.busy_at(rise - 1) == 0 and ro.busy_at(rise) == 1
        fall = next(c for c, v in ro.busy_changes if c > rise and v == 0)
        held = [r.cycle for r in records if rise <= r.cycle < fall]
        assert len(held) == cfg.busy_reaction, held
        assert held[-1] < rise + CYCLES_PER_BX * cfg.busy_reaction
        assert sc.timing.held_back > 0, "the rule never held an L1A back"
        # L1As resume once busy_o falls, and every fragment arrives whole
        assert any(r.cycle >= fall for r in records)
        for r in records:
            if r.fragment.end is not None:
                assert decode(sent(model, r))["links"] is not None

    sc.check(k_more_and_no_loss)
