import bisect
from dataclasses import dataclass, field

from .config import NUM_EXCH_LANES, OKAY, OUTPUT_LINKS

# REGISTERS

REG_LINK_TEST0 = 0x000C0
REG_LINK_TEST1 = 0x000C4
REG_EXCH_TEST = 0x000C8
REG_OUT_TEST = 0x000CC
REG_OUT_TEST_INJECT = 0x000D0
REG_PRBS_STATUS = 0x00400     # + 16 per input lane + 4 per word
REG_EXCH_PRBS_STATUS = 0x00800
CAPS_LINK_TEST = 1 << 7

WORD_STATE, WORD_ERRORS, WORD_WORDS_LO, WORD_WORDS_HI = range(4)

OFF, SEARCH, LOCKED = 0, 1, 2
FRAME, PATTERN, BLANK = "frame", "pattern", "blank"
LOCK_MATCHES = 8
LOSS_ERRORED = 16
ERRORS_MAX = (1 << 32) - 1
WORDS_MAX = (1 << 48) - 1
LOSSES_MAX = 0xFF
COUNT_DELAY = 2               # word examined in u lands on the edge ending u + 2
OUT_DELAY = 2                 # OUT_TEST and OUT_TEST_INJECT act in w + 2

# Cycles around a release in which input lane counters may move
LANE_EVENT_CYCLES = (0, 24)
EXCH_TEST_SAMPLE = 44         # X(n) of an exchange lane is held in R(n) + 44
EXCH_EVENT = 59

SEED_WORD = 0x7FFFFFFF        # b(0) to b(31) from a seed of 31 ones
TEST_REGISTERS = (REG_LINK_TEST0, REG_LINK_TEST1, REG_EXCH_TEST, REG_OUT_TEST, REG_OUT_TEST_INJECT)


# PATTERN

def next_word(state):
    """Pattern word that follows a word whose bits 31 to 1 are state."""
    word = 0
    for bit in range(32):
        value = (state ^ state >> 3) & 1
        word |= value << bit
        state = state >> 1 | value << 30
    return word


def pattern(count, first=SEED_WORD):
    words = [first]
    while len(words) < count:
        words.append(next_word(words[-1] >> 1))
    return words[:count]


class Generator:
    def __init__(self):
        self.word = None

    def take(self):
        self.word = SEED_WORD if self.word is None else next_word(self.word >> 1)
        return self.word


# CHECKER

@dataclass
class Checker:
    state: int = OFF
    seed: int = None          # bits 31 to 1 of the last word, None without a state
    run: int = 0
    errored: int = 0
    errors: int = 0
    words: int = 0
    losses: int = 0
    hold: int = 0
    pending: list = field(default_factory=list)   # (edge, bits, words)

    def forget(self):
        self.state, self.seed, self.run, self.errored = OFF, None, 0, 0

    def examine(self, word):
        """Compares one examined word; returns (bits in error, counted, lock lost)."""
        if self.state == OFF:
            self.state = SEARCH
        if self.state == SEARCH:
            if self.seed is not None and next_word(self.seed) == word:
                self.run += 1
                self.seed = word >> 1
                if self.run == LOCK_MATCHES:
                    self.state, self.errored = LOCKED, 0
            else:
                self.seed = word >> 1 if word >> 1 else None
                self.run = 0
            return 0, False, False
        expected = next_word(self.seed)
        self.seed = expected >> 1
        bits = bin(expected ^ word).count("1")
        self.errored = self.errored + 1 if bits else 0
        lost = self.errored == LOSS_ERRORED
        if lost:
            self.state, self.seed, self.run, self.errored = SEARCH, None, 0, 0
        return bits, True, lost

    def status(self, word):
        if word == WORD_STATE:
            return self.state | self.losses << 8
        if word == WORD_ERRORS:
            return self.errors
        if word == WORD_WORDS_LO:
            return self.words & 0xFFFFFFFF
        return self.hold


# TEST REGISTER HISTORY

class History:
    """Values of one test register by cycle. A write takes effect on the edge that ends
    its handshake, and reset clears the register from the cycle it is asserted."""

    def __init__(self):
        self.cycles = [0]
        self.values = [0]

    def set_from(self, cycle, value):
        position = bisect.bisect_right(self.cycles, cycle)
        self.cycles.insert(position, cycle)
        self.values.insert(position, value)

    def write(self, handshake, value):
        self.set_from(handshake + 1, value)

    def at(self, cycle):
        return self.values[bisect.bisect_right(self.cycles, cycle) - 1]

    def changes(self, lo, hi):
        """Whether the value moves anywhere in lo..hi."""
        return any(lo < c <= hi and self.at(c) != self.at(c - 1) for c in self.cycles)

    def ever(self):
        value = 0
        for item in self.values:
            value |= item
        return value


class LinkTest:
    def __init__(self, block):
        self.block = block
        self.cfg = block.cfg
        self.lanes = self.cfg.num_links
        self.link_test = History()
        self.exch_test = History()
        self.out_test = History()
        self.reads = []           # (op, addr, lo, hi)
        self.clears = {}          # handshake -> set of (kind, lane)
        self.injects = {}         # handshake -> links
        self.resets = []
        self.lane_events = []     # (lane, release, source) counted as not under test
        self.out_state = [dict(cycle=0, generator=Generator(), blank=False, modes={})
                          for _ in range(OUTPUT_LINKS)]

    def reset(self, cycle):
        for history in (self.link_test, self.exch_test, self.out_test):
            history.set_from(cycle, 0)
        self.resets.append(cycle)

    # LANES UNDER TEST

    def input_under_test(self, lane, cycle):
        return bool(self.link_test.at(cycle) >> lane & 1)

    def exch_under_test(self, lane, cycle):
        return bool(self.exch_test.at(cycle) >> lane & 1)

    def input_events_test(self, lane, release):
        """Test bit of an input lane over the cycles in which the counters of a crossing
        may move, None when it changes there."""
        lo, hi = release + LANE_EVENT_CYCLES[0], release + LANE_EVENT_CYCLES[1]
        if any(self.input_under_test(lane, c) != self.input_under_test(lane, lo)
               for c in range(lo, hi + 1)):
            return None
        return self.input_under_test(lane, lo)

    # REGISTER ACCESS

    def lane_key(self, addr):
        """(kind, lane, word) of a PRBS status address, or None if unmapped."""
        if addr & 3:
            return None
        for base, kind, count in ((REG_PRBS_STATUS, "input", self.lanes),
                                  (REG_EXCH_PRBS_STATUS, "exch", NUM_EXCH_LANES)):
            if base <= addr < base + 0x400:
                lane, word = (addr - base) // 16, (addr - base) // 4 % 4
                if lane < count:
                    return kind, lane, word
                return None
        return None

    def mapped(self, addr):
        return addr in TEST_REGISTERS or self.lane_key(addr) is not None

    def register_value(self, addr, cycle):
        if addr == REG_LINK_TEST0:
            return self.link_test.at(cycle) & 0xFFFFFFFF
        if addr == REG_LINK_TEST1:
            return self.link_test.at(cycle) >> 32
        if addr == REG_EXCH_TEST:
            return self.exch_test.at(cycle)
        if addr == REG_OUT_TEST:
            return self.out_test.at(cycle)
        return 0

    def write(self, addr, data, lo, hi, source):
        if not self.mapped(addr):
            return None
        if lo != hi:
            self.block.fail(f"{source} to {addr:#x} needs one handshake cycle, model gives "
                            f"{lo}..{hi}; sync the AXI queue first")
        lanes = (1 << self.lanes) - 1
        if addr == REG_LINK_TEST0:
            old = self.link_test.at(lo + 1)
            self.link_test.write(lo, old & ~0xFFFFFFFF | data & lanes & 0xFFFFFFFF)
        elif addr == REG_LINK_TEST1:
            old = self.link_test.at(lo + 1)
            self.link_test.write(lo, old & 0xFFFFFFFF | (data << 32) & lanes)
        elif addr == REG_EXCH_TEST:
            self.exch_test.write(lo, data & (1 << NUM_EXCH_LANES) - 1)
        elif addr == REG_OUT_TEST:
            self.out_test.write(lo, data & (1 << OUTPUT_LINKS) - 1)
        elif addr == REG_OUT_TEST_INJECT:
            self.injects[lo] = self.injects.get(lo, 0) | data & (1 << OUTPUT_LINKS) - 1
        else:
            kind, lane, _ = self.lane_key(addr)
            self.clears.setdefault(lo, set()).add((kind, lane))
        return OKAY

    def read(self, op, addr, lo, hi):
        """Value and response of a read, or None if the address is not ours. Status words
        depend on every cycle up to the handshake, so they are settled at the end."""
        if addr in TEST_REGISTERS:
            if any(self.register_value(addr, c) != self.register_value(addr, lo)
                   for c in range(lo, hi + 1)):
                self.block.fail(f"read of {addr:#x} at {op.cycle} meets a write of it")
            return self.register_value(addr, lo), OKAY
        if self.lane_key(addr) is None:
            return None
        self.reads.append((op, addr, lo, hi))
        return 0, OKAY

    # CHECKERS

    def _pins(self, kind):
        block = self.block
        if kind == "input":
            return block.data, block.valid
        return block.exch_data, block.exch_valid

    def _simulate(self, kind, lane, reads, end):
        """Runs one checker over every cycle and fills in its reads."""
        history = self.link_test if kind == "input" else self.exch_test
        data, valid = self._pins(kind)
        in_reset = self.block.in_reset
        by_cycle = {}
        for op, addr, lo, hi in reads:
            for cycle in range(lo, hi + 1):
                by_cycle.setdefault(cycle, []).append(op)
        results = {}              # (op, handshake) -> (value, mask)
        holds = {}                # op -> holding register values it may load
        checker = Checker()
        last = max([end] + list(by_cycle))
        for cycle in range(1, last + 1):
            if in_reset[cycle]:
                checker = Checker()
                continue
            bit = bool(history.at(cycle) >> lane & 1)
            moved = bit != bool(history.at(cycle - 1) >> lane & 1)

            # reads see the cycle before its edge
            load = None
            for op in by_cycle.get(cycle, []):
                word = (op.addr & 0xF) // 4
                value = checker.status(word)
                mask = 0xFFFFFFFF
                if word == WORD_STATE and moved:
                    mask = ~3 & 0xFFFFFFFF
                results[(id(op), cycle)] = (value & mask, mask)
                if word == WORD_WORDS_LO:
                    holds.setdefault(id(op), set()).add(checker.words >> 32)
                    if op.handshake[0] == cycle:
                        load = checker.words >> 32

            # examine the word of the pins in cycle - 1
            lost = False
            if not bit:
                checker.forget()
            else:
                if checker.state == OFF:
                    checker.state = SEARCH
                if valid[cycle - 1, lane]:
                    bits, counted, lost = checker.examine(int(data[cycle - 1, lane]))
                    if counted:
                        checker.pending.append((cycle + COUNT_DELAY, bits))

            # edge that ends the cycle
            if (kind, lane) in self.clears.get(cycle, ()):
                checker.errors = checker.words = checker.losses = 0
                checker.pending = [p for p in checker.pending if p[0] <= cycle]
            for edge, bits in [p for p in checker.pending if p[0] == cycle]:
                checker.errors = min(checker.errors + bits, ERRORS_MAX)
                checker.words = min(checker.words + 1, WORDS_MAX)
            checker.pending = [p for p in checker.pending if p[0] > cycle]
            if lost:
                checker.losses = min(checker.losses + 1, LOSSES_MAX)
            if load is not None:
                checker.hold = load
        for op, addr, lo, hi in reads:
            if len(holds.get(id(op), ())) > 1:
                self.block.fail(f"read of {addr:#x} at {op.cycle} may load the holding "
                                f"register on either side of a carry")
        return results

    def finish(self, end):
        for lane, release, source in self.lane_events:
            if self.input_events_test(lane, release) is not False:
                self.block.fail(f"{source}: a LINK_TEST write falls where the lane's counters "
                                f"move")
        groups = {}
        for op, addr, lo, hi in self.reads:
            kind, lane, _ = self.lane_key(addr)
            groups.setdefault((kind, lane), []).append((op, addr, lo, hi))
        for (kind, lane), reads in groups.items():
            results = self._simulate(kind, lane, reads, end)
            for op, addr, lo, hi in reads:
                values = [results[(id(op), cycle)] for cycle in range(lo, hi + 1)]
                if lo == hi:
                    op.data, op.mask = values[0]
                    op.seen = op.data
                else:
                    op.timed = (lo, values)
                    op.data, op.mask = values[0]

    # OUTPUT LINKS

    def out_mode(self, link, cycle):
        """(mode, word) of an output link in a cycle: FRAME, PATTERN with the word sent, or
        BLANK for valid low after the pattern until a frame starts."""
        state = self.out_state[link]
        outputs = self.block.outputs
        in_reset = self.block.in_reset
        while state["cycle"] <= cycle:
            now = state["cycle"]
            state["cycle"] += 1
            if in_reset[now]:
                state["generator"], state["blank"] = Generator(), False
                continue
            if self.out_test.at(now - 1) >> link & 1:
                word = state["generator"].take()
                if self.injects.get(now - OUT_DELAY, 0) >> link & 1:
                    word ^= 1
                state["modes"][now] = (PATTERN, word)
                state["blank"] = True
            elif state["blank"]:
                if outputs.get(now, {}).get(link, (0, 0))[1]:
                    state["blank"] = False
                else:
                    state["modes"][now] = (BLANK, None)
        return state["modes"].get(cycle, (FRAME, None))

    def test_bits(self, cycles_of_link):
        """Output test bits of a crossing, from the cycles of words 0 to 8 of each link."""
        bits = 0
        for link, cycles in enumerate(cycles_of_link):
            if any(self.out_mode(link, cycle)[0] != FRAME for cycle in cycles):
                bits |= 1 << link
        return bits

    def apply_outputs(self, end):
        """Puts the pattern words and the valid-low cycles of links under test on the pins."""
        used = self.out_test.ever()
        open_words = self.block.lut_errors.open_words
        for link in range(OUTPUT_LINKS):
            if not used >> link & 1:
                continue
            for cycle in range(end + 1):
                mode, word = self.out_mode(link, cycle)
                if mode == FRAME:
                    continue
                slot = self.block.outputs.setdefault(cycle, {})
                open_words.pop((cycle, link), None)
                if mode == PATTERN:
                    slot[link] = (word, 0)
                else:
                    slot.pop(link, None)


# STIMULUS

def stream(first, count, flips=None, gaps=(), start=0, words=None):
    """Pins {cycle: (data, valid, sof)} of pattern words sent from cycle first on.

    count words are sent, from pattern word start, with data bits of word j flipped as
    flips[j] lists them, and a valid-low cycle before every sent word whose index is in
    gaps. words gives constant or other words in place of the pattern.
    """
    flips = flips or {}
    if words is None:
        words = pattern(start + count)[start:]
    pins = {}
    cycle = first
    for index in range(count):
        if index in gaps:
            pins[cycle] = (0, 0, 0)
            cycle += 1
        word = words[index]
        for bit in flips.get(index, ()):
            word ^= 1 << bit
        pins[cycle] = (word, 1, 0)
        cycle += 1
    return pins


def status_addr(lane, word, exchange=False):
    return (REG_EXCH_PRBS_STATUS if exchange else REG_PRBS_STATUS) + 16 * lane + 4 * word


def test_write(sc, addr, value, at=None):
    """Write with its handshake in cycle at (by default the first free cycle)."""
    sc.sync()
    if at is not None:
        sc.at(at - 1)
    return sc.write(addr, value, taken_at=sc.now + 1)


def read_status(sc, lane, exchange=False):
    return [sc.read(status_addr(lane, word, exchange)) for word in range(4)]


def decoded(ops):
    """State, lock losses, errors and words of four status reads, as the model gave them."""
    state, errors, low, high = [op.data for op in ops]
    return dict(state=state & 3, losses=state >> 8 & 0xFF, errors=errors, words=high << 32 | low)


def check_test_bits(model, windows):
    """Checks the output test bits of every fragment with data against the windows
    {link: [(first pattern cycle, first cycle after the clear)]} of the case, and returns
    how many fragments were checked and which links were marked.

    A link carries valid low from the clear to the first start of a frame, so a crossing
    is marked when any of its words 0 to 8 falls between the first pattern word and that
    frame start.
    """
    from .config import DITAU_OFFSET, OUTPUT_OFFSET, SUMS_OFFSET
    offset = {6: SUMS_OFFSET, 7: DITAU_OFFSET}
    starts = {link: sorted(x.release + offset.get(link, OUTPUT_OFFSET) for x in model.crossings)
              for link in range(OUTPUT_LINKS)}
    spans = []
    for link, items in windows.items():
        for first, cleared in items:
            back = next((c for c in starts[link] if c >= cleared), None)
            if back is None:
                back = cleared + 10 ** 6
            assert back - cleared < 10, (link, back, cleared)
            spans.append((link, first, back))
    checked, marked = 0, set()
    for fragment in model.readout.fragments:
        if not fragment.data or fragment.truncated:
            continue
        trailer = fragment.words.get(fragment.length - 2)
        if trailer is None:
            continue
        xing = model.readout.xings[(fragment.l1a.lock, fragment.l1a.number)]
        bits = 0
        for link, first, back in spans:
            word0 = xing.release + offset.get(link, OUTPUT_OFFSET)
            if word0 + 8 >= first and word0 < back:
                bits |= 1 << link
        assert trailer >> 24 == bits, (fragment.l1a.number, hex(trailer), hex(bits))
        checked += 1
        marked |= {link for link in range(OUTPUT_LINKS) if bits >> link & 1}
    return checked, marked
