from dtau_model import *  # noqa: F401,F403
from dtau_model.readout import lat_window
from dtau_model.readout_cases import decode, in_lock, link_words, quiet_readout, sent, set_ctrl

# An orbit of 100 crossings gives crossings n and n + 512 different BX numbers, so a
# fragment of the one cannot pass for the other.
ORBIT = 100
AFTER = 30                      # local crossing of the first L1A past L1A_LAT


def build(sc):
    cfg = sc.cfg
    quiet_readout(sc)
    sc.wait_lut_init()
    low, high = lat_window(cfg, sc.latency)
    plan = [low, low - 1, high, high + 1]
    set_ctrl(sc, l1a_lat=plan[0])
    sc.configure(orbit_len=ORBIT, readout_ctrl=None)
    sc.lock()

    origin = sc.bc0_origin
    strobes = []
    for index, lat in enumerate(plan):
        if index:
            # new L1A_LAT, then a relock inside one crossing; the next BX 0 locks with it
            set_ctrl(sc, l1a_lat=lat)
            sc.sync()
            number = (sc.now - sc.release(0)) // CYCLES_PER_BX + 2
            sc.write_before(number, REG_CTRL, 1, note="relock")
            orbit = 0
            while sc.bc0_cycle(orbit) <= sc.release(number) + 2:
                orbit += 1
            origin = sc.bc0_cycle(orbit)
        first = lat + AFTER
        for m in (first, first + 1):
            strobes.append((index + 1, lat, sc.local_cycle(m, origin)))
            sc.l1a(strobes[-1][2])
        sc.at(strobes[-1][2] + READOUT_LATENCY + 2 * FRAGMENT_WORDS + 40)
    sc.end()

    def data_only_inside_the_window(model):
        ro = model.readout
        for lock, lat, cycle in strobes:
            record = ro.record_of(cycle)
            assert record.lock == lock and record.fate == "queued", (lock, record.lock)
            fields = decode(sent(model, record))
            crossings = in_lock(model, lock)
            number = record.local - lat
            xing = crossings[number]
            assert (fields["bx"], fields["orbit"]) == (xing.bx, xing.orbit) == (
                number % ORBIT, number // ORBIT)
            if low <= lat <= high:
                assert fields["links"] == link_words(model, xing), (lat, cycle)
                for other in (number + 1, number + cfg.readout_depth):
                    if other in crossings:
                        assert link_words(model, crossings[other]) != fields["links"]
            else:
                assert fields["no_data"] and fields["links"] is None, (lat, cycle)
        assert [x.lock for x in model.crossings][-1] == len(plan)

    sc.check(data_only_inside_the_window)
