import bisect
from dataclasses import dataclass, field

import numpy as np

from . import algorithm, ditau, exchange, prbs, sums
from .config import *  # noqa: F401,F403
from .frames import crc32_words, jet_frames, output_frames, payload_slots, tower_position
from .lut_errors import KIND_OF, WINDOW_ARRIVAL, LutErrors
from .readout import Readout
from .scrub import READ_RESPONSE, WRITE_RESPONSE

DOWN, ALIGNING, UP = 0, 1, 2
GOOD, FRAMING, CRC, LINK_ID, BX = "good", "framing", "crc", "id", "bx"
RX_GOOD, RX_CRC, RX_ID = 0, 2, 3

# AXI timing in cycles, seen from the start of a queued command
AXI_READY = 1                 # READY follows the cycle in which an idle channel sees VALID
AXI_REG_DONE = 12
AXI_WIN_DONE = 80
AXI_REFUSED_DONE = AXI_REG_DONE  # spy window access refused on arrival while BUSY

# Visibility of hardware effects in registers, in cycles after the release
LANE_EVENT = (0, 24)
DROP_EVENT = (16, 72)

# Cycles from rst_ni rising to the release of the reset inside
RESET_INSIDE = 2

# CTRL.RELOCK acts on the edge that ends the cycle after its handshake
RELOCK_ACTS = 2

# SPY
SPY_CTRL_DELAY = 2            # SPY_CTRL acts and samples on arrival, two cycles after its handshake
AXI_SPY_CTRL_DONE = AXI_REG_DONE + SPY_CTRL_DELAY
SPY_GUARD = 2                 # cycles kept between a SPY_CTRL effect and a release
SPY_LAST_CYCLE = 10           # a captured or replayed crossing uses the RAM until R + 10


class ModelError(Exception):
    pass


@dataclass
class AxiOp:
    kind: str                 # W, R or P
    cycle: int
    addr: int
    data: int = 0
    mask: int = 0xFFFFFFFF
    resp: int = None          # expected response, None lets the model decide
    within: int = None        # cycles from start to response, None for the usual bound
    tries: int = None
    expect_data: int = None   # optional cross-check of a read
    note: str = ""
    start: tuple = None
    end: tuple = None
    seen: int = None
    timed: tuple = None       # (first cycle, [(data, mask)]) by AR handshake cycle
    handshake: tuple = None   # earliest and latest handshake cycle
    taken_at: int = None      # handshake cycle the case needs, checked by the testbench too


@dataclass
class Stimulus:
    cfg: object
    end: int
    data: np.ndarray
    valid: np.ndarray
    sof: np.ndarray
    bc0: set
    resets: list
    axi: list
    exch_data: np.ndarray = None   # exchange pins, cycle x lane
    exch_valid: np.ndarray = None
    exch_sof: np.ndarray = None


@dataclass
class Lane:
    index: int
    state: int = DOWN
    offset: int = None        # anchor age loaded into the read pointer
    good: int = 0
    bad: int = 0
    out_of_window: bool = False
    crc: int = 0
    bx: int = 0
    framing: int = 0
    link_id: int = 0
    payload: list = None      # words 1 to 8 of the last released frame, None if unknown

    def status_word(self):
        return (self.state | int(self.out_of_window) << 2 | self.crc << 4 | self.bx << 12
                | self.framing << 20 | self.link_id << 28)


@dataclass
class Crossing:
    lock: int
    number: int
    release: int
    bx: int
    orbit: int
    bank: int
    lut_ready: object
    lane_state: list
    lane_class: list
    lane_valid: list
    result: object = None
    frames: list = None
    lane_payload: list = None     # released payload words per link, None where not read
    spy_slot: int = None          # RAM crossing it was captured into
    playback_slot: int = None     # RAM crossing it was replaced by
    region_id: int = 0
    exch_mask: int = 0
    playback: bool = False
    exch_id: int = None           # EXCH_ID seen by the header check
    rule: object = None           # pair rule of the crossing's bank
    exch: list = None             # LaneResult per exchange lane
    pair: object = None           # DitauResult

    @property
    def link_valid_mask(self):
        return sum(1 << k for k, v in enumerate(self.lane_valid) if v)


@dataclass
class Touch:
    key: int
    changed: int
    event: int
    lo: int
    hi: int
    source: str


class Block:
    def __init__(self, stim):
        self.stim = stim
        self.cfg = stim.cfg
        # Idle pins past END, read only by crossings whose output falls after END
        pad = ((0, 64), (0, 0))
        self.data = np.pad(stim.data, pad)
        self.valid = np.pad(stim.valid, pad)
        self.sof = np.pad(stim.sof, pad)
        lanes = (stim.data.shape[0], NUM_EXCH_LANES)
        self.exch_data = np.pad(stim.exch_data if stim.exch_data is not None
                                else np.zeros(lanes, dtype=np.uint32), pad)
        self.exch_valid = np.pad(stim.exch_valid if stim.exch_valid is not None
                                 else np.zeros(lanes, dtype=bool), pad)
        self.exch_sof = np.pad(stim.exch_sof if stim.exch_sof is not None
                               else np.zeros(lanes, dtype=bool), pad)
        self.errors = []
        self.cycle = 0
        self.spy = {}                 # RAM contents survive reset
        self.spy_stored = {}          # RAM crossing -> release that filled it
        self.spy_cuts = []            # (reset cycle, RAM crossings left unknown)
        self.outputs = {}             # cycle -> {link: (data, sof)}
        self.x_lines = []
        self.crossings = []
        self.touches = []
        self.reads = []
        self.hw_reads = []
        self.lock_count = 0
        self.reset_release = 10
        self.lut_errors = LutErrors(self)
        self.readout = Readout(self)
        self.prbs = prbs.LinkTest(self)
        self._internal_reset()
        self._receive()

    def crossing(self, number, lock=1):
        for xing in self.crossings:
            if xing.number == number and xing.lock == lock:
                return xing
        raise ModelError(f"crossing {number} of lock {lock} was not released")

    def valid_numbers(self, link, lock=1):
        return [x.number for x in self.crossings if x.lock == lock and x.lane_valid[link]]

    # RESET

    def _internal_reset(self):
        cfg = self.cfg
        self.locked = False
        self.running = False
        self.t0 = None
        self.orbit_len = None
        self.latency = None
        self.next_number = 0
        self.orbit_count = 0
        self.drop_at = None
        self.drop_from = None         # earliest cycle the pending relock may act in
        self.lanes = [Lane(k) for k in range(cfg.num_links)]
        self.regs = {
            REG_ORBIT_LEN: ORBIT_LEN_RESET, REG_RELEASE_LAT: RELEASE_LAT_RESET,
            REG_IRQ_ENABLE: 0, REG_ERR_STICKY: 0, REG_LUT_COMMIT: 0, REG_SPY_CTRL: 0,
            REG_REGION_ID: 0, REG_EXCH_ID: 0, REG_EXCH_MASK: 0,
        }
        self.ditau_thr = [0, 0]
        self.ditau_wp = [0, 0]
        self.ditau_dr2 = [DITAU_DR2_RESET, DITAU_DR2_RESET]
        self.exch_lanes = [exchange.ExchLane(lane) for lane in range(NUM_EXCH_LANES)]
        self.tag_writes = []          # (register, value, first and last handshake, source)
        self.exch_pending = []        # crossings released and not yet judged, in order
        self.seed_thr = [0, 0]
        self.ntt_thr = [0, 0]
        self.eg_thr = [0, 0]
        self.jet_thr = [0, 0]
        self.sum_thr = [0, 0]
        self.ht_thr = [0, 0]
        self.sum_coef = [[0] * cfg.core_rows for _ in range(2)]
        self.link_mask = [0, 0]
        self.active_bank = 0
        self.commit_request = False
        self.commit_pending = False
        self.commit_clear_at = None
        self.presort_drops = 0
        self.sort_drops = 0
        self.eg_drops = 0
        self.jet_drops = 0
        self.cal = [np.full(cfg.cal_words, CAL_DEFAULT, dtype=np.int64) for _ in range(2)]
        self.iso = [np.zeros(cfg.iso_words, dtype=np.int64) for _ in range(2)]
        self.pileup = [np.zeros((8, cfg.pileup_bins), dtype=np.int64) for _ in range(2)]
        self.shape = [np.zeros(cfg.eg_shape_words, dtype=np.int64) for _ in range(2)]
        self.hoe = [np.zeros(cfg.eg_hoe_words, dtype=np.int64) for _ in range(2)]
        self.jet = [np.full(cfg.jet_words, JET_DEFAULT, dtype=np.int64) for _ in range(2)]
        self.init_done = False
        self._spy_reset()

    def _reset_windows(self):
        cycles = np.zeros(self.data.shape[0], dtype=bool)
        for start, length in self.stim.resets:
            cycles[start:start + length + 2] = True
        return cycles

    # RECEIVER

    def _receive(self):
        stim, cfg = self.stim, self.cfg
        count = self.data.shape[0]
        self.in_reset = self._reset_windows()
        self.trailer = np.zeros((count, cfg.num_links), dtype=bool)
        self.rx_class = np.zeros((count, cfg.num_links), dtype=np.int8)
        self.anchors = [[] for _ in range(cfg.num_links)]
        for link in range(cfg.num_links):
            words = None
            # A cycle with neither valid nor reset only ends a frame, so only the
            # others are visited and a jump over a cycle ends the frame.
            previous = None
            for cycle in np.nonzero(self.valid[:, link] | self.in_reset)[0].tolist():
                if previous is not None and cycle != previous + 1:
                    words = None
                previous = cycle
                if self.in_reset[cycle]:
                    words = None
                    continue
                valid, sof = self.valid[cycle, link], self.sof[cycle, link]
                word = int(self.data[cycle, link])
                if valid and sof:
                    words = [word]
                    if word >> 12 & 1:
                        self.anchors[link].append(cycle)
                elif valid and words is not None:
                    words.append(word)
                    if len(words) == FRAME_WORDS:
                        self.trailer[cycle, link] = True
                        if crc32_words(words[:9]) != words[9]:
                            self.rx_class[cycle, link] = RX_CRC
                        elif (words[0] >> 13 & 0x3F) != link:
                            self.rx_class[cycle, link] = RX_ID
                        words = None
                elif not valid:
                    words = None

    def anchor_age(self, link, release):
        cycles = self.anchors[link]
        pos = bisect.bisect_right(cycles, release)
        if pos == 0:
            return None
        return release - cycles[pos - 1]

    # REGISTER BOOKKEEPING

    def touch(self, key, changed, event, lo, hi, source):
        if changed or event:
            self.touches.append(Touch(key, changed, event, lo, hi, source))

    def set_sticky(self, bit, lo, hi, source):
        old = self.regs[REG_ERR_STICKY]
        self.regs[REG_ERR_STICKY] = old | 1 << bit
        self.touch(REG_ERR_STICKY, (old ^ self.regs[REG_ERR_STICKY]), 1 << bit, lo, hi, source)

    def fail(self, message):
        self.errors.append(message)

    # MAIN LOOP

    def run(self):
        stim = self.stim
        resets = {start: length for start, length in stim.resets}
        self.axi_index = 0
        self.axi_prev_end = (0, 0)
        self.axi_wait = None
        for cycle in range(stim.end + 1):
            self.cycle = cycle
            if cycle in resets and cycle > 0:
                self._reset_at(cycle, resets[cycle])
            if self.in_reset[cycle]:
                self.readout.idle(cycle)
                continue
            self._init_pass(cycle)
            self.lut_errors.step(cycle)
            self._timing(cycle)
            self._exchange(cycle)
            self.readout.step(cycle)
            self._commit_timer(cycle)
            self._axi(cycle)
        # Crossings judged after END still complete their link 7 frames.
        while self.exch_pending:
            self._judge(self.exch_pending.pop(0))
        self.lut_errors.finish(stim.end)
        self.readout.finish()
        self.prbs.finish(stim.end)
        self.prbs.apply_outputs(stim.end)
        if self.axi_index < len(stim.axi):
            op = stim.axi[self.axi_index]
            self.fail(f"AXI command at cycle {op.cycle} ({op.note or hex(op.addr)}) not done by END")
        for op in stim.axi:
            if op.end is not None and op.end[1] > stim.end:
                self.fail(f"AXI command at cycle {op.cycle} may end after END ({op.end[1]})")
        self._check_races()
        if self.errors:
            raise ModelError("\n".join(self.errors))
        return self

    def _reset_at(self, cycle, length):
        self._spy_drop_partial(cycle)
        for op in self.stim.axi:
            if op.start is not None and op.end is not None and op.start[0] <= cycle <= op.end[1]:
                self.fail(f"AXI command at cycle {op.cycle} may be in flight at reset {cycle}")
        for out_cycle in [c for c in self.outputs if c >= cycle]:
            del self.outputs[out_cycle]
        self.x_lines = [x for x in self.x_lines if x[0] < cycle]
        for t in self.touches:
            t.hi = min(t.hi, cycle)
        self._internal_reset()
        self.lut_errors.reset(cycle)
        self.readout.reset(cycle)
        self.prbs.reset(cycle)
        self.reset_release = cycle + length

    def _init_pass(self, cycle):
        if not self.init_done and cycle == self.reset_release + INIT_MAX_CYCLES:
            self.init_done = True
            self.touch(REG_LUT_STATUS, 1, 1, self.reset_release + self.cfg.init_min_cycles,
                       cycle, "LUT init pass")

    def lut_ready_at(self, cycle):
        if cycle < self.reset_release + self.cfg.init_min_cycles:
            return False
        if cycle > self.reset_release + INIT_MAX_CYCLES:
            return True
        return None

    # TIMING

    def _timing(self, cycle):
        bc0 = cycle in self.stim.bc0
        if self.drop_at == cycle:
            self._drop(cycle)
        if not self.locked:
            if bc0:
                self._lock(cycle)
            return

        since = cycle - self.t0
        period = CYCLES_PER_BX * self.orbit_len
        if since > 0:
            expected = since % period == 0
            if expected:
                self.orbit_count += 1
                self.touch(REG_ORBIT_COUNT, 0xFFFFFFFF, 0, cycle - 2, cycle + 4, "orbit wrap")
            if (expected and not bc0 and since >= period) or (bc0 and not expected):
                self.set_sticky(ERR_BC0, cycle, cycle + 6, f"bc0 check at {cycle}")

        if self.drop_at is None or cycle < self.drop_at:
            release = self.t0 + self.latency + CYCLES_PER_BX * self.next_number
            if cycle == release:
                if not self.running:
                    self.running = True
                    self.touch(REG_STATUS, 2, 2, cycle - 4, cycle + 4, "timeline start")
                self._release(cycle, self.next_number)
                self.next_number += 1

    def _tag_value(self, key, release):
        # The tag takes the value held in release - 1. A write takes effect on the edge
        # that ends its handshake, so one taken in release - 1 waits for the next crossing.
        sample = release - 1
        value = 0
        for addr, data, lo, hi, source in self.tag_writes:
            if addr != key:
                continue
            if hi < sample:
                value = data
            elif lo < sample:
                self.fail(f"{source} of {key:#x} may be taken in {lo}..{hi}, on either side "
                          f"of the tag of the release at {release}")
        return value

    def _lock(self, cycle):
        self.locked = True
        self.running = False
        self.t0 = cycle
        self.orbit_len = self.regs[REG_ORBIT_LEN]
        self.latency = self.regs[REG_RELEASE_LAT]
        self.next_number = 0
        self.orbit_count = 0
        self.drop_at = None
        self.lock_count += 1
        self.hw_reads.append((REG_ORBIT_LEN, cycle - 1, cycle + 1, "lock"))
        self.hw_reads.append((REG_RELEASE_LAT, cycle - 1, cycle + 1, "lock"))
        self.touch(REG_STATUS, 1, 1, cycle, cycle + 4, "lock")
        self.touch(REG_ORBIT_COUNT, 0xFFFFFFFF, 0, cycle, cycle + 4, "lock")

    def _drop(self, cycle):
        first = self.drop_from
        if self.locked:
            self.touch(REG_STATUS, 1 | int(self.running) << 1, 3, first - 2, cycle + 4, "relock")
        self.locked = False
        self.running = False
        self.drop_at = self.drop_from = None
        for lane in self.lanes:
            if lane.state != DOWN:
                self.touch(REG_LINK_STATUS + 4 * lane.index, 3, 3, first - 2, cycle + 4, "relock")
            lane.state, lane.good, lane.bad = DOWN, 0, 0
        for lane in self.exch_lanes:
            if lane.state != exchange.DOWN:
                self.touch(exchange.status_reg(lane.index), 3, 0, first - 2, cycle + 4, "relock")
            lane.drop()
        for bc0 in self.stim.bc0:
            if first - 3 <= bc0 <= cycle + 2:
                self.fail(f"bc0_i at {bc0} too close to the relock at {cycle}")

    def _commit_timer(self, cycle):
        if self.commit_clear_at == cycle:
            self.commit_pending = False
            self.commit_clear_at = None
            self.touch(REG_LUT_STATUS, 2, 2, cycle - 4, cycle + 6, "commit done")

    # RELEASE OF ONE CROSSING

    def _release(self, cycle, number):
        cfg = self.cfg
        bx = number % self.orbit_len
        orbit = number // self.orbit_len
        if bx == 0:
            self.hw_reads.append((REG_LUT_COMMIT, cycle - 2, cycle + 2, "BX 0 release"))
            if self.commit_request and (orbit - self.regs[REG_LUT_COMMIT]) % (1 << 32) < (1 << 31):
                self._swap(cycle)
        bank = self.active_bank
        mask = self.link_mask[bank]
        lut_ready = self.lut_ready_at(cycle)

        states, classes, valids = [], [], []
        slots_by_link = []
        for lane in self.lanes:
            masked = bool(mask >> lane.index & 1)
            state, cls, valid, slots = self._lane_step(lane, cycle, bx, masked)
            states.append(state)
            classes.append(cls)
            valids.append(valid)
            slots_by_link.append(slots)

        xing = Crossing(self.lock_count, number, cycle, bx, orbit, bank, lut_ready,
                        states, classes, valids)
        xing.lane_payload = [lane.payload for lane in self.lanes]
        self.readout.released(xing)
        xing.region_id = self._tag_value(REG_REGION_ID, cycle)
        xing.exch_mask = self._tag_value(REG_EXCH_MASK, cycle)
        xing.rule = ditau.PairRule.from_registers(self.ditau_thr[bank], self.ditau_wp[bank],
                                                  self.ditau_dr2[bank])
        slots_by_link = self._spy_release(xing, slots_by_link)
        xing.playback = xing.playback_slot is not None
        valids = xing.lane_valid
        shape = (cfg.grid_rows, cfg.grid_cols)
        et = np.zeros(shape, dtype=np.int64)
        hoe = np.zeros(shape, dtype=np.int64)
        fine_grain = np.zeros(shape, dtype=np.int64)
        valid_grid = np.zeros(shape, dtype=bool)
        for link, slots in enumerate(slots_by_link):
            for slot in range(cfg.towers_per_link):
                row, col = tower_position(cfg, link, slot)
                valid_grid[row, col] = valids[link]
                if valids[link]:
                    et[row, col] = slots[slot] & cfg.et_mask
                    hoe[row, col] = slots[slot] >> HOE_LSB & HOE_MASK
                    fine_grain[row, col] = slots[slot] >> FINE_GRAIN_BIT & 1
        xing.et = et
        xing.valid = valid_grid
        xing.hoe = hoe
        xing.fine_grain = fine_grain
        cal, iso, pileup, shape_lut, hoe_lut, jet_lut = self.lut_errors.effective(bank, cycle)
        xing.result = algorithm.process(
            cfg, et, valid_grid, self.seed_thr[bank], self.ntt_thr[bank], cal, iso, pileup,
            bool(lut_ready), hoe=hoe, fine_grain=fine_grain, eg_thr=self.eg_thr[bank],
            shape_lut=shape_lut, hoe_lut=hoe_lut, jet_thr=self.jet_thr[bank], jet_lut=jet_lut)
        result = xing.result
        listed = cycle + OUTPUT_OFFSET <= self.stim.end and lut_ready is not None
        self.lut_errors.after_lookup(xing, result, cycle, cycle + OUTPUT_OFFSET if listed else None)
        xing.sums_config = (self.sum_thr[bank], self.ht_thr[bank], tuple(self.sum_coef[bank]))
        xing.tower_sums, xing.jet_sums = sums.crossing_sums(cfg, result.grid, valid_grid, result,
                                                            *xing.sums_config)
        if listed:
            self._open_sums_summary(cycle)
        lo, hi = cycle + DROP_EVENT[0], cycle + DROP_EVENT[1]
        if (result.presort_overflow or result.sort_overflow or result.eg_sort_overflow
                or result.jet_sort_overflow):
            self.set_sticky(ERR_OVERFLOW, lo, hi, f"overflow in crossing at {cycle}")
        if result.presort_overflow or result.sort_overflow or result.eg_sort_overflow:
            self.presort_drops = min(self.presort_drops + result.presort_overflow, 0xFFFF)
            self.sort_drops = min(self.sort_drops + result.sort_overflow, 0xFFFF)
            self.touch(REG_DROP_COUNT, 0xFFFFFFFF, 0xFFFFFFFF, lo, hi, f"drops at {cycle}")
        if result.eg_sort_overflow:
            self.eg_drops = min(self.eg_drops + result.eg_sort_overflow, 0xFFFF)
            self.touch(REG_EG_DROP_COUNT, 0xFFFF, 0xFFFF, lo, hi, f"e/gamma drops at {cycle}")
        if result.jet_sort_overflow:
            self.jet_drops = min(self.jet_drops + result.jet_sort_overflow, 0xFFFF)
            self.touch(REG_JET_DROP_COUNT, 0xFFFF, 0xFFFF, lo, hi, f"jet drops at {cycle}")

        first_word = cycle + OUTPUT_OFFSET
        if first_word > self.stim.end:
            return
        self.crossings.append(xing)
        if lut_ready is None:
            self.fail(f"crossing released at {cycle} may or may not see LUT init done; "
                      f"its output is listed before END")
            return
        xing.frames = output_frames(cfg, xing, result) + jet_frames(cfg, xing, result)
        xing.frames.append(sums.sums_frame(cfg, xing, result, xing.tower_sums, xing.jet_sums))
        for link in range(DITAU_LINK):
            start = cycle + (SUMS_OFFSET if link == SUMS_LINK else OUTPUT_OFFSET)
            for word in range(FRAME_WORDS):
                slot = self.outputs.setdefault(start + word, {})
                slot[link] = (xing.frames[link][word], int(word == 0))
        self.x_lines.append((first_word, bx, cycle + LAST_WORD_OFFSET))

        # The head of the di-tau frame does not wait for the lanes, so it is listed now and a
        # reset before the judgement still leaves it on the pins.
        head = exchange.ditau_frame(cfg, xing, [], ditau.NO_PAIR)
        for word in range(exchange.STATUS_WORD):
            slot = self.outputs.setdefault(cycle + DITAU_OFFSET + word, {})
            slot[DITAU_LINK] = (head[word], int(word == 0))
        self.exch_pending.append(xing)

    # DI-TAU EXCHANGE

    def _exchange(self, cycle):
        for xing in self.exch_pending:
            if xing.release + EXCH_ID_READ == cycle:
                xing.exch_id = self.regs[REG_EXCH_ID]
                self.hw_reads.append((REG_EXCH_ID, cycle - 1, cycle, f"header check at {cycle}"))
        while self.exch_pending and self.exch_pending[0].release + EXCH_JUDGED <= cycle:
            self._judge(self.exch_pending.pop(0))

    def _judge(self, xing):
        cfg = self.cfg
        release = xing.release
        if xing.exch_id is None:
            xing.exch_id = self.regs[REG_EXCH_ID]
        lo, hi = release + EXCH_JUDGED, release + EXCH_JUDGED + 1
        results = []
        for lane in self.exch_lanes:
            cls, words, start = exchange.classify(self.exch_data, self.exch_valid, self.exch_sof,
                                                  lane.index, release, xing.bx, xing.bank,
                                                  xing.exch_id)
            masked = bool(xing.exch_mask >> lane.index & 1)
            status_before, count_before = lane.status_word(), lane.count_word()
            if self.prbs.exch_under_test(lane.index, release + prbs.EXCH_TEST_SAMPLE):
                # out of the trigger as a dropped lane, its last class kept
                lane.drop()
                state, used, counted, down = exchange.DOWN, False, False, False
            else:
                saved, last_cls = dict(lane.counts), lane.last_cls
                state, used, counted, down = exchange.lane_step(lane, cls, xing.bx, masked,
                                                                xing.playback)
                if self.prbs.exch_under_test(lane.index, release + prbs.EXCH_EVENT):
                    lane.counts, lane.last_cls = saved, last_cls
                    counted = down = False
            results.append(exchange.LaneResult(cls, state, used, words, start))

            source = f"exchange lane {lane.index} at {release}"
            status_event = count_event = 0
            if counted and cls in exchange.STATUS_FIELDS:
                status_event = 0xFF << exchange.STATUS_FIELDS[cls]
            if counted and cls in exchange.COUNT_FIELDS:
                count_event = 0xFF << exchange.COUNT_FIELDS[cls]
            self.touch(exchange.status_reg(lane.index), status_before ^ lane.status_word(),
                       status_event, lo, hi, source)
            self.touch(exchange.count_reg(lane.index), count_before ^ lane.count_word(),
                       count_event, lo, hi, source)
            if counted and cls != exchange.GOOD and not masked:
                self.set_sticky(exchange.STICKY_OF[cls], lo, hi, source)
            if down and not masked:
                self.set_sticky(ERR_EXCH_DOWN, lo, hi, source)

        xing.exch = results
        lane_words = [exchange.lane_taus(cfg, result) for result in results]
        xing.pair = ditau.pair_result(cfg, xing.rule, exchange.own_taus(cfg, xing), lane_words,
                                      [result.used for result in results])
        frame = exchange.ditau_frame(cfg, xing, results, xing.pair)
        xing.frames.append(frame)
        for word in range(exchange.STATUS_WORD, FRAME_WORDS):
            slot = self.outputs.setdefault(release + DITAU_OFFSET + word, {})
            slot[DITAU_LINK] = (frame[word], 0)

    def _open_sums_summary(self, release):
        # The sums summary repeats the LUT flags of link 5, so it is open where that one is.
        open_words = self.lut_errors.open_words
        summary = release + OUTPUT_OFFSET + FRAME_WORDS - 2
        shift = SUMS_OFFSET - OUTPUT_OFFSET
        for word in (summary, summary + 1):
            if (word, 5) in open_words:
                open_words[(word + shift, SUMS_LINK)] = open_words[(word, 5)]

    def _swap(self, cycle):
        self.active_bank ^= 1
        self.lut_errors.swap(cycle)
        self.commit_request = False
        self.commit_clear_at = cycle + COMMIT_HOLD
        self.touch(REG_LUT_STATUS, 4, 4, cycle - 2, cycle + 4, "bank swap")
        coefs = [REG_SUM_COEF + 4 * row for row in range(self.cfg.core_rows)]
        for key in [REG_SEED_THR, REG_NTT_THR, REG_EG_THR, REG_JET_THR, REG_SUM_THR, REG_HT_THR,
                    REG_LINK_MASK0, REG_LINK_MASK1, REG_DITAU_THR, REG_DITAU_WP,
                    REG_DITAU_DR2] + coefs:
            self.touch(key, 0xFFFFFFFF, 0, cycle - 2, cycle + 4, "bank swap")

    def _lane_step(self, lane, release, bx, masked):
        key = REG_LINK_STATUS + 4 * lane.index
        lo, hi = release + LANE_EVENT[0], release + LANE_EVENT[1]
        before = lane.status_word()
        source = f"lane {lane.index} at {release}"

        # lane under test
        if self.prbs.input_under_test(lane.index, release - 1):
            lane.state, lane.good, lane.bad = DOWN, 0, 0
            lane.payload = self._spy_down_words(lane, release)
            self.touch(key, before ^ lane.status_word(), 0, lo, hi, source)
            return DOWN, None, False, [0] * TOWER_SLOTS
        testing = self.prbs.input_events_test(lane.index, release)

        def counted():
            if testing is None:
                self.fail(f"{source}: a LINK_TEST write falls where the lane's counters move")
            elif not testing:
                # a write taken after this release is only known later
                self.prbs.lane_events.append((lane.index, release, source))
            return not testing

        # alignment
        if bx == 0:
            age = self.anchor_age(lane.index, release)
            if age is None or not ANCHOR_AGE_MIN <= age <= ANCHOR_AGE_MAX:
                lane.out_of_window = True
                if not masked and counted():
                    self.set_sticky(ERR_WINDOW, lo, hi, source)
                if lane.state == UP and not masked and counted():
                    self.set_sticky(ERR_LINK_DOWN, lo, hi, source)
                lane.state, lane.good, lane.bad = DOWN, 0, 0
            else:
                lane.out_of_window = False
                if lane.state == DOWN or lane.offset != age:
                    lane.offset = age
                    lane.state, lane.good, lane.bad = ALIGNING, 0, 0

        state = lane.state
        lane.payload = None
        if state == DOWN:
            lane.payload = self._spy_down_words(lane, release)
            self.touch(key, before ^ lane.status_word(), 0, lo, hi, source)
            return state, None, False, [0] * TOWER_SLOTS

        # classification
        first = release - lane.offset
        tenth = first + FRAME_WORDS - 1
        words = [int(w) for w in self.data[first:tenth + 1, lane.index]]
        if not self.trailer[tenth, lane.index]:
            cls = FRAMING
        elif self.rx_class[tenth, lane.index] == RX_CRC:
            cls = CRC
        elif self.rx_class[tenth, lane.index] == RX_ID:
            cls = LINK_ID
        elif words[0] & 0xFFF != bx:
            cls = BX
        else:
            cls = GOOD
        valid = state == UP and cls == GOOD and not masked
        lane.payload = words[1:FRAME_WORDS - 1]

        # counters and sticky errors
        event = 0
        if cls != GOOD:
            field_of = {CRC: ("crc", 4, 0xFF, ERR_CRC), BX: ("bx", 12, 0xFF, ERR_BX),
                        FRAMING: ("framing", 20, 0xFF, ERR_FRAMING),
                        LINK_ID: ("link_id", 28, 0xF, ERR_LINK_ID)}
            name, lsb, top, bit = field_of[cls]
            if counted():
                setattr(lane, name, min(getattr(lane, name) + 1, top))
                event = top << lsb
                if not masked:
                    self.set_sticky(bit, lo, hi, source)

        # state update
        if state == ALIGNING:
            if cls != GOOD:
                lane.state, lane.good, lane.bad = DOWN, 0, 0
            else:
                lane.good += 1
                if lane.good == ALIGN_GOOD_FRAMES:
                    lane.state, lane.bad = UP, 0
        elif state == UP:
            if cls == BX:
                lane.state, lane.good, lane.bad = DOWN, 0, 0
            elif cls != GOOD:
                lane.bad += 1
                if lane.bad == DOWN_BAD_FRAMES:
                    lane.state, lane.good, lane.bad = DOWN, 0, 0
            else:
                lane.bad = 0
            if lane.state == DOWN and not masked and counted():
                self.set_sticky(ERR_LINK_DOWN, lo, hi, source)

        self.touch(key, before ^ lane.status_word(), event, lo, hi, source)
        slots = payload_slots(words) if valid else [0] * TOWER_SLOTS
        return state, cls, valid, slots

    # SPY AND PLAYBACK

    def _spy_reset(self):
        self.spy_arm = False
        self.spy_play = False
        self.spy_done = False
        self.spy_started = False      # the armed capture has stored its first crossing
        self.spy_next = 0             # RAM crossing of the next crossing captured or played
        self.spy_busy_until = None    # BUSY stays 1 through this cycle
        self.spy_write = None         # SPY_CTRL write not yet followed by a release
        self.spy_last = None          # release of the last crossing captured or played
        self.spy_last_release = None

    def _spy_busy(self):
        late = self.spy_busy_until is not None and self.cycle <= self.spy_busy_until
        return self.spy_arm or self.spy_play or late

    def _spy_control_value(self):
        return (int(self.spy_arm) | int(self.spy_play) << 1 | int(self.spy_done) << 2
                | int(self._spy_busy()) << 3)

    def _spy_control(self, data, lo, hi, source):
        arm, play = bool(data & SPY_ARM), bool(data & SPY_PLAYBACK)
        if (arm and play) or (arm and self.spy_play) or (play and self.spy_arm):
            return SLVERR
        if arm == self.spy_arm and play == self.spy_play:
            return OKAY

        # The write acts from the second edge after its handshake.
        lo, hi = lo + SPY_CTRL_DELAY, hi + SPY_CTRL_DELAY
        last = self.spy_last_release
        if last is not None and last >= lo - SPY_GUARD:
            self.fail(f"SPY_CTRL {source} acts in [{lo}, {hi}], too close to the release at {last}")
        self.spy_write = (lo, hi)
        if arm and not self.spy_arm:
            self.spy_arm, self.spy_started, self.spy_done = True, False, False
        elif play and not self.spy_play:
            self.spy_play, self.spy_next = True, 0
        else:
            # cancel or stop: BUSY holds until the last crossing is stored or played
            self.spy_arm = self.spy_play = False
            if self.spy_last is not None:
                self.spy_busy_until = self.spy_last + SPY_LAST_CYCLE
            end = max(hi, self.spy_busy_until or hi) + SPY_GUARD
            self.touch(REG_SPY_CTRL, SPY_BUSY, 0, lo, end, f"spy idle after {source}")
            self.touch(WIN_SPY, 1, 0, lo, end, f"spy idle after {source}")
        return OKAY

    def _spy_window_access(self, addr, interval, source):
        win = self._window(addr)
        if win is not None and win[0] == "spy":
            self.reads.append((WIN_SPY, 1, interval[0], interval[1], source))

    def _spy_refused(self, index, interval, source):
        self.reads.append((WIN_SPY, 1, interval[0], interval[1], source))
        return self._spy_busy()

    def _spy_store(self, index, data):
        word = index % SPY_WORDS
        if word >= SPY_VALID_WORD:
            data &= self._spy_valid_bits(word)
        self.spy[index] = data
        self.spy_stored.pop(index // SPY_WORDS, None)

    def _spy_valid_bits(self, word):
        links = self.cfg.num_links - 32 * (word - SPY_VALID_WORD)
        return (1 << min(max(links, 0), 32)) - 1

    def _spy_release(self, xing, slots_by_link):
        """Captures the crossing or replaces its payload and validity; returns the slots used."""
        cycle = xing.release
        if self.spy_write is not None:
            if cycle <= self.spy_write[1] + SPY_GUARD:
                self.fail(f"release at {cycle} too close to the SPY_CTRL write acting in "
                          f"[{self.spy_write[0]}, {self.spy_write[1]}]")
            self.spy_write = None
        self.spy_last_release = cycle
        if self.spy_arm:
            if not self.spy_started:
                self.spy_started, self.spy_next = True, 0
            self._spy_capture(xing)
        elif self.spy_play:
            slots_by_link = self._spy_playback(xing)
        return slots_by_link

    def _spy_down_words(self, lane, release):
        """Payload words that a DOWN lane releases from its read pointer."""
        # A lane that has not aligned since reset reads at its write pointer, the oldest
        # entry. Entries written before the reset was released inside are unknown.
        first = release - (ANCHOR_AGE_MAX if lane.offset is None else lane.offset)
        if first + 1 < self.reset_release + RESET_INSIDE:
            return None
        return [int(w) for w in self.data[first + 1:first + FRAME_WORDS - 1, lane.index]]

    def _spy_captured_word(self, xing, link, word):
        payload = xing.lane_payload[link]
        return None if payload is None else payload[word]

    def _spy_capture(self, xing):
        cfg = self.cfg
        slot = self.spy_next
        base = SPY_WORDS * slot
        for link in range(cfg.num_links):
            for word in range(8):
                self.spy[base + 8 * link + word] = self._spy_captured_word(xing, link, word)
        mask = xing.link_valid_mask
        self.spy[base + SPY_VALID_WORD] = mask & 0xFFFFFFFF
        self.spy[base + SPY_VALID_WORD + 1] = mask >> 32
        self.spy_stored[slot] = xing.release
        self.spy_last = xing.release
        xing.spy_slot = slot
        self.spy_next += 1
        if self.spy_next == SPY_CROSSINGS:
            self.spy_arm, self.spy_done = False, True
            self.spy_busy_until = xing.release + SPY_LAST_CYCLE
            lo, hi = xing.release, self.spy_busy_until + SPY_GUARD
            self.touch(REG_SPY_CTRL, SPY_ARM | SPY_DONE | SPY_BUSY, 0, lo, hi, "capture done")
            self.touch(WIN_SPY, 1, 0, lo, hi, "capture done")

    def _spy_playback(self, xing):
        cfg = self.cfg
        slot = self.spy_next % SPY_CROSSINGS
        self.spy_next += 1
        self.spy_last = xing.release
        base = SPY_WORDS * slot
        xing.playback_slot = slot
        low, high = self.spy.get(base + SPY_VALID_WORD), self.spy.get(base + SPY_VALID_WORD + 1)
        if low is None or high is None:
            self.fail(f"playback at {xing.release} reads RAM crossing {slot} with unknown validity")
            low = high = 0
        mask = low | high << 32
        xing.lane_valid = [bool(mask >> link & 1) for link in range(cfg.num_links)]
        slots_by_link = []
        for link in range(cfg.num_links):
            words = [self.spy.get(base + 8 * link + word) for word in range(8)]
            if not xing.lane_valid[link]:
                words = [0] * 8
            elif None in words:
                self.fail(f"playback at {xing.release} reads unknown words of link {link} "
                          f"in RAM crossing {slot}")
                words = [0 if w is None else w for w in words]
            slots_by_link.append(payload_slots([0] + words))
        return slots_by_link

    def _release_due(self, cycle):
        if not self.locked or (self.drop_at is not None and cycle >= self.drop_at):
            return False
        return cycle == self.t0 + self.latency + CYCLES_PER_BX * self.next_number

    def _spy_drop_partial(self, cycle):
        """A reset may leave the slots of the crossings released from cycle - 10 to cycle
        partly written, so their words become unknown."""
        slots = [slot for slot, release in self.spy_stored.items()
                 if release >= cycle - SPY_LAST_CYCLE]
        # The crossing due in the reset cycle is never released here, but its slot counts.
        if self.spy_arm and self._release_due(cycle):
            slots.append(self.spy_next if self.spy_started else 0)
        for slot in slots:
            for index in range(SPY_WORDS * slot, SPY_WORDS * (slot + 1)):
                self.spy.pop(index, None)
            self.spy_stored.pop(slot, None)
        self.spy_cuts.append((cycle, sorted(slots)))

    # AXI4-LITE SLAVE

    def _axi(self, cycle):
        ops = self.stim.axi
        if self.axi_wait is not None:
            self._poll_check(cycle)
            return
        while self.axi_index < len(ops):
            op = ops[self.axi_index]
            start_lo = max(op.cycle, self.axi_prev_end[0])
            start_hi = max(op.cycle, self.axi_prev_end[1])
            if start_lo > cycle:
                return
            # A command queued during reset is taken once ready rises.
            start_lo = cycle
            start_hi = max(start_hi, cycle)
            op.start = (start_lo, start_hi)
            window = self._is_window(op.addr & ADDR_MASK)
            done = AXI_WIN_DONE if window else AXI_REG_DONE
            if op.addr & ADDR_MASK == REG_SPY_CTRL:
                done = AXI_SPY_CTRL_DONE
            if op.within is not None:
                done = op.within
            if window and start_hi < self.reset_release + INIT_MAX_CYCLES:
                start_hi = self.reset_release + INIT_MAX_CYCLES
            if op.kind == "P":
                self.axi_wait = op
                self._poll_check(cycle)
                return
            idle = self.reset_release + RESET_INSIDE
            op.handshake = (max(start_lo, idle) + AXI_READY, max(start_hi, idle) + AXI_READY)
            if op.taken_at is not None and op.handshake != (op.taken_at, op.taken_at):
                self.fail(f"{op.kind} {op.addr:#x} at {op.cycle}: case needs the handshake in "
                          f"{op.taken_at}, model gives {op.handshake[0]}..{op.handshake[1]}")
            if op.kind == "W":
                resp = self._write(op, cycle, op.handshake)
            else:
                resp = self._read(op, cycle, op.handshake)
            if op.resp is not None and op.resp != resp:
                self.fail(f"{op.kind} {op.addr:#x} at {op.cycle}: case expects resp {op.resp}, "
                          f"model gives {resp}")
            op.resp = resp
            op.end = (start_lo + 2, start_hi + done)
            if self.lut_errors.accesses and self.lut_errors.accesses[-1][0] is op:
                response = WRITE_RESPONSE if op.kind == "W" else READ_RESPONSE
                op.end = (op.handshake[0] + WINDOW_ARRIVAL + response, op.end[1])
            self.axi_prev_end = (op.end[0] + 1, op.end[1] + 1)
            self.axi_index += 1

    def _poll_check(self, cycle):
        op = self.axi_wait
        value, resp = self._read_value(op.addr & ADDR_MASK)
        if resp != OKAY or (value & op.mask) != (op.data & op.mask):
            return
        key = op.addr & ADDR_MASK
        lo, hi = cycle, cycle
        for t in reversed(self.touches):
            if t.key == key and t.changed & op.mask:
                lo, hi = t.lo, t.hi
                break
        op.end = (max(op.start[0], lo) + 2, max(op.start[1], hi) + AXI_REG_DONE)
        if op.tries is None:
            op.tries = op.end[1] - op.start[0] + 20
        self.axi_prev_end = (op.end[0] + 1, op.end[1] + 1)
        self.axi_wait = None
        self.axi_index += 1

    def _sum_coef_row(self, addr):
        row = (addr - REG_SUM_COEF) // 4
        if addr & 3 or not 0 <= row < self.cfg.core_rows:
            return None
        return row

    def _is_window(self, addr):
        return WIN_CAL_SHADOW <= addr < WIN_SPY + 0x20000 and not (
            0x09000 <= addr < WIN_EG_SHAPE_SHADOW or WIN_JET_ACTIVE + 0x1000 <= addr < WIN_SPY)

    def _window(self, addr):
        """Returns (kind, bank or None, index) for a mapped window address, else None."""
        cfg = self.cfg
        if addr & 3:
            return None
        shadow = 1 - self.active_bank
        active = self.active_bank
        for base, kind, bank in ((WIN_CAL_SHADOW, "cal", shadow), (WIN_CAL_ACTIVE, "cal", active)):
            if base <= addr < base + 4 * cfg.cal_words:
                return kind, bank, (addr - base) // 4, base == WIN_CAL_ACTIVE
        for base, bank in ((WIN_ISO_SHADOW, shadow), (WIN_ISO_ACTIVE, active)):
            if base <= addr < base + 4 * cfg.iso_words:
                return "iso", bank, (addr - base) // 4, base == WIN_ISO_ACTIVE
        for base, bank in ((WIN_PU_SHADOW, shadow), (WIN_PU_ACTIVE, active)):
            index = (addr - base) // 4
            if base <= addr < base + 4 * 32 * 8 and index % 32 < cfg.pileup_bins:
                if not cfg.has_pileup:
                    return None
                return "pu", bank, index, base == WIN_PU_ACTIVE
        for base, bank in ((WIN_EG_SHAPE_SHADOW, shadow), (WIN_EG_SHAPE_ACTIVE, active)):
            if base <= addr < base + 4 * cfg.eg_shape_words:
                return "shape", bank, (addr - base) // 4, base == WIN_EG_SHAPE_ACTIVE
        for base, bank in ((WIN_EG_HOE_SHADOW, shadow), (WIN_EG_HOE_ACTIVE, active)):
            if base <= addr < base + 4 * cfg.eg_hoe_words:
                return "hoe", bank, (addr - base) // 4, base == WIN_EG_HOE_ACTIVE
        for base, bank in ((WIN_JET_SHADOW, shadow), (WIN_JET_ACTIVE, active)):
            if base <= addr < base + 4 * cfg.jet_words:
                return "jet", bank, (addr - base) // 4, base == WIN_JET_ACTIVE
        if WIN_SPY <= addr < WIN_SPY + 4 * SPY_WORDS * SPY_CROSSINGS:
            index = (addr - WIN_SPY) // 4
            word = index % SPY_WORDS
            if cfg.has_spy and (word < 8 * cfg.num_links or word - SPY_VALID_WORD in (0, 1)):
                return "spy", None, index, False
        return None

    def _read_value(self, addr):
        cfg = self.cfg
        regs = self.regs
        shadow = 1 - self.active_bank
        simple = {
            REG_ID: ID_VALUE,
            REG_CAPS: caps_value(cfg),
            REG_CTRL: 0,
            REG_STATUS: int(self.locked) | int(self.running) << 1,
            REG_ORBIT_LEN: regs[REG_ORBIT_LEN],
            REG_RELEASE_LAT: regs[REG_RELEASE_LAT],
            REG_SEED_THR: self.seed_thr[shadow],
            REG_NTT_THR: self.ntt_thr[shadow],
            REG_EG_THR: self.eg_thr[shadow],
            REG_LINK_MASK0: self.link_mask[shadow] & 0xFFFFFFFF,
            REG_LINK_MASK1: self.link_mask[shadow] >> 32 & 0xF,
            REG_ORBIT_COUNT: self.orbit_count & 0xFFFFFFFF,
            REG_ERR_STICKY: regs[REG_ERR_STICKY],
            REG_IRQ_ENABLE: regs[REG_IRQ_ENABLE],
            REG_LUT_STATUS: (int(self.init_done) | int(self.commit_pending) << 1
                             | self.active_bank << 2),
            REG_LUT_COMMIT: regs[REG_LUT_COMMIT],
            REG_LUT_ERR_COUNT: 0,
            REG_LUT_ERR_CAPTURE: 0,
            REG_DROP_COUNT: self.presort_drops | self.sort_drops << 16,
            REG_EG_DROP_COUNT: self.eg_drops,
            REG_JET_THR: self.jet_thr[shadow],
            REG_JET_DROP_COUNT: self.jet_drops,
            REG_SUM_THR: self.sum_thr[shadow],
            REG_HT_THR: self.ht_thr[shadow],
            REG_REGION_ID: regs[REG_REGION_ID],
            REG_EXCH_ID: regs[REG_EXCH_ID],
            REG_EXCH_MASK: regs[REG_EXCH_MASK],
            REG_DITAU_THR: self.ditau_thr[shadow],
            REG_DITAU_WP: self.ditau_wp[shadow],
            REG_DITAU_DR2: self.ditau_dr2[shadow],
        }
        if addr in simple:
            return simple[addr], OKAY
        value = self.readout.read_value(addr)
        if value is not None:
            return value, OKAY
        row = self._sum_coef_row(addr)
        if row is not None:
            return self.sum_coef[shadow][row], OKAY
        if addr == REG_SPY_CTRL and cfg.has_spy:
            return self._spy_control_value(), OKAY
        if REG_LINK_STATUS <= addr < REG_LINK_STATUS + 4 * cfg.num_links and not addr & 3:
            return self.lanes[(addr - REG_LINK_STATUS) // 4].status_word(), OKAY
        lane = self._exch_lane(addr)
        if lane is not None:
            if addr & 4:
                return lane.count_word(), OKAY
            return lane.status_word(), OKAY
        win = self._window(addr)
        if win is None:
            return 0, SLVERR
        kind, bank, index, _ = win
        if kind == "cal":
            return int(self.cal[bank][index]), OKAY
        if kind == "iso":
            return int(self.iso[bank][index]), OKAY
        if kind == "pu":
            return int(self.pileup[bank][index // 32, index % 32]), OKAY
        if kind == "shape":
            return int(self.shape[bank][index]), OKAY
        if kind == "hoe":
            return int(self.hoe[bank][index]), OKAY
        if kind == "jet":
            return int(self.jet[bank][index]), OKAY
        if self._spy_busy():
            return 0, SLVERR
        return self.spy.get(index), OKAY

    def _read(self, op, cycle, interval):
        addr = op.addr & ADDR_MASK
        if addr in (REG_LUT_ERR_COUNT, REG_LUT_ERR_CAPTURE):
            return self._read_lut_errors(op, addr, interval)
        tested = self.prbs.read(op, addr, *interval)
        if tested is not None and self.prbs.lane_key(addr) is not None:
            return tested[1]
        value, resp = self._read_value(addr) if tested is None else tested
        win = self._window(addr) if resp == OKAY else None
        if win is not None:
            self.lut_errors.window_reads.append((interval, op.cycle))
        if win is not None and win[0] in KIND_OF:
            self.lut_errors.accesses.append((op, KIND_OF[win[0]], win[1], win[2], False))
        if win is not None and win[0] in KIND_OF:
            if not self.lut_errors.window_read(win[0], win[1], win[2], interval[0]):
                value, resp = 0, SLVERR
        if resp != OKAY:
            op.mask = 0
            value = 0
        elif value is None:
            op.mask = 0
            value = 0
        if op.expect_data is not None and (op.expect_data & op.mask) != (value & op.mask):
            self.fail(f"R {addr:#x} at {op.cycle}: case expects {op.expect_data:#010x}, "
                      f"model gives {value:#010x}")
        op.data = value & op.mask
        op.seen = value
        if addr == REG_SPY_CTRL:
            interval = (interval[0] + SPY_CTRL_DELAY, interval[1] + SPY_CTRL_DELAY)
        self._spy_window_access(addr, interval, f"read at {op.cycle}")
        self.reads.append((addr, op.mask, interval[0], interval[1], f"read at {op.cycle}"))
        return resp

    def _write(self, op, cycle, interval):
        cfg = self.cfg
        addr = op.addr & ADDR_MASK
        data = op.data & 0xFFFFFFFF
        regs = self.regs
        lo, hi = interval
        shadow = 1 - self.active_bank
        source = f"write at {op.cycle}"

        def clear(key, bits):
            self.touch(key, 0, bits, lo, hi, source + " (clear)")

        if addr in (REG_ID, REG_CAPS, REG_STATUS, REG_ORBIT_COUNT, REG_LUT_STATUS):
            return SLVERR
        if addr == REG_CTRL:
            if data & 1:
                self._relock(lo, hi)
            return OKAY
        if addr == REG_ORBIT_LEN:
            if not ORBIT_LEN_MIN <= data <= ORBIT_LEN_MAX:
                return SLVERR
            regs[addr] = data
            self.touch(addr, 0, 0xFFF, lo, hi, source)
            return OKAY
        if addr == REG_RELEASE_LAT:
            regs[addr] = data & 0x3FF
            self.touch(addr, 0, 0x3FF, lo, hi, source)
            return OKAY
        row = self._sum_coef_row(addr)
        if row is not None:
            if self._pending(lo, hi, source):
                return SLVERR
            self.sum_coef[shadow][row] = data
            return OKAY
        if addr in (REG_REGION_ID, REG_EXCH_ID, REG_EXCH_MASK):
            bits = {REG_REGION_ID: REGION_ID_MASK, REG_EXCH_ID: REGION_ID_MASK * 0x101,
                    REG_EXCH_MASK: (1 << NUM_EXCH_LANES) - 1}[addr]
            regs[addr] = data & bits
            self.touch(addr, 0, bits, lo, hi, source)
            if addr != REG_EXCH_ID:
                self.tag_writes.append((addr, data & bits, lo, hi, source))
            return OKAY
        if addr in (REG_DITAU_THR, REG_DITAU_WP, REG_DITAU_DR2):
            if self._pending(lo, hi, source):
                return SLVERR
            if addr == REG_DITAU_THR:
                self.ditau_thr[shadow] = data & DITAU_THR_MASK
            elif addr == REG_DITAU_WP:
                self.ditau_wp[shadow] = data & DITAU_WP_MASK
            else:
                self.ditau_dr2[shadow] = data & DITAU_DR2_MASK
            return OKAY
        if addr in (REG_SEED_THR, REG_NTT_THR, REG_EG_THR, REG_JET_THR, REG_SUM_THR, REG_HT_THR,
                    REG_LINK_MASK0, REG_LINK_MASK1):
            if self._pending(lo, hi, source):
                return SLVERR
            if addr == REG_SEED_THR:
                self.seed_thr[shadow] = data & 0x1FF
            elif addr == REG_EG_THR:
                self.eg_thr[shadow] = data & 0x1FF
            elif addr == REG_JET_THR:
                self.jet_thr[shadow] = data & 0x1FF
            elif addr == REG_SUM_THR:
                self.sum_thr[shadow] = data & 0x1FF
            elif addr == REG_HT_THR:
                self.ht_thr[shadow] = data & 0x1FFF
            elif addr == REG_NTT_THR:
                self.ntt_thr[shadow] = data & 0x1FF
            elif addr == REG_LINK_MASK0:
                self.link_mask[shadow] = self.link_mask[shadow] & ~0xFFFFFFFF | data
            else:
                self.link_mask[shadow] = self.link_mask[shadow] & 0xFFFFFFFF | (data & 0xF) << 32
            return OKAY
        if addr == REG_ERR_STICKY:
            self.lut_errors.clear_sticky(lo, hi, data)
            regs[addr] &= ~data
            clear(addr, data & ERR_MASK)
            return OKAY
        if addr == REG_IRQ_ENABLE:
            regs[addr] = data & ERR_MASK
            return OKAY
        if addr == REG_LUT_COMMIT:
            if self._pending(lo, hi, source):
                return SLVERR
            regs[addr] = data
            self.commit_request = True
            self.commit_pending = True
            self.touch(addr, 0, 0xFFFFFFFF, lo, hi, source)
            return OKAY
        if addr == REG_LUT_ERR_COUNT:
            self.lut_errors.clear_count(lo, hi)
            return OKAY
        if addr == REG_LUT_ERR_CAPTURE:
            self.lut_errors.clear_capture(lo, hi)
            return OKAY
        if addr == REG_DROP_COUNT:
            self.presort_drops = self.sort_drops = 0
            clear(addr, 0xFFFFFFFF)
            return OKAY
        if addr == REG_EG_DROP_COUNT:
            self.eg_drops = 0
            clear(addr, 0xFFFF)
            return OKAY
        if addr == REG_JET_DROP_COUNT:
            self.jet_drops = 0
            clear(addr, 0xFFFF)
            return OKAY
        if addr == REG_SPY_CTRL and cfg.has_spy:
            return self._spy_control(data, lo, hi, source)
        if REG_READOUT_CTRL <= addr <= REG_READOUT_ECC_COUNT and not addr & 3:
            return self.readout.write(addr, data, lo, hi, source)
        if REG_LINK_STATUS <= addr < REG_LINK_STATUS + 4 * cfg.num_links and not addr & 3:
            lane = self.lanes[(addr - REG_LINK_STATUS) // 4]
            lane.crc = lane.bx = lane.framing = lane.link_id = 0
            clear(addr, 0xFFFFFFF0)
            return OKAY
        resp = self.prbs.write(addr, data, lo, hi, source)
        if resp is not None:
            return resp
        lane = self._exch_lane(addr)
        if lane is not None:
            if addr & 4:
                lane.clear_count()
                clear(addr, 0xFFFFFFFF)
            else:
                lane.clear_status()
                clear(addr, 0xFFFFFF00)
            return OKAY
        win = self._window(addr)
        if win is None:
            return SLVERR
        kind, bank, index, active = win
        if active:
            return SLVERR
        if kind == "spy":
            if self._spy_refused(index, interval, source):
                return SLVERR
            self._spy_store(index, data)
            return OKAY
        if self._pending(lo, hi, source):
            return SLVERR
        if kind == "cal":
            self.cal[bank][index] = data & 0x3FF
        elif kind == "iso":
            self.iso[bank][index] = data & 0x3FFFF
        elif kind == "shape":
            self.shape[bank][index] = data
        elif kind == "hoe":
            self.hoe[bank][index] = data & 0xFFFF
        elif kind == "jet":
            self.jet[bank][index] = data & 0xFFFFF
        else:
            self.pileup[bank][index // 32, index % 32] = data & 0xFF
        self.lut_errors.window_write(op, kind, bank, index)
        return OKAY

    def _exch_lane(self, addr):
        index = (addr - REG_EXCH_STATUS) // 8
        if addr & 3 or not 0 <= index < NUM_EXCH_LANES:
            return None
        return self.exch_lanes[index]

    def _pending(self, lo, hi, source):
        """Commit pending for a write taken in [lo, hi], which must not meet its end."""
        if self.commit_pending and self.commit_clear_at is not None and self.commit_clear_at <= hi + 1:
            self.fail(f"{source} in [{lo}, {hi}] meets the end of the commit at {self.commit_clear_at}")
        return self.commit_pending

    def _read_lut_errors(self, op, addr, interval):
        # Counts and capture depend on events up to the end of the read, so they are
        # settled once the run is over.
        self.lut_errors.defer_read(op, addr, interval)
        return OKAY

    def _relock(self, lo, hi):
        if self.drop_at is not None:
            self.fail(f"relock write in [{lo}, {hi}] while the relock at {self.drop_at} is pending")
            return
        acts = (lo + RELOCK_ACTS, hi + RELOCK_ACTS)

        # While unlocked only the lanes go DOWN.
        if not self.locked:
            if any(lo - 2 <= c <= hi + 3 for c in self.stim.bc0):
                self.fail(f"relock write in [{lo}, {hi}] meets bc0_i while unlocked")
            judged = self._judged_beside(acts)
            if judged is not None:
                self.fail(f"relock write in [{lo}, {hi}] meets the exchange judgement at {judged}")
            self.drop_from, self.drop_at = acts
            return

        # Before the first release the lock drops as the write acts, and busy_o shows
        # the cycle, so the handshake must be known.
        first = self.t0 + self.latency
        if first >= acts[1]:
            if lo != hi:
                self.fail(f"relock write in [{lo}, {hi}] drops the lock in an open cycle")
            self.drop_from, self.drop_at = acts
            return
        numbers = {(t - 1 - first) // CYCLES_PER_BX for t in acts}
        if len(numbers) != 1 or acts[0] <= first:
            self.fail(f"relock write in [{lo}, {hi}] does not fall inside one crossing")
            return
        self.drop_at = self.drop_from = first + CYCLES_PER_BX * (numbers.pop() + 1)

    def _judged_beside(self, acts):
        """Judgement cycle of a crossing whose lane results could depend on whether it comes
        before or after an unlocked relock acting in acts. A lane that is DOWN and meets no
        BX 0 frame until then stays DOWN either way."""
        live = any(lane.state != exchange.DOWN for lane in self.exch_lanes)
        for xing in self.exch_pending:
            if xing.bx == 0:
                live = live or any(
                    exchange.frame_start(self.exch_valid, self.exch_sof, lane, xing.release)
                    is not None for lane in range(NUM_EXCH_LANES))
            judged = xing.release + EXCH_JUDGED
            if live and acts[0] <= judged <= acts[1] + 1:
                return judged
        return None

    # RACES BETWEEN AXI AND HARDWARE

    def _check_races(self):
        by_key = {}
        for t in self.touches:
            by_key.setdefault(t.key, []).append(t)
        for key, mask, lo, hi, source in self.reads:
            for t in by_key.get(key, []):
                clearing = t.source.endswith("(clear)") or t.source.startswith("write")
                if clearing:
                    continue
                if t.changed & mask and t.lo <= hi and t.hi >= lo:
                    self.fail(f"{source} of {key:#x} races {t.source} ({t.lo}..{t.hi}); "
                              f"bits {t.changed & mask:#x}")
        for t in self.touches:
            if not t.source.endswith("(clear)"):
                continue
            for other in by_key.get(t.key, []):
                if other is t or other.source.endswith("(clear)"):
                    continue
                if other.event & t.event and other.lo <= t.hi and other.hi >= t.lo:
                    self.fail(f"{t.source} of {t.key:#x} races {other.source}")
        for key, lo, hi, source in self.hw_reads:
            for t in by_key.get(key, []):
                if t.source.startswith("write") and t.lo <= hi and t.hi >= lo:
                    self.fail(f"{t.source} of {key:#x} races {source} ({lo}..{hi})")
