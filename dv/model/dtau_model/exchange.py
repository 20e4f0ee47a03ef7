from dataclasses import dataclass, field
from types import SimpleNamespace

import numpy as np

from . import algorithm, ditau
from .config import *  # noqa: F401,F403
from .frames import crc32_words, frame_header, output_frames

DOWN, ALIGNING, UP = 0, 1, 2

# FRAME CLASSES
GOOD = 0
WINDOW = 1
FRAMING = 2
CRC = 3
ID = 4
BX = 5
PLAYBACK = 6
BANK = 7
CLASS_NAMES = ("good", "window", "framing", "crc", "id", "bx", "playback", "bank")
BAD_CLASSES = (WINDOW, FRAMING, CRC, ID, BX)

# Register field and sticky bit of each counted class
STATUS_FIELDS = {CRC: 8, FRAMING: 16, WINDOW: 24}
COUNT_FIELDS = {ID: 0, BX: 8, PLAYBACK: 16, BANK: 24}
STICKY_OF = {CRC: ERR_EXCH_CRC, FRAMING: ERR_EXCH_FRAMING, ID: ERR_EXCH_ID, BX: ERR_EXCH_BX,
             WINDOW: ERR_EXCH_WINDOW, PLAYBACK: ERR_EXCH_UNUSABLE, BANK: ERR_EXCH_UNUSABLE}
COUNT_MAX = 0xFF
STATUS_WORD = 5               # first word of the di-tau frame that needs the lanes

# Expected link index of lanes 0 to 3 and the EXCH_ID field they compare with
LANE_LINK = (0, 1, 0, 1)
LANE_SIDE = ("below", "below", "above", "above")
SIDE_LANES = {"below": (0, 1), "above": (2, 3)}


def status_reg(lane):
    return REG_EXCH_STATUS + 8 * lane


def count_reg(lane):
    return REG_EXCH_COUNT + 8 * lane


def expected_id(exch_id, lane):
    return exch_id >> (8 if lane >= 2 else 0) & REGION_ID_MASK


@dataclass
class ExchLane:
    index: int
    state: int = DOWN
    good: int = 0
    bad: int = 0
    last_cls: int = GOOD
    counts: dict = field(default_factory=lambda: {cls: 0 for cls in range(1, 8)})

    def status_word(self):
        word = self.state | self.last_cls << 4
        for cls, lsb in STATUS_FIELDS.items():
            word |= self.counts[cls] << lsb
        return word

    def count_word(self):
        word = 0
        for cls, lsb in COUNT_FIELDS.items():
            word |= self.counts[cls] << lsb
        return word

    def clear_status(self):
        for cls in STATUS_FIELDS:
            self.counts[cls] = 0

    def clear_count(self):
        for cls in COUNT_FIELDS:
            self.counts[cls] = 0

    def drop(self):
        self.state, self.good, self.bad = DOWN, 0, 0


@dataclass
class LaneResult:
    cls: int
    state: int                # after step 1
    used: bool
    words: list               # the ten pin words from word 0 on, None without a window hit
    start: int = None         # pin cycle of word 0

    @property
    def status_bits(self):
        return int(self.used) | self.state << 1 | self.cls << 3


def frame_start(valid, sof, lane, release):
    """Last cycle of the window with valid and sof, or None."""
    start = None
    for cycle in range(release + EXCH_WINDOW_FIRST, release + EXCH_WINDOW_LAST + 1):
        if valid[cycle, lane] and sof[cycle, lane]:
            start = cycle
    return start


def classify(data, valid, sof, lane, release, bx, bank, exch_id):
    """Class of the frame of the crossing released at release on one lane, and its words."""
    start = frame_start(valid, sof, lane, release)
    if start is None:
        return WINDOW, None, None
    span = range(start, start + FRAME_WORDS)
    words = [int(data[cycle, lane]) for cycle in span]
    if any(not valid[cycle, lane] or sof[cycle, lane] for cycle in span[1:]):
        return FRAMING, words, start
    if crc32_words(words[:FRAME_WORDS - 1]) != words[FRAME_WORDS - 1]:
        return CRC, words, start
    header = words[0]
    if (header >> KIND_LSB & KIND_MASK != KIND_TAU or header >> 13 & 1 != LANE_LINK[lane]
            or header >> REGION_ID_LSB & REGION_ID_MASK != expected_id(exch_id, lane)):
        return ID, words, start
    if header & 0xFFF != bx or header >> 12 & 1 != int(bx == 0):
        return BX, words, start
    if header >> PLAYBACK_BIT & 1:
        return PLAYBACK, words, start
    if header >> 19 & 1 != bank:
        return BANK, words, start
    return GOOD, words, start


def lane_step(lane, cls, bx, masked, playback):
    """Steps 1, 3 and 4 of the lane state rules for one crossing.

    Returns the state after step 1, whether the lane is used, whether the frame is counted
    and whether the lane left UP for DOWN.
    """
    if bx == 0 and lane.state == DOWN and cls != WINDOW:
        lane.state, lane.good, lane.bad = ALIGNING, 0, 0
    state = lane.state
    used = state == UP and cls == GOOD and not masked and not playback
    counted = state in (ALIGNING, UP)

    if state == ALIGNING:
        if cls in BAD_CLASSES:
            lane.drop()
        elif cls == GOOD:
            lane.good += 1
            if lane.good == ALIGN_GOOD_FRAMES:
                lane.state, lane.bad = UP, 0
    elif state == UP:
        if cls == BX:
            lane.drop()
        elif cls in BAD_CLASSES:
            lane.bad += 1
            if lane.bad == DOWN_BAD_FRAMES:
                lane.drop()
        elif cls == GOOD:
            lane.bad = 0
    lane.last_cls = cls
    if counted and cls != GOOD:
        lane.counts[cls] = min(lane.counts[cls] + 1, COUNT_MAX)
    return state, used, counted, state == UP and lane.state == DOWN


def lane_taus(cfg, result):
    """Words 2 .. 1 + NumOut/2 of a lane's frame, zero where no frame was found."""
    pairs = cfg.num_out // 2
    if result.words is None:
        return [0] * pairs
    return result.words[2:2 + pairs]


def own_taus(cfg, xing):
    pairs = cfg.num_out // 2
    return xing.frames[0][2:2 + pairs] + xing.frames[1][2:2 + pairs]


def ditau_frame(cfg, xing, results, pair):
    """Link 7 frame of a crossing from its lane results and its best pair."""
    mask = xing.link_valid_mask
    overflow = xing.result.presort_overflow > 0 or xing.result.sort_overflow > 0
    status = 0
    for lane, result in enumerate(results):
        status |= result.status_bits << 8 * lane
    words = [frame_header(cfg, xing, 0, overflow, KIND_DITAU), mask & 0xFFFFFFFF, 0, 0, 0,
             status, pair.lead, pair.sub, pair.summary]
    words.append(crc32_words(words))
    return words


def ditau_fields(words):
    """Status, legs and summary of a link 7 frame, for case checks."""
    status = words[5]
    lanes = []
    for lane in range(NUM_EXCH_LANES):
        bits = status >> 8 * lane & 0xFF
        lanes.append(dict(used=bits & 1, state=bits >> 1 & 3, cls=bits >> 3 & 7, zero=bits >> 6))
    return dict(lanes=lanes, lead=words[6], sub=words[7], count=words[8] & 0x1FF,
                dr2=words[8] >> 16 & 0x7FF, summary_zero=words[8] & ~(0x1FF | 0x7FF << 16),
                kind=words[0] >> KIND_LSB & KIND_MASK, padding=words[2:5])



# NEIGHBOUR FRAMES

FAULTS = {"crc", "gap", "early_sof", "kind", "link", "region", "bx", "bc0", "playback", "bank",
          "early", "late", "missing"}
MOVED = {"early": EXCH_WINDOW_FIRST - 1, "late": EXCH_WINDOW_LAST + 1}


def changes_at(changes, number, default):
    """Value set by the last (from, value) change at or before number."""
    value = default
    for first, new in sorted(changes, key=lambda item: item[0]):
        if first <= number:
            value = new
    return value


class Neighbour:
    """Tau links 0 and 1 of the region below or above, as seen on two exchange lanes.

    Its taus for a crossing are given as words, or as a grid run through the region model
    with the neighbour's own thresholds and default LUTs. A crossing with neither sends
    empty tau words.
    """

    def __init__(self, cfg, side, region_id=0, bank=0, playback=False, bx_offset=0,
                 flight=(0, 0), first=None, last=None, seed_thr=0, ntt_thr=0):
        if side not in SIDE_LANES:
            raise ValueError(f"unknown side {side}")
        self.cfg = cfg
        self.side = side
        self.lanes = SIDE_LANES[side]
        self.region_id = region_id
        self.bank_changes = [(-10 ** 9, bank)]
        self.playback_changes = [(-10 ** 9, playback)]
        self.bx_offset = bx_offset
        self.flight_changes = {lane: [(-10 ** 9, cycles)] for lane, cycles in zip(self.lanes, flight)}
        self.first = first
        self.last = last
        self.seed_thr = seed_thr
        self.ntt_thr = ntt_thr
        self.words = {}
        self.content = {}
        self.faults = {}
        self.results = {}
        self.cache = {}
        for cycles in flight:
            self._check_flight(cycles)

    @staticmethod
    def _check_flight(cycles):
        if not 0 <= cycles <= EXCH_FLIGHT_MAX:
            raise ValueError(f"flight of {cycles} cycles is outside 0 to {EXCH_FLIGHT_MAX}")

    # SETTINGS

    def set_bank(self, number, bank):
        """Bank bit sent from crossing number on."""
        self.bank_changes.append((number, bank))

    def set_playback(self, number, playback):
        self.playback_changes.append((number, playback))

    def set_flight(self, lane, number, cycles):
        """Flight of one of its lanes (0 to 3) from crossing number on."""
        self._check_flight(cycles)
        self.flight_changes[lane].append((number, cycles))

    def taus(self, number, words):
        """Tau words of crossing number in rank order, NumOut at most."""
        if len(words) > self.cfg.num_out:
            raise ValueError(f"{len(words)} tau words, at most {self.cfg.num_out}")
        self.words[number] = list(words) + [0] * (self.cfg.num_out - len(words))

    def towers(self, number, grid):
        self.content[number] = np.array(grid, dtype=np.int64)

    def deposit(self, number, row, col, et):
        grid = self.content.setdefault(number, np.zeros((self.cfg.grid_rows, self.cfg.grid_cols),
                                                        dtype=np.int64))
        grid[row, col] = et

    def fault(self, lane, number, kind, **params):
        if lane not in self.lanes:
            raise ValueError(f"lane {lane} is not a lane of the region {self.side}")
        if kind not in FAULTS:
            raise ValueError(f"unknown exchange fault {kind}")
        self.faults.setdefault((lane, number), []).append((kind, params))

    def sends(self, number):
        return ((self.first is None or number >= self.first)
                and (self.last is None or number <= self.last))

    # FRAMES

    def crossing(self, number, orbit_len):
        bx = (number + self.bx_offset) % orbit_len
        return SimpleNamespace(bx=bx, bank=changes_at(self.bank_changes, number, 0), lut_ready=True,
                               link_valid_mask=(1 << self.cfg.num_links) - 1,
                               region_id=self.region_id,
                               playback=changes_at(self.playback_changes, number, False))

    def frames(self, number, orbit_len):
        """Tau links 0 and 1 of crossing number, before any fault."""
        if (number, orbit_len) not in self.cache:
            self.cache[(number, orbit_len)] = self._frames(number, orbit_len)
        return self.cache[(number, orbit_len)]

    def _frames(self, number, orbit_len):
        cfg = self.cfg
        xing = self.crossing(number, orbit_len)
        grid = self.content.get(number)
        if grid is not None:
            valid = np.ones((cfg.grid_rows, cfg.grid_cols), dtype=bool)
            result = algorithm.process(
                cfg, grid & cfg.et_mask, valid, self.seed_thr, self.ntt_thr,
                np.full(cfg.cal_words, CAL_DEFAULT, dtype=np.int64),
                np.zeros(cfg.iso_words, dtype=np.int64),
                np.zeros((8, cfg.pileup_bins), dtype=np.int64), True,
                hoe=grid >> HOE_LSB & HOE_MASK, fine_grain=grid >> FINE_GRAIN_BIT & 1)
            self.results[number] = result
            return output_frames(cfg, xing, result)[:2]

        words = self.words.get(number, [0] * cfg.num_out)
        pairs = cfg.num_out // 2
        frames = []
        for link in range(2):
            frame = [frame_header(cfg, xing, link, False, KIND_TAU), xing.link_valid_mask & 0xFFFFFFFF]
            frame += words[pairs * link:pairs * (link + 1)] + [0] * (6 - pairs)
            frame.append(0)
            frame.append(crc32_words(frame))
            frames.append(frame)
        return frames

    def lane_frame(self, lane, number, orbit_len):
        """Words, valid and sof bits and word 0 offset from the release of one lane's frame,
        faults applied; None for a missing frame."""
        faults = self.faults.get((lane, number), [])
        kinds = [kind for kind, _ in faults]
        if "missing" in kinds:
            return None
        words = list(self.frames(number, orbit_len)[LANE_LINK[lane]])
        header = words[0]
        for kind, params in faults:
            if kind == "kind":
                header = header & ~(KIND_MASK << KIND_LSB) | params.get("value", KIND_EG) << KIND_LSB
            elif kind == "link":
                header ^= 1 << 13
            elif kind == "region":
                value = params.get("value", self.region_id ^ 1)
                header = header & ~(REGION_ID_MASK << REGION_ID_LSB) | value << REGION_ID_LSB
            elif kind == "bx":
                value = params.get("value", ((header & 0xFFF) + 1) % orbit_len)
                header = header & ~0xFFF | value & 0xFFF
            elif kind == "bc0":
                header ^= 1 << 12
            elif kind == "playback":
                header |= 1 << PLAYBACK_BIT
            elif kind == "bank":
                header ^= 1 << 19
        if header != words[0]:
            words[0] = header
            words[9] = crc32_words(words[:9])

        valid = [True] * FRAME_WORDS
        sof = [True] + [False] * (FRAME_WORDS - 1)
        offset = EXCH_WINDOW_FIRST + changes_at(self.flight_changes[lane], number, 0)
        for kind, params in faults:
            if kind == "crc":
                words[params.get("word", 9)] ^= 1 << params.get("bit", 0)
            elif kind == "gap":
                valid[params.get("word", 4)] = False
            elif kind == "early_sof":
                sof[params.get("word", 5)] = True
            elif kind in MOVED:
                offset = MOVED[kind]
        return words, valid, sof, offset, any(kind in MOVED for kind in kinds)


def render_neighbours(neighbours, release, orbit_len, first, size):
    """Exchange pins of a run: data, valid and sof, cycle x lane.

    Frames moved out of the window by a fault are drawn last, over the frames next to them.
    """
    data = np.zeros((size, NUM_EXCH_LANES), dtype=np.uint32)
    valid = np.zeros((size, NUM_EXCH_LANES), dtype=bool)
    sof = np.zeros((size, NUM_EXCH_LANES), dtype=bool)
    if release is None:
        return data, valid, sof
    last = (size - 1 - release(0)) // CYCLES_PER_BX + 1
    for moved_pass in (False, True):
        for neighbour in neighbours:
            for number in range(first, last + 1):
                if not neighbour.sends(number):
                    continue
                for lane in neighbour.lanes:
                    frame = neighbour.lane_frame(lane, number, orbit_len)
                    if frame is None or frame[4] != moved_pass:
                        continue
                    words, word_valid, word_sof, offset, _ = frame
                    start = release(number) + offset
                    for index in range(FRAME_WORDS):
                        cycle = start + index
                        if not 0 <= cycle < size:
                            continue
                        data[cycle, lane] = words[index] if word_valid[index] else 0
                        valid[cycle, lane] = word_valid[index]
                        sof[cycle, lane] = word_sof[index] and word_valid[index]
    return data, valid, sof
