import zlib
from collections import deque
from dataclasses import dataclass, field

import numpy as np

from . import secded
from .config import (CYCLES_PER_BX, DITAU_LINK, DITAU_OFFSET, ERR_L1A_LOST, ERR_READOUT_DED,
                     ERR_STROBE, EVENT_BITS, FRAGMENT_MARKER, FRAGMENT_WORDS, L1A_LAT_ABOVE_DEPTH,
                     L1A_LAT_MIN, L1A_LAT_RESET, LB_LAST_WRITE, LB_READ_OFFSET, LB_READ_ROWS,
                     LB_WRITE_OFFSET, OKAY, OUTPUT_LINKS, OUTPUT_OFFSET, PAIR_DATA_BITS,
                     READOUT_COUNT_MAX, READOUT_LATENCY, READOUT_ROWS, REG_READOUT_CTRL,
                     REG_READOUT_ECC_COUNT, REG_READOUT_EVENT, REG_READOUT_L1A_COUNT,
                     REG_READOUT_LOSS_COUNT, REG_READOUT_SKIP_COUNT, REG_READOUT_STATUS,
                     REG_REGION_ID, REGION_ID_MASK, SHORT_FRAGMENT_WORDS, SLVERR, SUMS_LINK,
                     SUMS_OFFSET)

LATENCY_BUFFER, DERANDOMIZER = 0, 1
RAM_NAMES = {LATENCY_BUFFER: "latency buffer", DERANDOMIZER: "derandomizer"}
RAM_GUARD = 2             # cycles kept between a backdoor upset and a write or read of its row
DERAND_WRITE = (2, 21)    # rows of a data fragment reach the derandomizer in c + 2 to c + 21
FUZZY = (-1, 4)           # register bits whose cycle the specification leaves open

QUEUED, LOST, SKIPPED = "queued", "lost", "skipped"
EVENT_MASK = (1 << EVENT_BITS) - 1


# READOUT_CTRL

@dataclass(frozen=True)
class Ctrl:
    enable: bool
    l1a_lat: int
    busy_on: int
    busy_off: int

    @classmethod
    def from_word(cls, word):
        return cls(bool(word & 1), word >> 4 & 0x3FF, word >> 16 & 0x3F, word >> 24 & 0x3F)

    @property
    def word(self):
        return (int(self.enable) | (self.l1a_lat & 0x3FF) << 4 | (self.busy_on & 0x3F) << 16
                | (self.busy_off & 0x3F) << 24)


def busy_on_max(cfg):
    return cfg.payload_slots - cfg.busy_reaction


def ctrl_reset(cfg):
    return Ctrl(False, L1A_LAT_RESET, busy_on_max(cfg), cfg.payload_slots // 4)


def ctrl_refused(cfg, word):
    ctrl = Ctrl.from_word(word)
    return (ctrl.l1a_lat < L1A_LAT_MIN or ctrl.l1a_lat > cfg.readout_depth + L1A_LAT_ABOVE_DEPTH
            or ctrl.busy_on == 0 or ctrl.busy_on > busy_on_max(cfg)
            or ctrl.busy_off == 0 or ctrl.busy_off > ctrl.busy_on)


# ACCEPTED CROSSING

def latency_in_use(latency):
    return latency if latency else 1


def read_lag(latency):
    """Crossings from the L1A's local crossing m back to k, the crossing whose release
    paces the buffer reads (k = m - 5 - q)."""
    return 5 + (latency_in_use(latency) + 1) // CYCLES_PER_BX


def lat_window(cfg, latency):
    """Smallest and largest L1A_LAT that records a crossing at this release latency."""
    lag = read_lag(latency)
    return lag + 1, cfg.readout_depth + lag


def recorded(cfg, number, l1a_lat, latency):
    low, high = lat_window(cfg, latency)
    return number >= 0 and low <= l1a_lat <= high


def buffer_address(cfg, row, number):
    return row * cfg.readout_depth + number % cfg.readout_depth


def derand_address(cfg, row, slot):
    return row * cfg.payload_slots + slot


def write_cycle(release, row):
    """Cycle in which the latency buffer writes a row of the crossing released at release."""
    return release + (LB_LAST_WRITE if row == READOUT_ROWS - 1 else LB_WRITE_OFFSET + 2 * row)


def read_cycles(first_release):
    """Read cycles of rows 0 to 4 for an L1A whose pacing crossing is released at first_release."""
    return [first_release + LB_READ_OFFSET + step for step in LB_READ_ROWS]


def link_word_cycle(release, link, word):
    """Cycle in which word of a crossing's frame was on link_tx_o."""
    offset = {SUMS_LINK: SUMS_OFFSET, DITAU_LINK: DITAU_OFFSET}.get(link, OUTPUT_OFFSET)
    return release + offset + word


# PAIRS

def pair_data(frame, row):
    if row == READOUT_ROWS - 1:
        return frame[8] & 0xFFFFFFFF
    return frame[2 * row] & 0xFFFFFFFF | (frame[2 * row + 1] & 0xFFFFFFFF) << 32


def pair_code(frame, row):
    return secded.encode(pair_data(frame, row), PAIR_DATA_BITS)


def decode_pair(code):
    """Data sent for a stored pair and the decode status. An uncorrectable pair goes out
    with its stored data bits."""
    data, status = secded.decode(code, PAIR_DATA_BITS)
    if status == secded.UNCORRECTABLE:
        data = secded.extract(code, PAIR_DATA_BITS)
    return data, status


def row_bits(link, bits):
    """Bit numbers of a 576-bit row for code bits of one link's pair."""
    return [72 * link + bit for bit in bits]


# FRAGMENT WORDS

def header_word(bx, region_id, no_data=False, truncated=False, gap=False, not_sync=False):
    return ((bx & 0xFFF) | int(no_data) << 12 | int(truncated) << 13 | int(gap) << 14
            | int(not_sync) << 15 | (region_id & REGION_ID_MASK) << 16 | FRAGMENT_MARKER << 24)


def pair_word_index(row, link, half=0):
    if row == READOUT_ROWS - 1:
        return 3 + 16 * (READOUT_ROWS - 1) + link
    return 3 + 16 * row + 2 * link + half


def word_pair(index):
    """(row, link, half) of a pair word of a fragment with data."""
    offset = index - 3
    if offset >= 16 * (READOUT_ROWS - 1):
        return READOUT_ROWS - 1, offset - 16 * (READOUT_ROWS - 1), 0
    return offset // 16, offset % 16 // 2, offset % 2


def trailer_word(count, corrected=False, uncorrectable=False):
    return count | int(corrected) << 16 | int(uncorrectable) << 17


def crc32(words):
    return zlib.crc32(b"".join(int(w).to_bytes(4, "little") for w in words)) & 0xFFFFFFFF


def fragment_words(header, event, orbit, pairs=None, corrected=False, uncorrectable=False):
    """Every word of a fragment. pairs[row][link] holds the 64 data bits sent for a pair,
    None for a fragment without data."""
    words = [header, event & EVENT_MASK, orbit & 0xFFFFFFFF]
    if pairs is not None:
        for row in range(READOUT_ROWS - 1):
            for link in range(OUTPUT_LINKS):
                words += [pairs[row][link] & 0xFFFFFFFF, pairs[row][link] >> 32 & 0xFFFFFFFF]
        words += [pairs[READOUT_ROWS - 1][link] & 0xFFFFFFFF for link in range(OUTPUT_LINKS)]
    words.append(trailer_word(len(words) + 2, corrected, uncorrectable))
    words.append(crc32(words))
    return words


# RECORDS

@dataclass
class L1a:
    cycle: int
    event: int
    not_sync: bool
    lock: int = None          # lock count, None while unlocked
    local: int = None         # local crossing m of the strobe
    number: int = None        # accepted crossing n
    bx: int = 0
    orbit: int = 0
    recorded: bool = False
    pacing_release: int = None  # R(k) of the crossing that paces the buffer reads
    fate: str = None
    fragment: object = None


@dataclass
class Fragment:
    l1a: L1a
    data: bool
    truncated: bool
    gap: bool
    region_id: int
    slot: int = None
    reads: list = None        # latency buffer read cycle of each row
    words: dict = field(default_factory=dict)
    masks: dict = field(default_factory=dict)
    status: dict = field(default_factory=dict)   # (row, link) -> decode status
    row_start: dict = field(default_factory=dict)
    start: int = None         # word 0 first on the port
    trailer: int = None       # handshake of the trailer
    test_bits: int = 0        # output test bits of the crossing, as decoded
    end: int = None           # handshake of the last word

    @property
    def length(self):
        return FRAGMENT_WORDS if self.data else SHORT_FRAGMENT_WORDS

    @property
    def header(self):
        return header_word(self.l1a.bx, self.region_id, not self.l1a.recorded, self.truncated,
                           self.gap, self.l1a.not_sync)

    def errors(self, kind):
        return sum(1 for status in self.status.values() if status == kind)


@dataclass
class RamUpset:
    cycle: int
    ram: int
    addr: int
    bits: list                # bit numbers of the 576-bit row
    last: int = None          # set for an upset of every write to the row from cycle to last

    def link_mask(self, link):
        mask = 0
        for bit in self.bits:
            if bit // 72 == link:
                mask ^= 1 << bit % 72
        return mask


class Readout:
    """Readout on level-1 accept, stepped once per cycle after the timing unit."""

    def __init__(self, block):
        self.block = block
        self.cfg = block.cfg
        stim = block.stim
        self.end = stim.end
        self.source = getattr(stim, "timing_system", None)
        ready = getattr(stim, "daq_ready", None)
        self.ready = np.ones(stim.end + 1, dtype=bool) if ready is None else ready
        self.upsets = list(getattr(stim, "ram_upsets", []))
        self.upset_rows = {(u.ram, u.addr) for u in self.upsets}
        self.l1a_pins = []
        self.ecr_pins = []
        self.busy_changes = [(0, 1)]
        self.busy_now = 1
        self.port = []                # (cycle, fragment, word index) while valid
        self.l1as = []
        self.fragments = []
        self.xings = {}               # (lock, number) -> Crossing
        self.lb_writes = {}           # address -> [(cycle, lock, number)]
        self.lb_reads = {}            # address -> [(cycle, fragment)]
        self.strobe_errors = []       # cycles of strobes out of phase 0
        self.reset(0)

    # RESET

    def reset(self, cycle):
        cfg = self.cfg
        for log in (self.lb_writes, self.lb_reads):
            for addr, events in log.items():
                log[addr] = [e for e in events if e[0] < cycle]
        self.ctrl = ctrl_reset(cfg)
        self.ctrl_base = self.ctrl
        self.ctrl_writes = []         # (first and last handshake, Ctrl) of accepted writes
        self.event = 0
        self.not_sync = True
        self.event_view = 0           # READOUT_EVENT and the flag lag the strobes by one edge
        self.not_sync_view = True
        self.gap = False
        self.pending = None
        self.queue = deque()
        self.sending = None
        self.index = 0
        self.payload = 0
        self.descriptors = 0
        self.payload_high = 0
        self.descriptor_high = 0
        self.hold = False
        self.busy_next = 1
        self.slot = 0
        self.lock_lat = None
        self.sent_due = []            # cycles whose ending edge moves the fragments sent
        self.marks_due = []           # cycles whose ending edge sets the marks to P and Q
        self.counts = dict(l1a=0, sent=0, truncated=0, lost=0, no_data=0, skipped=0,
                           corrected=0, uncorrectable=0)

    # REGISTER TIMING

    def _ctrl_held(self, cycle):
        """READOUT_CTRL values that cycle may hold: writes take effect on the edge that
        ends their handshake, so those with a handshake in cycle - 1 or earlier apply."""
        values = [self.ctrl_base]
        for lo, hi, value in self.ctrl_writes:
            if hi <= cycle - 1:
                values = [value]
            elif lo <= cycle - 1:
                values.append(value)
            else:
                break
        return values

    def _prune(self, cycle):
        while self.ctrl_writes and self.ctrl_writes[0][1] <= cycle - 1:
            self.ctrl_base = self.ctrl_writes.pop(0)[2]

    def _region_held(self, cycle):
        value, open_write = 0, None
        for addr, data, lo, hi, source in self.block.tag_writes:
            if addr != REG_REGION_ID:
                continue
            if hi <= cycle - 1:
                value = data
            elif lo <= cycle - 1:
                open_write = source
        return value, open_write

    def settled(self, cycle):
        """True when an L1A in cycle would be decided by one known register state."""
        if len({c.enable for c in self._ctrl_held(cycle + 1)}) > 1:
            return False
        return self._region_held(cycle + 1)[1] is None

    def touch(self, key, bits, lo, hi, source, event=None):
        self.block.touch(key, bits, bits if event is None else event, lo, hi, source)

    def edge(self, key, bits, cycle, source, event=None):
        """Register bits that move on the edge that ends cycle. A read is evaluated with the
        state of the cycle after the one it is issued in, so it races such a change only when
        the edge falls before its last possible handshake, hence the interval (cycle + 1,
        cycle), which meets a handshake interval [lo, hi] exactly when lo <= cycle < hi."""
        self.touch(key, bits, cycle + 1, cycle, source, event)

    def _count(self, name, cycle, key, lsb, source):
        """Event counter moving on the edge that ends cycle."""
        self.counts[name] = min(self.counts[name] + 1, READOUT_COUNT_MAX)
        self.edge(key, 0xFFFF << lsb, cycle, source)

    # LOCK AND RELEASES

    def _locked(self, cycle):
        block = self.block
        return block.locked and cycle != block.t0

    def _sample_lock(self, cycle):
        values = {c.l1a_lat for c in self._ctrl_held(cycle)}
        if len(values) > 1:
            self.block.fail(f"READOUT_CTRL write may act on either side of the lock at {cycle}")
        self.lock_lat = values.pop()

    def released(self, xing):
        self.xings[(xing.lock, xing.number)] = xing
        for row in range(READOUT_ROWS):
            addr = buffer_address(self.cfg, row, xing.number)
            if (LATENCY_BUFFER, addr) in self.upset_rows:
                self.lb_writes.setdefault(addr, []).append(
                    (write_cycle(xing.release, row), xing.lock, xing.number))

    # CYCLE STEP

    def idle(self, cycle):
        """A cycle in reset: busy_o high, no word on the port, strobes ignored."""
        self._busy_pin(cycle, 1)
        self.busy_next = 1
        if self.source is not None:
            l1a, ecr = self.source.step(cycle, 1, None)
            self._pins(cycle, l1a, ecr)

    def step(self, cycle):
        cfg = self.cfg
        self._prune(cycle)
        self._busy_pin(cycle, self.busy_next)
        while self.sent_due and self.sent_due[0] == cycle:
            self.sent_due.pop(0)
            self._count("sent", cycle, REG_READOUT_L1A_COUNT, 16, f"fragment end at {cycle - 1}")
        l1a = ecr = False
        if self.source is not None:
            l1a, ecr = self.source.step(cycle, self.busy_now, self)
            self._pins(cycle, l1a, ecr)
        block = self.block
        locked = self._locked(cycle)
        if block.locked and cycle == block.t0:
            self._sample_lock(cycle)
        self.event_view, self.not_sync_view = self.event, self.not_sync

        # port
        fragment = self.sending
        handshake = False
        if fragment is not None:
            self._present(fragment, self.index, cycle)
            handshake = bool(self.ready[cycle])

        # decision of the L1A of the cycle before
        d_payload = d_descriptors = 0
        if self.pending is not None:
            d_descriptors, d_payload = self._decide(cycle, self.pending)
            self.pending = None

        # handshakes
        if handshake:
            self._handshake(fragment, self.index, cycle)
            if self.index == fragment.length - 1:
                fragment.end = cycle
                self.queue.popleft()
                self.sending = None
                d_descriptors -= 1
                d_payload -= int(fragment.data)
                self.sent_due.append(cycle + 1)
            else:
                self.index += 1

        # strobes
        if l1a or ecr:
            self._strobes(cycle, l1a, ecr, locked)

        # hold flag and busy_o for the next cycle
        outcomes = set()
        for ctrl in self._ctrl_held(cycle):
            if (self.payload >= ctrl.busy_on
                    or self.descriptors >= cfg.descriptors - cfg.busy_reaction):
                hold = True
            elif (self.payload < ctrl.busy_off
                  and self.descriptors < cfg.descriptors - cfg.busy_reaction):
                hold = False
            else:
                hold = self.hold
            outcomes.add((hold, int(not locked or hold)))
        if len(outcomes) > 1:
            block.fail(f"a READOUT_CTRL write may or may not set busy_o in cycle {cycle + 1}")
        self.hold, self.busy_next = min(outcomes)

        # occupancies for the next cycle
        if d_payload or d_descriptors:
            self.payload += d_payload
            self.descriptors += d_descriptors
            self.payload_high = max(self.payload_high, self.payload)
            self.descriptor_high = max(self.descriptor_high, self.descriptors)
            self.edge(REG_READOUT_STATUS, 0x3F3F3F3F, cycle, f"occupancy at {cycle + 1}",
                      event=0x3F3F0000)
        if self.marks_due and self.marks_due[0] == cycle:
            self.marks_due.pop(0)
            self.payload_high = self.payload
            self.descriptor_high = self.descriptors

        # sender for the next cycle
        if self.sending is None and self.queue:
            head = self.queue[0]
            if head.l1a.cycle + READOUT_LATENCY <= cycle + 1:
                self.sending = head
                self.index = 0

    def _busy_pin(self, cycle, value):
        if value != self.busy_now:
            self.busy_changes.append((cycle, value))
            self.edge(REG_READOUT_STATUS, 1 << 30, cycle - 1, f"busy_o at {cycle}", event=0)
            self.busy_now = value

    def _pins(self, cycle, l1a, ecr):
        if l1a:
            self.l1a_pins.append(cycle)
        if ecr:
            self.ecr_pins.append(cycle)

    def _strobes(self, cycle, l1a, ecr, locked):
        block = self.block
        if locked and (cycle - block.t0) % CYCLES_PER_BX:
            self.strobe_errors.append(cycle)
            block.set_sticky(ERR_STROBE, cycle + FUZZY[0], cycle + FUZZY[1],
                             f"strobe out of phase at {cycle}")
            return
        # READOUT_EVENT and the not-synchronised flag move on the edge that ends c + 1
        if ecr:
            self.event = 0
            self.edge(REG_READOUT_EVENT, EVENT_MASK, cycle + 1, f"ECR at {cycle}")
            if self.not_sync:
                self.edge(REG_READOUT_STATUS, 1 << 31, cycle + 1, f"ECR at {cycle}")
            self.not_sync = False
        if not l1a:
            return
        record = L1a(cycle, self.event, self.not_sync)
        self.event = (self.event + 1) & EVENT_MASK
        self.edge(REG_READOUT_EVENT, EVENT_MASK, cycle + 1, f"L1A at {cycle}")
        if locked:
            record.lock = block.lock_count
            record.local = (cycle - block.t0) // CYCLES_PER_BX
            record.number = record.local - self.lock_lat
            if record.number >= 0:
                record.bx = record.number % block.orbit_len
                record.orbit = record.number // block.orbit_len
            record.recorded = recorded(self.cfg, record.number, self.lock_lat, block.latency)
            pacing = record.local - read_lag(block.latency)
            record.pacing_release = (block.t0 + latency_in_use(block.latency)
                                     + CYCLES_PER_BX * pacing)
        self.l1as.append(record)
        self.pending = record

    def _decide(self, cycle, record):
        cfg = self.cfg
        block = self.block
        c = record.cycle
        source = f"L1A at {c}"
        enables = {ctrl.enable for ctrl in self._ctrl_held(cycle)}
        if len(enables) > 1:
            block.fail(f"{source} is decided while a READOUT_CTRL write may or may not apply")
        region_id, open_write = self._region_held(cycle)
        if open_write is not None:
            block.fail(f"{source} takes REGION_ID while the {open_write} may or may not apply")
        self._count("l1a", cycle, REG_READOUT_L1A_COUNT, 0, source)

        if not enables.pop():
            record.fate = SKIPPED
            self._count("skipped", cycle, REG_READOUT_SKIP_COUNT, 16, source)
            self._set_gap(True, cycle, source)
            return 0, 0
        if self.descriptors == cfg.descriptors:
            record.fate = LOST
            self._count("lost", cycle, REG_READOUT_LOSS_COUNT, 16, source)
            block.set_sticky(ERR_L1A_LOST, cycle + 1, cycle + 1 + FUZZY[1], source)
            self._set_gap(True, cycle, source)
            return 0, 0

        record.fate = QUEUED
        truncated = record.recorded and self.payload == cfg.payload_slots
        fragment = Fragment(record, record.recorded and not truncated, truncated, self.gap,
                            region_id)
        record.fragment = fragment
        self._set_gap(False, cycle, source)
        self.fragments.append(fragment)
        self.queue.append(fragment)
        if not record.recorded:
            self._count("no_data", cycle, REG_READOUT_SKIP_COUNT, 0, source)
            return 1, 0
        if truncated:
            self._count("truncated", cycle, REG_READOUT_LOSS_COUNT, 0, source)
            return 1, 0

        fragment.slot = self.slot
        self.slot = (self.slot + 1) % cfg.payload_slots
        fragment.reads = read_cycles(record.pacing_release)
        if not (c + 2 <= fragment.reads[0] and fragment.reads[-1] <= c + 20):
            block.fail(f"{source}: buffer reads {fragment.reads} outside c + 2 to c + 20")
        for row, read in enumerate(fragment.reads):
            addr = buffer_address(cfg, row, record.number)
            if (LATENCY_BUFFER, addr) in self.upset_rows:
                self.lb_reads.setdefault(addr, []).append((read, fragment))
        return 1, 1

    def _set_gap(self, value, cycle, source):
        if value != self.gap:
            self.edge(REG_READOUT_EVENT, 1 << 31, cycle, source)
        self.gap = value

    # FRAGMENT WORDS ON THE PORT

    def _present(self, fragment, index, cycle):
        self.port.append((cycle, fragment, index))
        if index in fragment.words:
            return
        if index == 0:
            fragment.start = cycle
            record = fragment.l1a
            fragment.words.update({0: fragment.header, 1: record.event,
                                   2: record.orbit & 0xFFFFFFFF})
        elif index == fragment.length - 2:
            fragment.words[index] = trailer_word(
                fragment.length, fragment.errors(secded.CORRECTED) > 0,
                fragment.errors(secded.UNCORRECTABLE) > 0) | fragment.test_bits << 24
        elif index == fragment.length - 1:
            words = [fragment.words[i] for i in range(index)]
            fragment.words[index] = crc32(words)
            if any(fragment.masks.get(i, 0xFFFFFFFF) != 0xFFFFFFFF for i in range(index)):
                fragment.masks[index] = None
        else:
            row, link, half = word_pair(index)
            fragment.row_start[row] = cycle
            self._load_row(fragment, row)

    def _load_row(self, fragment, row):
        """Decodes the pairs of one row as the sender takes it from the derandomizer."""
        cfg = self.cfg
        record = fragment.l1a
        xing = self.xings.get((record.lock, record.number))
        if xing is None or xing.frames is None or len(xing.frames) < OUTPUT_LINKS:
            self.block.fail(f"L1A at {record.cycle} reads crossing {record.number}, whose frames "
                            f"the model does not hold")
            return
        open_words = self.block.lut_errors.open_words
        for link in range(OUTPUT_LINKS):
            frame = xing.frames[link]
            code = pair_code(frame, row)
            if row == READOUT_ROWS - 1 and link == 0:
                code = self._test_bits_code(frame, xing)
            code ^= self._buffer_upsets(fragment, row, link, xing)
            code ^= self._derand_upsets(fragment, row, link)
            data, status = decode_pair(code)
            fragment.status[(row, link)] = status
            if row == READOUT_ROWS - 1 and link == 0:
                fragment.test_bits = data >> 32 & 0xFF
            halves = (0,) if row == READOUT_ROWS - 1 else (0, 1)
            for half in halves:
                index = pair_word_index(row, link, half)
                fragment.words[index] = data >> 32 * half & 0xFFFFFFFF
                cycle = link_word_cycle(xing.release, link, 2 * row + half)
                opened = open_words.get((cycle, link))
                if opened is not None and opened != "crc":
                    fragment.masks[index] = opened.mask

    def _test_bits_code(self, frame, xing):
        cycles = [[link_word_cycle(xing.release, link, word) for word in range(2 * READOUT_ROWS - 1)]
                  for link in range(OUTPUT_LINKS)]
        bits = self.block.prbs.test_bits(cycles)
        return secded.encode(pair_data(frame, READOUT_ROWS - 1) | bits << 32, PAIR_DATA_BITS)

    def _buffer_upsets(self, fragment, row, link, xing):
        addr = buffer_address(self.cfg, row, fragment.l1a.number)
        written = write_cycle(xing.release, row)
        read = fragment.reads[row]
        mask = 0
        for upset in self.upsets:
            if upset.ram == LATENCY_BUFFER and upset.addr == addr and written < upset.cycle <= read:
                mask ^= upset.link_mask(link)
        return mask

    def _derand_window(self, fragment, row):
        """First and last cycle in which the sender may read a row from the derandomizer."""
        c = fragment.l1a.cycle
        first = c + DERAND_WRITE[0]
        if row >= 2 and row - 2 in fragment.row_start:
            first = fragment.row_start[row - 2]
        return first, fragment.row_start.get(row)

    def _write_span(self, fragment, row):
        """First and last cycle in which a fragment may write a row of the derandomizer:
        from its decision to the cycle before the row's first word is on the port."""
        c = fragment.l1a.cycle
        start = fragment.row_start.get(row)
        return c + DERAND_WRITE[0], self.end if start is None else start - 1

    def _derand_upsets(self, fragment, row, link):
        addr = derand_address(self.cfg, row, fragment.slot)
        written = fragment.l1a.cycle + DERAND_WRITE[1]
        read = fragment.row_start[row]
        first, last = self._write_span(fragment, row)
        mask = 0
        for upset in self.upsets:
            if upset.ram != DERANDOMIZER or upset.addr != addr:
                continue
            if upset.last is None:
                hit = written < upset.cycle <= read
            else:
                hit = upset.cycle <= first and last <= upset.last
            if hit:
                mask ^= upset.link_mask(link)
        return mask

    def _handshake(self, fragment, index, cycle):
        if index != fragment.length - 2:
            return
        fragment.trailer = cycle
        lo, hi = fragment.start, cycle + 1
        source = f"fragment of the L1A at {fragment.l1a.cycle}"
        for name, kind, lsb in (("corrected", secded.CORRECTED, 0),
                                ("uncorrectable", secded.UNCORRECTABLE, 16)):
            found = fragment.errors(kind)
            if found:
                self.counts[name] = min(self.counts[name] + found, READOUT_COUNT_MAX)
                self.touch(REG_READOUT_ECC_COUNT, 0xFFFF << lsb, lo, hi, source)
        if fragment.errors(secded.UNCORRECTABLE):
            self.block.set_sticky(ERR_READOUT_DED, lo, hi, source)

    # REGISTERS

    def read_value(self, addr):
        counts = self.counts
        if addr == REG_READOUT_CTRL:
            return self.ctrl.word
        if addr == REG_READOUT_STATUS:
            return (self.payload | self.descriptors << 8 | self.payload_high << 16
                    | self.descriptor_high << 24 | self.busy_next << 30
                    | int(self.not_sync_view) << 31)
        if addr == REG_READOUT_EVENT:
            return self.event_view | int(self.gap) << 31
        pairs = {REG_READOUT_L1A_COUNT: ("l1a", "sent"),
                 REG_READOUT_LOSS_COUNT: ("truncated", "lost"),
                 REG_READOUT_SKIP_COUNT: ("no_data", "skipped"),
                 REG_READOUT_ECC_COUNT: ("corrected", "uncorrectable")}
        if addr in pairs:
            low, high = pairs[addr]
            return counts[low] | counts[high] << 16
        return None

    def write(self, addr, data, lo, hi, source):
        if addr == REG_READOUT_CTRL:
            if ctrl_refused(self.cfg, data):
                return SLVERR
            self.ctrl = Ctrl.from_word(data)
            self.ctrl_writes.append((lo, hi, self.ctrl))
            self.block.touch(addr, 0, 0xFFFFFFFF, lo, hi, source)
            return OKAY
        if addr == REG_READOUT_STATUS:
            # The marks take P and Q after the edge that ends the cycle after the handshake.
            # Taking the earliest handshake is safe because an occupancy edge from lo + 2 to
            # hi + 1 races the clear, and a later read always sees it.
            self.marks_due.append(lo + 1)
            self.block.touch(addr, 0, 0x3F3F0000, lo + 2, hi + 2, source + " (clear)")
            return OKAY
        if addr == REG_READOUT_EVENT:
            return SLVERR
        fields = {REG_READOUT_L1A_COUNT: ("l1a", "sent"),
                  REG_READOUT_LOSS_COUNT: ("truncated", "lost"),
                  REG_READOUT_SKIP_COUNT: ("no_data", "skipped"),
                  REG_READOUT_ECC_COUNT: ("corrected", "uncorrectable")}
        for name in fields[addr]:
            self.counts[name] = 0
        self.block.touch(addr, 0, 0xFFFFFFFF, lo, hi, source + " (clear)")
        return OKAY

    # END OF RUN

    def finish(self):
        self._check_upsets()

    def _check_upsets(self):
        cfg = self.cfg
        for upset in self.upsets:
            where = f"{RAM_NAMES[upset.ram]} row {upset.addr} upset at {upset.cycle}"
            depth = cfg.readout_depth if upset.ram == LATENCY_BUFFER else cfg.payload_slots
            if not 0 <= upset.addr < READOUT_ROWS * depth:
                self.block.fail(f"{where}: no such row")
                continue
            if upset.ram == LATENCY_BUFFER:
                touched = [(cycle, "write") for cycle, _, _ in self.lb_writes.get(upset.addr, [])]
                touched += [(cycle, "read") for cycle, _ in self.lb_reads.get(upset.addr, [])]
                for cycle, kind in touched:
                    if abs(cycle - upset.cycle) <= RAM_GUARD:
                        self.block.fail(f"{where} is too close to the {kind} at {cycle}")
                continue
            row, slot = divmod(upset.addr, cfg.payload_slots)
            if upset.last is not None:
                self._check_write_upset(upset, where, row, slot)
                continue
            for fragment in self.fragments:
                if fragment.slot != slot:
                    continue
                c = fragment.l1a.cycle
                if c + DERAND_WRITE[0] - RAM_GUARD <= upset.cycle <= c + DERAND_WRITE[1] + RAM_GUARD:
                    self.block.fail(f"{where} may meet the row write of the L1A at {c}")
                first, last = self._derand_window(fragment, row)
                if last is None:
                    continue
                if first - RAM_GUARD <= upset.cycle <= last + RAM_GUARD:
                    self.block.fail(f"{where} may meet the read of the L1A at {c} "
                                    f"({first} to {last})")

    def _check_write_upset(self, upset, where, row, slot):
        hits = 0
        for fragment in self.fragments:
            if fragment.slot != slot:
                continue
            first, last = self._write_span(fragment, row)
            if upset.cycle <= first and last <= upset.last:
                hits += 1
            elif first <= upset.last and upset.cycle <= last:
                self.block.fail(f"{where} to {upset.last} may or may not meet the row write of "
                                f"the L1A at {fragment.l1a.cycle} ({first} to {last})")
        if hits == 0:
            self.block.fail(f"{where} to {upset.last} meets no row write")

    # SUMMARY FOR CASES

    def record_of(self, cycle):
        for record in self.l1as:
            if record.cycle == cycle:
                return record
        return None

    def busy_at(self, cycle):
        value = 1
        for start, level in self.busy_changes:
            if start > cycle:
                break
            value = level
        return value

    def sent_words(self, fragment):
        """Words of a fragment in port order, one per handshake."""
        return [fragment.words[index] for index in range(fragment.length)]
