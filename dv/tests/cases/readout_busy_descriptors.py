from dtau_model import *  # noqa: F401,F403
from dtau_model.readout import lat_window
from dtau_model.readout_cases import decode, quiet_readout, sent, set_ctrl

ORBIT = 16
FIRST = 20
HELD = 600


def build(sc):
    cfg = sc.cfg
    quiet_readout(sc)
    sc.wait_lut_init()
    # the largest L1A_LAT, so every L1A of the first 500 crossings accepts one before lock
    set_ctrl(sc, l1a_lat=lat_window(cfg, sc.latency)[1])
    sc.configure(orbit_len=ORBIT, readout_ctrl=None)
    sc.lock()

    start = sc.local_cycle(FIRST)
    stop = sc.local_cycle(FIRST + 120)
    sc.timing.random(rate=1.0, first=start, last=stop)
    sc.daq.hold_low(0, start + HELD)
    sc.at(stop + 200)
    sc.read(REG_READOUT_LOSS_COUNT, expect=0)
    sc.read(REG_READOUT_SKIP_COUNT, mask=0xFFFF0000, expect=0)
    sc.read(REG_READOUT_STATUS, mask=0x3F3F0000, expect=cfg.descriptors << 24)
    sc.read(REG_ERR_STICKY, expect=0)
    sc.end()

    def busy_from_descriptors(model):
        ro = model.readout
        limit = cfg.descriptors - cfg.busy_reaction
        records = [r for r in ro.l1as if r.cycle >= start]
        assert all(r.fate == "queued" and not r.recorded for r in records)
        rise = records[limit - 1].cycle + 3
        assert ro.busy_at(rise - 1) == 0 and ro.busy_at(rise) == 1
        fall = next(c for c, v in ro.busy_changes if c > rise and v == 0)
        held = [r.cycle for r in records if rise <= r.cycle < fall]
        assert len(held) == cfg.busy_reaction, held
        assert sc.timing.held_back > 0
        assert ro.payload_high == 0
        for r in records:
            if r.fragment.end is not None:
                fields = decode(sent(model, r))
                assert fields["no_data"] and (fields["bx"], fields["orbit"]) == (0, 0)

    sc.check(busy_from_descriptors)
