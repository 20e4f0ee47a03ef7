from dtau_model import *  # noqa: F401,F403
from dtau_model.readout_cases import decode, in_lock, link_words, quiet_readout, sent, set_ctrl

ORBIT = 16
CAPTURE = 12
LAT = 20


def build(sc):
    cfg = sc.cfg
    quiet_readout(sc)
    sc.random_crossings(-2, CAPTURE + SPY_CROSSINGS + 40, "sparse")
    sc.wait_lut_init()
    set_ctrl(sc, l1a_lat=LAT)
    sc.configure(orbit_len=ORBIT, readout_ctrl=None)
    sc.lock()

    sc.spy_arm(CAPTURE)
    if cfg.has_spy:
        sc.spy_wait_done(CAPTURE)
    sc.sync()
    start = (sc.now - sc.release(0)) // CYCLES_PER_BX + 2
    sc.spy_playback(start)
    # L1As for the last live crossing and for two played back
    accepted = [start - 1, start + 3, start + 4]
    for number in accepted:
        sc.l1a(sc.local_cycle(number + LAT))
    stop = start + 8
    sc.spy_stop(stop)
    sc.at(sc.local_cycle(accepted[-1] + LAT) + READOUT_LATENCY + 3 * FRAGMENT_WORDS + 20)
    sc.end()

    def played_back_crossing(model):
        crossings = in_lock(model, 1)
        for number in accepted:
            record = model.readout.record_of(sc.local_cycle(number + LAT))
            fields = decode(sent(model, record))
            xing = crossings[number]
            assert record.number == number and fields["links"] == link_words(model, xing)
            played = cfg.has_spy and number >= start
            assert xing.playback == played, (number, xing.playback)
            assert all(frame[0] >> PLAYBACK_BIT & 1 == played for frame in fields["links"])
            assert fields["bx"] == xing.bx

    sc.check(played_back_crossing)
