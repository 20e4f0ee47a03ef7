from dtau_model import *  # noqa: F401,F403
from dtau_model import exchange as ex

ORBIT = 16
RELOCK = 35         # first crossing not released
CRC_AT = 20         # one CRC frame on lane 0 while UP, counted and kept across both relocks


def build(sc):
    sc.random_crossings(-2, RELOCK + 4, "sparse")
    sc.neighbour("below")
    sc.exch_fault(0, CRC_AT, "crc", word=4, bit=3)
    sc.configure(orbit_len=ORBIT)
    sc.lock()

    # The lock drops at R(35). Crossing 32 is a BX 0 judged after that, so both lanes of
    # the neighbour below are ALIGNING again while unlocked.
    sc.write_before(RELOCK, REG_CTRL, 1, note="relock")
    sc.hold_bc0(sc.release(3 * ORBIT + 12))
    sc.run_to(RELOCK + 5, 6)
    sc.read(ex.status_reg(0), expect=ex.ALIGNING | 1 << 8)
    sc.read(ex.status_reg(1), expect=ex.ALIGNING)
    sc.read(REG_STATUS, expect=0)

    # a relock while unlocked puts them DOWN and keeps the CRC count
    sc.sync()
    sc.relock()
    sc.sync()
    sc.wait(10)
    sc.read(ex.status_reg(0), expect=ex.DOWN | 1 << 8)
    sc.read(ex.status_reg(1), expect=ex.DOWN)
    sc.wait(40)
    sc.end()
