from dataclasses import dataclass, field

CAL, ISO, PILEUP, SHAPE, HOE, JET = 0, 1, 2, 3, 4, 5
REPLICAS = {CAL: 4, ISO: 2, PILEUP: 1, SHAPE: 2, HOE: 2, JET: 2}
EGAMMA = (SHAPE, HOE)
CAPTURE_LUT_HIGH = 25

# Block cycle 0 begins two edges after rst_ni rises.
CYCLE0_DELAY = 2

# Lookup slots after the release
CAL_LOOKUP = 29
ISO_LOOKUP = 43
PILEUP_LOOKUP = 13
EG_LOOKUP = 43
JET_LOOKUP = 43

# Counting pipeline
PASS_DELAY = 3      # events found in cycle t reach the backlog in t + 3
READ_DELAY = 2      # an event passed in c is seen by a read taken in c + 2
CAPTURE_DELAY = 4   # capture written on the edge that ends t + 4

# Window accesses, in cycles after the issue
WRITE_RESPONSE = 2  # BVALID rises
READ_RESPONSE = 3   # RVALID rises

MAX_WORLDS = 1024
MAX_COMBINATIONS = 4096


@dataclass
class Found:
    cycle: int
    uncorrectable: bool
    order: tuple              # position among the reads of its cycle
    capture: tuple            # (lut, bank, replica or None, addr)
    count: int = 1            # None when the read may or may not find the error
    first: int = None         # earliest cycle, for a lookup whose slot has no fixed cycle

    @property
    def earliest(self):
        return self.cycle if self.first is None else self.first


@dataclass
class World:
    addr: int = 0
    last_pair: int = -10
    ready: int = -10          # earliest arrival of the next window access
    issued: tuple = ()        # indices of window accesses already issued
    found: list = field(default_factory=list)
    errors: dict = field(default_factory=dict)    # (replica, addr) -> "single" or "double"
    clearing: dict = field(default_factory=dict)  # (replica, addr) -> cycle it is clean from
    window_now: bool = False

    def key(self):
        return (self.addr, self.last_pair, self.ready, self.issued, self.window_now,
                tuple((f.cycle, f.uncorrectable, f.capture) for f in self.found),
                tuple(sorted(self.errors.items())), tuple(sorted(self.clearing.items())))

    def copy(self):
        return World(self.addr, self.last_pair, self.ready, self.issued, list(self.found),
                     dict(self.errors), dict(self.clearing))


@dataclass
class BankResult:
    worlds: list
    open_from: int            # events from this cycle on are not decided


def scrub_order(cfg, lut):
    if lut == CAL:
        return list(range(cfg.cal_words))
    if lut == ISO:
        return list(range(cfg.iso_words))
    if lut == SHAPE:
        return list(range(cfg.eg_shape_words))
    if lut == HOE:
        return list(range(cfg.eg_hoe_words))
    if lut == JET:
        return list(range(cfg.jet_words))
    return [32 * b + i for b in range(8) for i in range(cfg.pileup_bins)]


def init_words(cfg, lut):
    return {CAL: cfg.cal_words, ISO: cfg.iso_words, PILEUP: 8, SHAPE: cfg.eg_shape_words,
            HOE: cfg.eg_hoe_words, JET: cfg.jet_words}[lut]


def rank_slot(cfg, rank):
    """Lookup step and port of a sent rank, for isolation, both e/gamma LUTs and jets. Port p
    reads replica p."""
    half = cfg.num_out // 2
    return rank % half, rank // half


class Schedule:
    """Scrub pairs, lookups and their error events, cycle by cycle, as the Interface
    specification gives them. Window accesses whose issue cycle the model knows only
    within an interval branch the schedule into worlds."""

    def __init__(self, cfg, cycle0, releases, upsets, accesses, stop):
        self.cfg = cfg
        self.cycle0 = cycle0
        # (release, bank, lut_ready, [(row, cal addr, port)], [iso addr by rank], ntt bin,
        #  [(shape addr, H/E addr) by e/gamma rank], [jet addr by jet rank])
        self.releases = releases
        self.upsets = upsets
        self.accesses = accesses      # (lo, hi, lut, bank, index, write)
        self.stop = stop
        self.results = {}
        luts = (CAL, ISO, PILEUP, SHAPE, HOE, JET) if cfg.has_pileup else (CAL, ISO, SHAPE, HOE, JET)
        for lut in luts:
            for bank in (0, 1):
                self.results[(lut, bank)] = self._bank(lut, bank)

    # LOOKUPS

    def _lookup_cycles(self, lut, bank):
        cycles = set()
        if lut == PILEUP:
            return cycles
        for release, xbank, *_ in self.releases:
            if xbank != bank:
                continue
            if lut == CAL:
                cycles.update(release + CAL_LOOKUP + i for i in range(self.cfg.core_rows))
            elif lut == ISO:
                cycles.update(release + ISO_LOOKUP + k for k in range(self.cfg.num_out // 2))
            elif lut == JET:
                cycles.update(release + JET_LOOKUP + k for k in range(self.cfg.num_out // 2))
            else:
                cycles.update(release + EG_LOOKUP + k for k in range(self.cfg.num_out // 2))
        return cycles

    def _lookups_at(self, lut, bank):
        """cycle -> [(first cycle, last cycle, addr, replica)] of candidate lookups, keyed by
        their last cycle."""
        found = {}
        for release, xbank, ready, cal, iso, ntt_bin, eg, jet in self.releases:
            if xbank != bank:
                continue
            if lut == CAL:
                for row, addr, port in cal:
                    at = release + CAL_LOOKUP + row
                    found.setdefault(at, []).append((at, at, addr, port))
            elif lut == ISO:
                for rank, addr in enumerate(iso):
                    step, port = rank_slot(self.cfg, rank)
                    at = release + ISO_LOOKUP + step
                    found.setdefault(at, []).append((at, at, addr, port))
            elif lut in EGAMMA:
                for rank, (shape_addr, hoe_addr) in enumerate(eg):
                    step, port = rank_slot(self.cfg, rank)
                    at = release + EG_LOOKUP + step
                    addr = shape_addr if lut == SHAPE else hoe_addr
                    found.setdefault(at, []).append((at, at, addr, port))
            elif lut == JET:
                for rank, addr in enumerate(jet):
                    step, port = rank_slot(self.cfg, rank)
                    at = release + JET_LOOKUP + step
                    found.setdefault(at, []).append((at, at, addr, port))
            elif ready:
                at = release + PILEUP_LOOKUP
                for i in range(self.cfg.pileup_bins):
                    found.setdefault(at, []).append((at, at, 32 * ntt_bin + i, 0))
            elif ready is None:
                at = release + PILEUP_LOOKUP
                found.setdefault(at, []).append((at, at, None, 0))
        return found

    # ONE BANK

    def _bank(self, lut, bank):
        cfg = self.cfg
        start = self.cycle0 + init_words(cfg, lut)
        order = scrub_order(cfg, lut)
        lookups = self._lookup_cycles(lut, bank)
        candidates = self._lookups_at(lut, bank)
        upsets = {}
        for u in self.upsets:
            if u.lut == lut and u.bank == bank:
                upsets.setdefault(u.cycle, []).append(u)
        accesses = [(i, a) for i, a in enumerate(self.accesses) if a[2] == lut and a[3] == bank]
        replicas = REPLICAS[lut]
        open_from = 1 << 40
        changed = {}              # (replica, addr) -> last cycle its error state may have changed

        worlds = [World()]
        begin = min([start] + list(upsets) + [a[0] for _, a in accesses])
        for t in range(begin, self.stop + 1):
            # rewrites land on the edge that ends the write-back cycle
            for w in worlds:
                for key in [k for k, at in w.clearing.items() if at == t]:
                    del w.clearing[key]
                    w.errors.pop(key, None)

            # upsets land before the reads of their cycle
            for u in upsets.get(t, []):
                for w in worlds:
                    w.errors[(u.replica, u.addr)] = "single" if u.single else "double"
                    w.clearing.pop((u.replica, u.addr), None)
                changed[(u.replica, u.addr)] = t

            # the oldest window access not yet issued may be issued now
            branched = []
            for w in worlds:
                # accesses issue in order, so the issued ones are a prefix
                done = len(w.issued)
                if done >= len(accesses):
                    branched.append(w)
                    continue
                i, (lo, hi, _, _, index, write) = accesses[done]

                # An access waits out the init pass, the lookups and the second cycle of
                # every pair, whether or not that pair writes back.
                if max(lo, w.ready, start) > t or t in lookups or w.last_pair == t - 1:
                    branched.append(w)
                    continue
                issue = w.copy()
                issue.issued = w.issued + (i,)
                issue.window_now = True
                issue.ready = t + (WRITE_RESPONSE if write else READ_RESPONSE) + 1
                if write:
                    for r in range(replicas):
                        issue.errors.pop((r, index), None)
                        issue.clearing.pop((r, index), None)
                        changed[(r, index)] = t
                branched.append(issue)
                if t < hi:
                    branched.append(w)
            if len(branched) > len(worlds):
                worlds = self._merge(branched)
            else:
                worlds = branched
            if len(worlds) > MAX_WORLDS:
                open_from = min(open_from, t)
                worlds = worlds[:1]

            for w in worlds:
                window_now = w.window_now
                w.window_now = False
                if w.ready <= t + 1:
                    # spent, so worlds that differ only here can merge
                    w.ready = -10

                # candidate lookups ending in this cycle
                for lo, hi, addr, replica in candidates.get(t, []):
                    if lo >= start:
                        self._lookup(w, lut, bank, lo, hi, addr, replica, changed, t)
                    elif hi >= start:
                        w.found.append(Found(t, None, (lut, 0, 0, 0), (lut, bank, None, addr),
                                             count=None, first=lo))

                # scrub pair
                if (t >= start and t not in lookups and t + 1 not in lookups
                        and w.last_pair != t - 1 and not window_now):
                    addr = order[w.addr]
                    for r in range(replicas):
                        state = w.errors.get((r, addr))
                        if state is None or (r, addr) in w.clearing:
                            continue
                        w.found.append(Found(t, state == "double", (lut, 1, bank, r),
                                             (lut, bank, r, addr)))
                        if state == "single":
                            w.clearing[(r, addr)] = t + 2
                            changed[(r, addr)] = t + 1
                    w.last_pair = t
                    w.addr = (w.addr + 1) % len(order)
        return BankResult(worlds, open_from)

    def _lookup(self, w, lut, bank, lo, hi, addr, replica, changed, t):
        if addr is None:
            # a pile-up lookup that may or may not see the LUT ready
            w.found.append(Found(t, None, (lut, 0, 0, 0), (lut, bank, None, None), count=None))
            return
        if lut == PILEUP:
            order = (lut, 0, addr % 32, 0)
        elif replica is not None:
            order = (lut, 0, replica, 0)
        else:
            order = (lut, 0, 0, 0)
        replicas = range(REPLICAS[lut]) if replica is None else [replica]
        states = {w.errors.get((r, addr)) for r in replicas}
        steady = all(changed.get((r, addr), -1) <= lo for r in replicas)
        if len(states) == 1 and steady:
            state = states.pop()
            if state is not None:
                w.found.append(Found(t, state == "double", order, (lut, bank, replica, addr),
                                     first=lo))
        elif states != {None} or not steady:
            w.found.append(Found(t, None, order, (lut, bank, None, addr), count=None, first=lo))

    @staticmethod
    def _merge(worlds):
        seen = {}
        for w in worlds:
            seen.setdefault(w.key(), w)
        return list(seen.values())


# REGISTERS

def combinations(results):
    """Every choice of one world per bank, or None when there are too many."""
    combos = [[]]
    for res in results.values():
        combos = [c + [w] for c in combos for w in res.worlds]
        if len(combos) > MAX_COMBINATIONS:
            return None
    return combos


def passes(events):
    """Cycle in which each event is passed on by a backlog that passes one per cycle."""
    out = []
    last = -10
    for f in sorted(events, key=lambda f: (f.cycle, f.order)):
        last = max(f.cycle + PASS_DELAY, last + 1)
        out.append((f, last))
    return out


def count_bounds(results, lo, hi, clear):
    """Lowest and highest value of each LUT_ERR_COUNT field for a read taken in [lo, hi]
    after a clear taken in clear = (lo, hi)."""
    clear_lo, clear_hi = clear
    combos = combinations(results)
    if combos is None or any(res.open_from + PASS_DELAY <= hi - READ_DELAY
                             for res in results.values()):
        return [0, 0], [0xFFFF, 0xFFFF]
    low, high = [0xFFFF, 0xFFFF], [0, 0]
    for combo in combos:
        for index in (0, 1):
            events = [f for w in combo for f in w.found
                      if f.uncorrectable is None or int(f.uncorrectable) == index]
            known = {id(f) for f in events if f.count is not None and f.uncorrectable is not None}
            full = passes(events)

            # Unsure events present delay the known ones, absent they do not, so the known
            # events alone give each its earliest pass.
            sure = sum(1 for f, at in full if id(f) in known
                       and f.earliest + PASS_DELAY >= clear_hi - 1 and at <= lo - READ_DELAY)
            maybe = sum(1 for f, at in passes([f for f in events if id(f) in known])
                        if at >= clear_lo - 1 and at <= hi - READ_DELAY)
            maybe += sum(1 for f, at in full if id(f) not in known
                         and f.earliest + PASS_DELAY <= hi - READ_DELAY and at >= clear_lo - 1)
            low[index] = min(low[index], sure)
            high[index] = max(high[index], maybe)
    return [min(v, 0xFFFF) for v in low], [min(v, 0xFFFF) for v in high]


def capture_exact(results, lo, hi, clear):
    """(value, mask) of LUT_ERR_CAPTURE for a read taken in [lo, hi], or None if the first
    uncorrectable word in reach depends on timing the model does not know."""
    clear_lo, clear_hi = clear
    possible = []
    for key, res in results.items():
        for number, w in enumerate(res.worlds):
            for f in w.found:
                if f.uncorrectable is False:
                    continue
                written = f.cycle + CAPTURE_DELAY
                if written >= clear_lo and f.earliest + CAPTURE_DELAY <= hi - 1:
                    possible.append((f.cycle, f.order, key, number, f))
                if res.open_from <= hi:
                    return None
    if not possible:
        return 0, 0xFFFFFFFF
    possible.sort(key=lambda p: (p[0], p[1]))
    cycle, order, key, _, first = possible[0]
    written = cycle + CAPTURE_DELAY
    if (first.uncorrectable is None or first.count is None
            or first.earliest + CAPTURE_DELAY < clear_hi or written > lo - 1):
        return None
    if any(p[4].earliest < cycle for p in possible[1:]):
        return None
    # the same word at the same cycle in every world of its bank, and nothing earlier
    # or level with it elsewhere
    for w in results[key].worlds:
        if not any(f.cycle == cycle and f.capture == first.capture and f.uncorrectable
                   for f in w.found):
            return None
    if any(p[0] == cycle and p[1] == order and p[4].capture != first.capture for p in possible):
        return None
    lut, bank, replica, addr = first.capture
    value = (1 << 31 | (lut & 3) << 29 | bank << 28 | (replica or 0) << 26
             | (lut >> 2) << CAPTURE_LUT_HIGH | addr)
    mask = 0xFFFFFFFF if replica is not None else 0xFFFFFFFF & ~(3 << 26)
    return value, mask


def capture_range(results, lo, hi, clear):
    """(low, high) of LUT_ERR_CAPTURE for a read taken in [lo, hi] when the worlds of one
    bank agree on everything but the scrub address, and those addresses are consecutive.
    None otherwise."""
    clear_lo, clear_hi = clear

    def in_reach(f):
        return (f.uncorrectable is not False and f.cycle + CAPTURE_DELAY >= clear_lo
                and f.earliest + CAPTURE_DELAY <= hi - 1)

    keys = set()
    for key, res in results.items():
        if res.open_from <= hi:
            return None
        if any(in_reach(f) for w in res.worlds for f in w.found):
            keys.add(key)
    if len(keys) != 1:
        return None

    captures = set()
    for w in results[keys.pop()].worlds:
        reach = sorted((f for f in w.found if in_reach(f)), key=lambda f: (f.cycle, f.order))
        if not reach:
            return None
        first = reach[0]
        if (first.uncorrectable is None or first.count is None
                or first.earliest + CAPTURE_DELAY < clear_hi
                or first.cycle + CAPTURE_DELAY > lo - 1 or first.capture[2] is None):
            return None
        if any(f.earliest < first.cycle or (f.cycle == first.cycle and f.order == first.order
                                            and f.capture != first.capture)
               for f in reach[1:]):
            return None
        captures.add(first.capture)

    if len({c[:3] for c in captures}) != 1:
        return None
    addrs = sorted(c[3] for c in captures)
    if addrs[-1] - addrs[0] != len(addrs) - 1:
        return None
    lut, bank, replica, _ = captures.pop()
    fields = (1 << 31 | (lut & 3) << 29 | bank << 28 | replica << 26
              | (lut >> 2) << CAPTURE_LUT_HIGH)
    return fields | addrs[0], fields | addrs[-1]
