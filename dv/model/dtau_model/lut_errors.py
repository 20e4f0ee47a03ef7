from dataclasses import dataclass, field

import numpy as np

from . import scrub, secded
from .config import (CAL_DEFAULT, COMMIT_HOLD, CYCLES_PER_BX, ERR_LUT_DED, FRAME_WORDS,
                     JET_CAL_MAX, JET_DEFAULT, OUTPUT_OFFSET, REG_ERR_STICKY, REG_IRQ_ENABLE,
                     REG_LUT_ERR_CAPTURE, REG_LUT_ERR_COUNT)

CAL, ISO, PILEUP, SHAPE, HOE, JET = 0, 1, 2, 3, 4, 5
KIND_OF = {"cal": CAL, "iso": ISO, "pu": PILEUP, "shape": SHAPE, "hoe": HOE, "jet": JET}
DATA_BITS = {CAL: 10, ISO: 18, PILEUP: 8, SHAPE: 32, HOE: 16, JET: 20}
REPLICAS = {CAL: 4, ISO: 2, PILEUP: 1, SHAPE: 2, HOE: 2, JET: 2}
DEFAULT = {CAL: CAL_DEFAULT, ISO: 0, PILEUP: 0, SHAPE: 0, HOE: 0, JET: JET_DEFAULT}
# Summary flags, on link 1 for the tau LUTs, link 3 for the e/gamma LUTs and link 5 for jets
SEC_FLAG = {CAL: 1 << 0, ISO: 1 << 2, PILEUP: 1 << 4, SHAPE: 1 << 0, HOE: 1 << 2, JET: 1 << 0}
DED_FLAG = {CAL: 1 << 1, ISO: 1 << 3, PILEUP: 1 << 5, SHAPE: 1 << 1, HOE: 1 << 3, JET: 1 << 1}
SUMMARY_LINKS = {CAL: (1,), ISO: (1,), PILEUP: (1, 3, 5), SHAPE: (3,), HOE: (3,), JET: (5,)}

# Every lookup of a crossing is made between its release and its first output word,
# and its count, capture and sticky bit are visible a few cycles later.
LOOKUP_SPAN = OUTPUT_OFFSET
CAPTURE_LUT_HIGH = 25
REPORT_DELAY = 8
WINDOW_ARRIVAL = 2        # cycles from a window handshake to its LUT
NEVER = 1 << 40


@dataclass
class Upset:
    number: int
    cycle: int
    lut: int
    bank: int
    replica: int
    addr: int
    mask: int
    code: int = None
    gone_lo: int = NEVER      # earliest cycle at which the word may have been rewritten
    gone_hi: int = NEVER      # cycle by which it has surely been rewritten
    reported_by: int = NEVER  # uncorrectable words: surely reported by this cycle

    @property
    def single(self):
        return bin(self.mask).count("1") == 1

    @property
    def key(self):
        return (self.lut, self.bank, self.addr)


@dataclass
class Event:
    uncorrectable: bool
    lo: int
    hi: int
    certain: bool
    count: int
    capture: tuple = None     # (lut, bank, replica or None, addr)


@dataclass
class OpenWord:
    mask: int                 # bits that must match in every case
    upsets: list = field(default_factory=list)


def lut_words(cfg, lut):
    return {CAL: cfg.cal_words, ISO: cfg.iso_words, PILEUP: 8 * cfg.pileup_bins,
            SHAPE: cfg.eg_shape_words, HOE: cfg.eg_hoe_words, JET: cfg.jet_words}[lut]


def scrub_pass_cycles(cfg, lut):
    """One address of every replica at least once per crossing."""
    return lut_words(cfg, lut) * CYCLES_PER_BX


class LutErrors:
    """Upsets injected by the testbench and what the specification says they cause."""

    def __init__(self, block):
        self.block = block
        self.cfg = block.cfg
        stim = block.stim
        self.planned = sorted(getattr(stim, "upsets", []), key=lambda u: u.number)
        self.irq_checks = dict(getattr(stim, "irq_checks", {}))
        self.by_word = {}         # (lut, bank, addr) -> every upset of that word
        self.ded_keys = set()
        self.cycle = 0
        self.uncorrectable = []   # every uncorrectable upset, for the scrub reports
        self.events = []
        self.count_clear = (-1, -1)
        self.capture_clear = (-1, -1)
        self.word_checks = {}     # cycle -> [(lut, bank, replica, addr, note)]
        self.k_lines = []         # (cycle, lut, bank, replica, addr, code)
        self.open_words = {}      # (cycle, link) -> OpenWord or "crc"
        self.pending_writes = []  # (op, lut, bank, addr)
        self.swaps = []
        self.deferred = []        # LUT_ERR_COUNT and LUT_ERR_CAPTURE reads
        self.window_reads = []    # ((lo, hi), cycle) of every window read
        self.irq_seen = []
        self.releases = []        # every release, for the scrub schedule
        self.accesses = []        # (op, lut, bank, index, write) of every issued LUT window access

        # Lookups look ahead, so upsets are known from the start and count from their cycle.
        for item in self.planned:
            self.by_word.setdefault(item.key, []).append(item)
            if not item.single:
                self.ded_keys.add(item.key)

    # STORED WORDS

    def data(self, lut, bank, addr):
        block = self.block
        if lut == CAL:
            return int(block.cal[bank][addr])
        if lut == ISO:
            return int(block.iso[bank][addr])
        if lut == SHAPE:
            return int(block.shape[bank][addr])
        if lut == HOE:
            return int(block.hoe[bank][addr])
        if lut == JET:
            return int(block.jet[bank][addr])
        return int(block.pileup[bank][addr // 32, addr % 32])

    def clean_code(self, lut, bank, addr):
        return secded.encode(self.data(lut, bank, addr), DATA_BITS[lut])

    def upsets_on(self, lut, bank, addr, replica=None, planned=False):
        """Upsets of a word that may still be in place, and those still to come if planned."""
        return [u for u in self.by_word.get((lut, bank, addr), [])
                if u.gone_hi > self.cycle and (replica is None or u.replica == replica)
                and (planned or u.cycle < self.cycle or u.code is not None)]

    def active(self):
        return [u for words in self.by_word.values() for u in words
                if u.gone_hi > self.cycle and u.code is not None]

    # MAIN LOOP

    def step(self, cycle):
        self.cycle = cycle
        self._settle()
        injected = []
        while self.planned and self.planned[0].cycle == cycle:
            injected.append(self.planned.pop(0))
            self._inject(injected[-1], cycle)
        self._poisoned(injected, cycle)
        for check in self.word_checks.pop(cycle, []):
            self._word_check(cycle, *check)
        if cycle in self.irq_checks:
            self._irq_check(cycle, self.irq_checks.pop(cycle))

    def _inject(self, upset, cycle):
        cfg = self.cfg
        if upset.lut == PILEUP and not cfg.has_pileup:
            self.block.fail(f"upset {upset.number}: no pile-up LUT in the {cfg.name} build")
            return
        if not self.block.init_done:
            self.block.fail(f"upset {upset.number} at {cycle} before the LUT init pass is done")
            return
        if [u for u in self.upsets_on(upset.lut, upset.bank, upset.addr, upset.replica)
                if u is not upset]:
            self.block.fail(f"upset {upset.number} at {cycle} meets an earlier upset of its word")
            return
        clean = self.clean_code(upset.lut, upset.bank, upset.addr)
        self.k_lines.append((cycle, upset.lut, upset.bank, upset.replica, upset.addr, clean))
        upset.code = clean ^ upset.mask
        status = secded.decode(upset.code, DATA_BITS[upset.lut])[1]
        if status == secded.OK:
            self.block.fail(f"upset {upset.number}: mask {upset.mask:#x} leaves a valid codeword")
            return
        if upset.single != (status == secded.CORRECTED):
            self.block.fail(f"upset {upset.number}: mask {upset.mask:#x} decodes as {status}")
            return
        bound = scrub_pass_cycles(cfg, upset.lut)
        if upset.single:
            upset.gone_lo = cycle + 1
            upset.gone_hi = cycle + bound
            self._check_word_at(upset.gone_hi + 1, upset, "rewritten within one scrub pass")
            self.events.append(Event(False, cycle, upset.gone_hi + REPORT_DELAY, False, 1))
        else:
            upset.reported_by = cycle + bound + REPORT_DELAY
            self.uncorrectable.append(upset)
            self.ded_keys.add(upset.key)
            self.block.set_sticky(ERR_LUT_DED, cycle, upset.reported_by,
                                  f"scrub of upset {upset.number}")
            upset.touch = self.block.touches[-1]

    def _poisoned(self, injected, cycle):
        """A replica of the active bank with every word uncorrectable is reported at the
        first scrub read, which comes within the next crossing."""
        groups = {}
        for item in injected:
            if not item.single and item.code is not None:
                groups.setdefault((item.lut, item.bank, item.replica), []).append(item)
        for (lut, bank, replica), items in groups.items():
            if len(items) < lut_words(self.cfg, lut) or bank != self.block.active_bank:
                continue
            first = cycle + 2 * CYCLES_PER_BX + REPORT_DELAY
            for item in items:
                item.group_reported_by = first
                item.touch.hi = min(item.touch.hi, first)

    def _check_word_at(self, cycle, upset, note):
        item = (upset.lut, upset.bank, upset.replica, upset.addr, note)
        self.word_checks.setdefault(cycle, []).append(item)
        upset.check = (cycle, item)

    def _word_check(self, cycle, lut, bank, replica, addr, note):
        if cycle > self.block.stim.end:
            return
        upsets = self.upsets_on(lut, bank, addr, replica)
        if any(u.gone_lo <= cycle < u.gone_hi for u in upsets) or any(
                w[1:] == (lut, bank, addr) for w in self.pending_writes):
            self.block.fail(f"word check at {cycle} ({note}) is open to the scrubber or a write")
            return
        ded = [u for u in upsets if not u.single and u.gone_lo > cycle]
        code = ded[0].code if ded else self.clean_code(lut, bank, addr)
        self.k_lines.append((cycle, lut, bank, replica, addr, code))

    def defer_read(self, op, addr, interval):
        self.deferred.append((op, addr, interval, self.count_clear, self.capture_clear))

    def schedule(self):
        """The scrub schedule up to the last LUT_ERR_COUNT or LUT_ERR_CAPTURE read."""
        block = self.block
        cycle0 = block.reset_release + scrub.CYCLE0_DELAY
        stop = max(interval[1] for _, _, interval, _, _ in self.deferred)
        accesses = []
        for op, lut, bank, index, write in self.accesses:
            if op.start is None or op.end is None or op.start[0] < cycle0:
                continue
            # An access reaches its LUT two cycles after its handshake, or later behind the
            # access ahead of it, and the schedule lets it wait there for a free cycle.
            first = op.handshake[0] + WINDOW_ARRIVAL
            last = min(op.end[1], op.handshake[1] + WINDOW_ARRIVAL)
            accesses.append((first, last, lut, bank, index, write))
        releases = [r for r in self.releases if r[0] >= cycle0]
        upsets = [u for u in getattr(block.stim, "upsets", []) if u.code is not None]
        return scrub.Schedule(self.cfg, cycle0, releases, upsets, accesses, stop)

    def finish(self, end):
        results = None
        if self.deferred:
            results = self.schedule().results
        for op, addr, (lo, hi), count_clear, capture_clear in self.deferred:
            if addr == REG_LUT_ERR_COUNT:
                clear = count_clear
                value = self._count_value(results, op, lo, hi, clear)
            else:
                clear = capture_clear
                value = scrub.capture_exact(results, lo, hi, clear)
                span = scrub.capture_range(results, lo, hi, clear) if value is None else None
                if span is not None:
                    # Only the scrub address is open, so both halves are checked as ranges.
                    op.kind = "N"
                    op.data, op.mask = span
                    if op.expect_data is not None:
                        self.block.fail(f"R {addr:#x} at {op.cycle}: case expects one value, "
                                        f"the model gives {span[0]:#010x} to {span[1]:#010x}")
                    continue
                if value is None:
                    value = self.capture_value(lo, hi, clear)
            if value is None:
                # Take the value at the AR handshake cycle that the testbench sees.
                values = []
                for cycle in range(lo, hi + 1):
                    if addr == REG_LUT_ERR_COUNT:
                        values.append(self._count_value(results, op, cycle, cycle, clear))
                    else:
                        values.append(self._capture_value(results, cycle, cycle, clear))
                if None in values:
                    self._timing_failure(results, op, addr, lo, hi, clear)
                    continue
                op.timed = (lo, values)
                value = values[0]
                if op.expect_data is not None:
                    self.block.fail(f"R {addr:#x} at {op.cycle}: case expects one value, "
                                    f"the model gives one per AR handshake cycle")
            op.data, op.mask = value[0] & value[1], value[1]
            if op.expect_data is not None and (op.expect_data & op.mask) != op.data:
                self.block.fail(f"R {addr:#x} at {op.cycle}: case expects "
                                f"{op.expect_data:#010x}, model gives {op.data:#010x} "
                                f"mask {op.mask:#010x}")
        for (lo, hi), queued in self.window_reads:
            for swap in self.swaps:
                if lo - 2 <= swap <= hi + 2:
                    self.block.fail(f"window read at {queued} in [{lo}, {hi}] meets the swap "
                                    f"at {swap}")
        for cycle, value, seen in self.irq_seen:
            self._irq_races(cycle)
            if seen != value:
                self.block.fail(f"irq check at {cycle}: case expects {value}, model gives {seen}")
        for upset in self.active():
            if not upset.single and upset.gone_lo > end:
                self.k_lines.append((end, upset.lut, upset.bank, upset.replica, upset.addr,
                                     upset.code))
        for upset in self.planned:
            self.block.fail(f"upset {upset.number} at {upset.cycle} is after END or in reset")

    def _count_bounds(self, results, lo, hi, clear):
        low, high = scrub.count_bounds(results, lo, hi, clear)
        # the looser pass bounds cross-check the schedule
        bound_low, bound_high = self.count_range(lo, hi, clear)
        low = [max(a, b) for a, b in zip(low, bound_low)]
        high = [min(a, b) for a, b in zip(high, bound_high)]
        return low, high

    def _count_value(self, results, op, lo, hi, clear):
        """(value, mask) of LUT_ERR_COUNT for a read taken in [lo, hi], or None if open."""
        low, high = self._count_bounds(results, lo, hi, clear)
        if low[0] > high[0] or low[1] > high[1]:
            self.block.fail(f"R {REG_LUT_ERR_COUNT:#x} at {op.cycle}: count bounds cross, "
                            f"{low} above {high}")
        if low != high:
            return None
        return low[0] | low[1] << 16, 0xFFFFFFFF

    def _capture_value(self, results, lo, hi, clear):
        capture = scrub.capture_exact(results, lo, hi, clear)
        if capture is None:
            capture = self.capture_value(lo, hi, clear)
        return capture

    def _timing_failure(self, results, op, addr, lo, hi, clear):
        if addr == REG_LUT_ERR_CAPTURE:
            self.block.fail(f"R {addr:#x} at {op.cycle}: LUT_ERR_CAPTURE depends on timing")
            return
        low, high = self._count_bounds(results, lo, hi, clear)
        self.block.fail(f"R {addr:#x} at {op.cycle}: LUT_ERR_COUNT depends on timing, "
                        f"from {low} to {high}")

    def reset(self, cycle):
        if self.active():
            self.block.fail(f"reset at {cycle} with upsets in place")
        self.by_word = {}
        self.ded_keys = set()
        self.events = []
        self.count_clear = self.capture_clear = (cycle, cycle)

    # SWAP

    def swap(self, cycle):
        self.swaps.append(cycle)
        for upset in self.active():
            if upset.single and upset.gone_hi >= cycle:
                # The scrub of either bank may start its pass again at the swap.
                bound = scrub_pass_cycles(self.cfg, upset.lut)
                upset.gone_hi = max(upset.gone_hi, cycle + COMMIT_HOLD + bound)
                at, item = upset.check
                self.word_checks[at].remove(item)
                self._check_word_at(upset.gone_hi + 1, upset, "rewritten after the swap")

    # WINDOW ACCESSES

    def window_write(self, op, kind, bank, index):
        lut = KIND_OF[kind]
        self.pending_writes.append((op, lut, bank, index))
        self.accesses.append((op, lut, bank, index, True))
        for upset in self.upsets_on(lut, bank, index):
            if not upset.single:
                if upset.reported_by > op.start[0]:
                    self.block.fail(f"window write at {op.cycle} may remove upset "
                                    f"{upset.number} before it is surely reported")
                # still the uncorrectable word, never written back, up to the write
                self.k_lines.append((op.start[0] - 1, lut, bank, upset.replica, index,
                                     upset.code))
            upset.gone_lo = min(upset.gone_lo, op.start[0])

    def _settle(self):
        for op, lut, bank, addr in [w for w in self.pending_writes if w[0].end is not None]:
            self._write_landed(op, lut, bank, addr)
        self.pending_writes = [w for w in self.pending_writes if w[0].end is None]

    def _write_landed(self, op, lut, bank, addr):
        for upset in self.upsets_on(lut, bank, addr):
            upset.gone_hi = min(upset.gone_hi, op.end[1])
        for replica in range(REPLICAS[lut]):
            self.word_checks.setdefault(op.end[1] + 1, []).append(
                (lut, bank, replica, addr, f"window write at {op.cycle}"))

    def window_read(self, kind, bank, index, start):
        """Response of a window read: SLVERR when replica 0 holds an uncorrectable word."""
        lut = KIND_OF[kind]
        for upset in self.upsets_on(lut, bank, index, 0):
            if upset.single or upset.gone_lo <= start:
                continue
            if upset.cycle > start - 4:
                self.block.fail(f"window read at {start} too close to upset {upset.number}")
            # Whether a window read reports the word is left open, so it may count.
            self.events.append(Event(True, start, start + 80 + REPORT_DELAY, False, 1,
                                     (lut, bank, 0, index)))
            return False
        return True

    # LOOKUPS OF ONE CROSSING

    def effective(self, bank, release):
        """LUT contents that the lookups of a crossing released at release return."""
        block = self.block
        # calibration port p reads replica p, so each replica gets a table of its own
        cal = np.array([block.cal[bank] for _ in range(REPLICAS[CAL])], dtype=np.int64)
        iso = block.iso[bank].copy()
        pileup = block.pileup[bank].copy()
        shape = block.shape[bank].copy()
        hoe = block.hoe[bank].copy()
        jet = block.jet[bank].copy()
        for key in [k for k in self.ded_keys if k[1] == bank]:
            lut, _, addr = key
            if lut == CAL:
                for replica in range(REPLICAS[CAL]):
                    if self._uncorrectable(key, release, replica) == "all":
                        cal[replica][addr] = DEFAULT[CAL]
            elif self._uncorrectable(key, release) == "all":
                if lut == PILEUP:
                    pileup[addr // 32, addr % 32] = 0
                elif lut == SHAPE:
                    shape[addr] = DEFAULT[SHAPE]
                elif lut == HOE:
                    hoe[addr] = DEFAULT[HOE]
                elif lut == JET:
                    jet[addr] = DEFAULT[JET]
        return cal, iso, pileup, shape, hoe, jet

    def _uncorrectable(self, key, release, replica=None):
        """"all" when every replica that may serve the lookup surely holds an uncorrectable
        word during the lookups, "none" when none can, and "mixed" otherwise."""
        lut, bank, addr = key
        end = release + LOOKUP_SPAN
        sure = set()
        maybe = set()
        for upset in self.upsets_on(lut, bank, addr, replica, planned=True):
            if upset.single:
                continue
            if upset.cycle <= release and upset.gone_lo > end:
                sure.add(upset.replica)
            elif upset.cycle <= end and upset.gone_hi >= release:
                maybe.add(upset.replica)
        if len(sure) == (REPLICAS[lut] if replica is None else 1):
            return "all"
        if not sure and not maybe:
            return "none"
        return "mixed"

    def _correctable(self, key, release, replica=None):
        """(possible, upsets) for single-bit upsets a lookup may meet. upsets is the list that,
        all still in place at the output, proves that the lookup met one of them."""
        lut, bank, addr = key
        end = release + LOOKUP_SPAN
        possible = [u for u in self.upsets_on(lut, bank, addr, replica, planned=True)
                    if u.single and u.cycle <= end and u.gone_hi >= release]
        if not possible:
            return False, []
        sure = [u for u in possible if u.cycle <= release]
        replicas = REPLICAS[lut] if replica is None else 1
        if len({u.replica for u in sure}) == replicas and len(sure) == len(possible):
            return True, sure
        return True, []

    def after_lookup(self, xing, result, release, first_word):
        cfg = self.cfg
        bank = xing.bank
        self.releases.append((release, bank, xing.lut_ready,
                              [(c.phi, c.cal_addr, c.row_rank) for c in result.kept],
                              [c.iso_addr for c in result.sent], result.ntt_comp,
                              [(c.shape_addr, c.hoe_addr) for c in result.eg_sent],
                              [j.lut_addr for j in result.jet_sent]))
        flags = {1: 0, 3: 0, 5: 0}
        open_bits = {1: 0, 3: 0, 5: 0}
        proof = {1: [], 3: [], 5: []}
        proof_ok = {1: True, 3: True, 5: True}

        def lookups(lut, addresses):
            """Yields the (addr, replica) reads that were uncorrectable. The replica is None
            where any replica may serve the lookup."""
            counts = {}
            for read in addresses:
                read = read if isinstance(read, tuple) else (read, None)
                counts[read] = counts.get(read, 0) + 1
            links = SUMMARY_LINKS[lut]
            for (addr, replica), count in counts.items():
                key = (lut, bank, addr)
                state = self._uncorrectable(key, release, replica)
                if state == "mixed" and lut == PILEUP and not result.grid.any():
                    # Every crossing reads the pile-up LUT, so one in flight at the upset may
                    # or may not meet it. With no tower its only trace is the flag.
                    for link in links:
                        open_bits[link] |= DED_FLAG[lut]
                        proof_ok[link] = False
                    self.events.append(Event(True, release, release + LOOKUP_SPAN + REPORT_DELAY,
                                             False, count, (lut, bank, 0, addr)))
                elif state == "mixed":
                    self.block.fail(f"crossing at {release}: lookup of LUT {lut} bank {bank} "
                                    f"address {addr} depends on the read port or the time")
                elif state == "all":
                    for link in links:
                        flags[link] |= DED_FLAG[lut]
                    self.events.append(Event(True, release, release + LOOKUP_SPAN + REPORT_DELAY,
                                             True, count, (lut, bank, replica, addr)))
                    reported = release + LOOKUP_SPAN + REPORT_DELAY
                    self.block.set_sticky(ERR_LUT_DED, release, reported,
                                          f"lookup in crossing at {release}")
                    for upset in self.upsets_on(lut, bank, addr, replica):
                        upset.reported_by = min(upset.reported_by, reported)
                        if hasattr(upset, "touch"):
                            upset.touch.hi = min(upset.touch.hi, reported)
                    yield addr, replica
                possible, sure = self._correctable(key, release, replica)
                if possible:
                    for link in links:
                        open_bits[link] |= SEC_FLAG[lut]
                        flags[link] |= SEC_FLAG[lut]
                        if sure:
                            proof[link].extend(u.number for u in sure)
                        else:
                            proof_ok[link] = False
                    self.events.append(Event(False, release, release + LOOKUP_SPAN + REPORT_DELAY,
                                             False, count))

        if xing.lut_ready:
            # calibration port p serves the seed of pre-sort rank p in its row
            cal_bad = set(lookups(CAL, [(c.cal_addr, c.row_rank) for c in result.kept]))
            for cand in result.kept:
                if (cand.cal_addr, cand.row_rank) in cal_bad:
                    cand.q_lut = True
            # isolation and e/gamma ranks each read the replica of their port
            ports = [scrub.rank_slot(cfg, rank)[1] for rank in range(cfg.num_out)]
            iso_bad = set(lookups(ISO, [(c.iso_addr, p) for c, p in zip(result.sent, ports)]))
            for cand, port in zip(result.sent, ports):
                if (cand.iso_addr, port) in iso_bad:
                    cand.q_lut = True
                    cand.tight = cand.loose = False
            if cfg.has_pileup:
                row = 32 * result.ntt_comp
                if list(lookups(PILEUP, [row + i for i in range(cfg.pileup_bins)])):
                    for cand in result.sent + result.eg_sent + result.jet_sent:
                        cand.q_lut = True
            eg_ports = list(zip(result.eg_sent, ports))
            shape_bad = set(lookups(SHAPE, [(c.shape_addr, p) for c, p in eg_ports]))
            hoe_bad = set(lookups(HOE, [(c.hoe_addr, p) for c, p in eg_ports]))
            for cand, port in eg_ports:
                if (cand.shape_addr, port) in shape_bad or (cand.hoe_addr, port) in hoe_bad:
                    cand.q_lut = True
                    cand.shape_pass = cand.hoe_pass = False

            # an uncorrectable jet word gives both default factors on its port only
            jet_ports = list(zip(result.jet_sent, ports))
            jet_bad = set(lookups(JET, [(j.lut_addr, p) for j, p in jet_ports]))
            for jet, port in jet_ports:
                if (jet.lut_addr, port) in jet_bad or (jet.lut_addr, None) in jet_bad:
                    jet.q_lut = True
                    jet.factor = CAL_DEFAULT
                    jet.cal_et = min((jet.raw_et * jet.factor) >> 8, JET_CAL_MAX)
        result.lut_flags = flags[1]
        result.eg_lut_flags = flags[3]
        result.jet_lut_flags = flags[5]
        if first_word is None:
            return
        summary = first_word + FRAME_WORDS - 2
        for link in (1, 3, 5):
            if open_bits[link]:
                self.open_words[(summary, link)] = OpenWord(
                    0xFFFFFFFF & ~open_bits[link],
                    sorted(set(proof[link])) if proof_ok[link] else [])
                self.open_words[(summary + 1, link)] = "crc"

    # REGISTERS

    def _sources(self):
        """Uncorrectable words that the scrubber reports again on every pass."""
        return [(u, u.cycle, u.gone_lo, u.gone_hi) for u in self.uncorrectable]

    def count_range(self, lo, hi, clear):
        clear_lo, clear_hi = clear
        low = [0, 0]
        high = [0, 0]
        for event in self.events:
            field_index = int(event.uncorrectable)
            if event.certain and event.lo > clear_hi and event.hi < lo:
                low[field_index] += event.count
            if event.hi >= clear_lo and event.lo <= hi:
                high[field_index] += event.count
        for upset, start, gone_lo, gone_hi in self._sources():
            bound = scrub_pass_cycles(self.cfg, upset.lut)
            words = lut_words(self.cfg, upset.lut)
            first, last = max(start, clear_hi + 1), min(gone_lo, lo - REPORT_DELAY)
            if last > first:
                low[1] += (last - first) // bound
            first, last = max(start, clear_lo), min(gone_hi, hi)
            if last >= first:
                high[1] += 1 + (last - first) // words
        return [min(v, 0xFFFF) for v in low], [min(v, 0xFFFF) for v in high]

    def capture_value(self, lo, hi, clear):
        """(value, mask) of LUT_ERR_CAPTURE for a read in [lo, hi], or None if open."""
        clear_lo, clear_hi = clear
        found = []   # (earliest, surely_by, capture)
        for event in self.events:
            if event.uncorrectable and event.hi >= clear_lo and event.lo <= hi:
                surely = event.hi if event.certain and event.lo > clear_hi else NEVER
                found.append((event.lo, surely, event.capture))
        for upset, start, gone_lo, gone_hi in self._sources():
            if gone_hi < clear_lo or start > hi:
                continue
            bound = scrub_pass_cycles(self.cfg, upset.lut)
            surely = max(start, clear_hi + 1) + bound + REPORT_DELAY
            if clear_hi < start and hasattr(upset, "group_reported_by"):
                surely = upset.group_reported_by
            if surely > gone_lo:
                surely = NEVER
            found.append((start, surely, (upset.lut, upset.bank, upset.replica, upset.addr)))
        if not found:
            return 0, 0xFFFFFFFF
        first = min(found, key=lambda f: f[1])
        if first[1] >= lo:
            return None
        rivals = [f[2] for f in found if f[0] <= first[1]]

        # fields that differ between the possible first reports are left open
        value = 1 << 31
        mask = 0xFFFFFFFF
        for index, (lsb, width) in enumerate(((29, 2), (28, 1), (26, 2), (0, 11))):
            values = {r[index] for r in rivals}
            if len(values) == 1 and None not in values:
                value |= capture_field(index, values.pop(), lsb)
            else:
                mask &= ~(((1 << width) - 1) << lsb)
                if index == 0:
                    mask &= ~(1 << CAPTURE_LUT_HIGH)
        if ((mask >> 28) & 7) != 7 or not mask >> CAPTURE_LUT_HIGH & 1:
            return None
        return value, mask

    def clear_count(self, lo, hi):
        self.count_clear = (lo, hi)

    def clear_capture(self, lo, hi):
        # A word left in place is found again by a later lookup or scrub read, which the
        # scrub schedule places exactly, so the register may be cleared under it.
        self._settle()
        self.capture_clear = (lo, hi)

    def clear_sticky(self, lo, hi, bits):
        self._settle()
        if bits >> ERR_LUT_DED & 1:
            for upset, start, gone_lo, gone_hi in self._sources():
                if gone_hi >= lo:
                    self.block.fail(f"LUT sticky bit cleared at {lo} while upset {upset.number} "
                                    f"is still reported")

    def _irq_check(self, cycle, value):
        block = self.block
        seen = int(block.regs[REG_ERR_STICKY] & block.regs[REG_IRQ_ENABLE] != 0)
        self.irq_seen.append((cycle, value, seen))

    def _irq_races(self, cycle):
        block = self.block
        for t in block.touches:
            if t.key in (REG_ERR_STICKY, REG_IRQ_ENABLE) and t.changed and \
                    t.lo - 2 <= cycle <= t.hi + 4:
                block.fail(f"irq check at {cycle} races {t.source}")
                return
        for op in block.stim.axi:
            if op.addr in (REG_ERR_STICKY, REG_IRQ_ENABLE) and op.kind == "W" and op.start:
                end = op.end[1] if op.end else NEVER
                if op.start[0] - 2 <= cycle <= end + 4:
                    block.fail(f"irq check at {cycle} races the write at {op.cycle}")
                    return


def capture_field(index, field_value, lsb):
    """LUT_ERR_CAPTURE bits of one field. The LUT code is split: its low two bits sit at
    [30:29] and its high bit at [25]."""
    if index == 0:
        return (field_value & 3) << lsb | (field_value >> 2 & 1) << CAPTURE_LUT_HIGH
    return field_value << lsb


# SCENARIO SIDE

def upset(sc, lut, bank, replica, addr, bits):
    """Flips the given codeword bits of one stored word at the current cycle."""
    lut = KIND_OF.get(lut, lut)
    mask = 0
    for bit in bits:
        mask ^= 1 << bit
    sc.__dict__.setdefault("upset_list", []).append(
        Upset(None, sc.now, lut, bank, replica, addr, mask))


def upset_all_replicas(sc, lut, bank, addr, bits):
    lut = KIND_OF.get(lut, lut)
    for replica in range(REPLICAS[lut]):
        upset(sc, lut, bank, replica, addr, bits)


def check_irq(sc, value):
    sc.__dict__.setdefault("irq_list", {})[sc.now] = value


def attach(sc, stim):
    upsets = sorted(getattr(sc, "upset_list", []), key=lambda u: u.cycle)
    for number, item in enumerate(upsets):
        item.number = number
    stim.upsets = upsets
    stim.irq_checks = dict(getattr(sc, "irq_list", {}))


def drive_events(sc):
    model = sc.model
    events = []
    for cycle, lut, bank, replica, addr, code in model.lut_errors.k_lines:
        events.append((cycle, 0, f"{cycle} K {lut} {bank} {replica} {addr} {code:x}"))
    for item in sc.stim.upsets:
        events.append((item.cycle, 1, f"{item.cycle} U {item.lut} {item.bank} {item.replica} "
                                      f"{item.addr} {item.mask:x}"))
    for cycle, value in sc.stim.irq_checks.items():
        events.append((cycle, 0, f"{cycle} IRQ {value}"))
    return events


def expect_line(model, cycle, link, word, first):
    opened = model.lut_errors.open_words.get((cycle, link))
    if opened is None:
        return f"{cycle} O {link} {word:08x} {first}"
    if opened == "crc":
        return f"{cycle} C {link} {first}"
    proof = "".join(f" {number}" for number in opened.upsets)
    return f"{cycle} M {link} {word:08x} {opened.mask:08x} {first}{proof}"
