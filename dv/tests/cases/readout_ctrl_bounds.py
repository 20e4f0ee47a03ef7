from dtau_model import *  # noqa: F401,F403
from dtau_model.readout import Ctrl, busy_on_max, ctrl_reset

RESERVED = 0xC0C0C00E


def build(sc):
    cfg = sc.cfg
    top_lat = cfg.readout_depth + L1A_LAT_ABOVE_DEPTH
    top_on = busy_on_max(cfg)
    sc.timing.off()
    value = ctrl_reset(cfg).word
    sc.read(REG_READOUT_CTRL, expect=value)
    # (enable, L1A_LAT, BUSY_ON, BUSY_OFF), taken or refused
    steps = [
        ((1, L1A_LAT_MIN, 1, 1), OKAY), ((1, L1A_LAT_MIN - 1, 1, 1), SLVERR),
        ((0, top_lat, top_on, top_on), OKAY), ((1, top_lat + 1, top_on, top_on), SLVERR),
        ((1, 1023, 1, 1), SLVERR), ((1, 0, 1, 1), SLVERR),
        ((1, 100, 0, 1), SLVERR), ((1, 100, top_on + 1, 1), SLVERR),
        ((1, 100, 63, 1), SLVERR), ((1, 100, top_on, 0), SLVERR),
        ((1, 100, top_on, top_on + 1), SLVERR), ((1, 100, 2, 3), SLVERR),
        ((0, 100, 2, 2), OKAY), ((1, 101, 2, 1), OKAY),
    ]
    for fields, resp in steps:
        word = Ctrl(bool(fields[0]), *fields[1:]).word
        sc.write(REG_READOUT_CTRL, word, resp=resp)
        if resp == OKAY:
            value = word
        sc.read(REG_READOUT_CTRL, expect=value)
    # reserved bits are ignored, the fields taken
    sc.write(REG_READOUT_CTRL, Ctrl(True, 33, 3, 2).word | RESERVED, resp=OKAY)
    sc.read(REG_READOUT_CTRL, expect=Ctrl(True, 33, 3, 2).word)
    sc.write(REG_READOUT_EVENT, 0, resp=SLVERR)
    sc.write(REG_READOUT_STATUS, 0xFFFFFFFF, resp=OKAY)
    sc.read(REG_READOUT_STATUS, expect=1 << 30 | 1 << 31)
    sc.end(20)

    def bounds(model):
        refused = [op for op in sc.axi if op.kind == "W" and op.addr == REG_READOUT_CTRL
                   and op.resp == SLVERR]
        assert len(refused) == 10
        assert model.readout.ctrl == Ctrl(True, 33, 3, 2)

    sc.check(bounds)
