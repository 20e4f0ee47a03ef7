from dtau_model import REG_LUT_STATUS, WIN_CAL_ACTIVE
from dtau_model.algorithm import compress_et
from dtau_model.frames import ieta_bin


def cal_address(cfg, col, raw, shape):
    return ieta_bin(cfg, col) << 6 | compress_et(raw) << 2 | shape


def build(sc):
    cfg = sc.cfg
    zero = cal_address(cfg, 10, 100, 0)
    half = cal_address(cfg, 25, 200, 0)
    for number in (20, 21):
        sc.deposit(number, 6, 10, 100)
        sc.deposit(number, 9, 25, 200)
    sc.wait_lut_init()
    sc.load_lut("cal", {zero: 0, half: 128})
    sc.configure(orbit_len=16)
    sc.lock()
    sc.commit(1)
    sc.run_to(16, 80)
    sc.read(REG_LUT_STATUS, expect=5)
    sc.read(WIN_CAL_ACTIVE + 4 * zero, expect=0)
    sc.run_to(24)
    sc.end()

    def zero_et_candidate(model):
        for number in (20, 21):
            sent = model.crossing(number).result.sent
            assert [(c.cal_et, c.col) for c in sent] == [(100, 25), (0, 10)], sent

    sc.check(zero_et_candidate)
