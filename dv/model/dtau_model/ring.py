import numpy as np

from . import config, exchange, generators
from .config import DITAU_LINK, DITAU_OFFSET, FRAME_WORDS, OUTPUT_OFFSET
from .frames import crc32_words
from .scenario import Scenario, ScenarioError

NUM_REGIONS = 3
MAX_FLIGHT = 2
TAU_LINKS = (0, 1)
FAULTS = ("crc", "gap", "early_sof", "missing", "id")


def lane_source(region, lane, regions=NUM_REGIONS):
    """Region whose tau link lane % 2 feeds exchange lane lane of region."""
    step = -1 if lane < 2 else 1
    return (region + step) % regions


def exchange_pins(model, link, flight, end_cycle):
    """Pin words of one output link of a region model, delayed by flight cycles,
    as {cycle: (data, valid, sof)}."""
    pins = {}
    for cycle, words in model.outputs.items():
        if link in words and cycle + flight <= end_cycle:
            data, first = words[link]
            pins[cycle + flight] = (data, True, bool(first))
    return pins


def feed_exchange(scenario, lane, pins):
    """Gives one exchange lane of a region its pin words."""
    scenario.exchange_pins(lane, pins)


class RegionSet:
    """Regions on one shared timeline, each a scenario of its own.

    Phi is counted from the first core row of the first region, and a region
    at offset k starts k cores later. With wrap set, phi wraps at that many
    cores, as in a ring.
    """

    def __init__(self, scenarios, offsets, wrap=None):
        self.regions = scenarios
        self.offsets = offsets
        self.cfg = scenarios[0].cfg
        self.rng = np.random.default_rng(scenarios[0].seed + 7919)
        self.wrap_rows = None if wrap is None else wrap * self.cfg.core_rows

    def __getitem__(self, region):
        return self.regions[region]

    # TIME

    def each(self, function):
        return [function(sc) for sc in self.regions]

    def align(self):
        """Brings every region to the latest region time, once its AXI queue is done."""
        latest = max(sc.sync() for sc in self.regions)
        for sc in self.regions:
            sc.at(latest)
        return latest

    def release(self, number):
        return self.regions[0].release(number)

    def run_to(self, number, offset=0):
        self.align()
        return self.each(lambda sc: sc.run_to(number, offset))[0]

    def lock(self):
        self.align()
        return self.each(lambda sc: sc.lock())[0]

    # CONTENT

    def grid_row(self, region, phi):
        """Grid row of phi in region, or None when the region does not see it."""
        cfg = self.cfg
        relative = phi - self.offsets[region] * cfg.core_rows
        if self.wrap_rows is not None:
            half = self.wrap_rows // 2
            relative = (relative + half) % self.wrap_rows - half
        row = relative + cfg.halo_rows
        return row if 0 <= row < cfg.grid_rows else None

    def place(self, number, towers):
        """Towers as (phi, column, ET) into every region that sees them."""
        for region, sc in enumerate(self.regions):
            sc.content.setdefault(number, generators.empty(self.cfg))
            for phi, col, et in towers:
                row = self.grid_row(region, phi)
                if row is not None:
                    sc.deposit(number, row, col, et)

    def strip(self, number, rows):
        """Tower rows, rows[i] at phi i - halo, sliced into the grid of every region."""
        cfg = self.cfg
        for region, sc in enumerate(self.regions):
            grid = generators.empty(cfg)
            for row in range(cfg.grid_rows):
                phi = row - cfg.halo_rows + self.offsets[region] * cfg.core_rows
                if self.wrap_rows is not None:
                    phi %= self.wrap_rows
                index = phi + cfg.halo_rows
                if 0 <= index < len(rows):
                    grid[row] = rows[index]
            sc.towers(number, grid)

    def random_strips(self, first, count, kind="sparse", **params):
        """Random crossings made of the core rows of random region grids."""
        cfg = self.cfg
        make = {"sparse": generators.sparse, "dense": generators.dense}[kind]
        core = slice(cfg.halo_rows, cfg.grid_rows - cfg.halo_rows)
        low = min(self.offsets)
        cores = (max(self.offsets) - low + 1) if self.wrap_rows is None else self.wrap_rows // cfg.core_rows
        for number in range(first, first + count):
            rows = np.concatenate([make(cfg, self.rng, **params)[core] for _ in range(cores)])
            if self.wrap_rows is None:
                # halo rows beyond the outer regions
                pad = generators.empty(cfg)[:cfg.halo_rows]
                rows = np.concatenate([pad, rows, pad])
                shifted = [o - low for o in self.offsets]
                saved, self.offsets = self.offsets, shifted
                self.strip(number, rows)
                self.offsets = saved
            else:
                rows = np.concatenate([rows[-cfg.halo_rows:], rows])
                self.strip(number, rows)


class Ring(RegionSet):
    """Three regions in a phi ring. The tau links of every region feed the
    exchange lanes of both neighbours after the flight of each lane."""

    def __init__(self, build="full", seed=1, neighbour_outputs=None):
        scenarios = [Scenario(build, seed * 16 + r) for r in range(NUM_REGIONS)]
        super().__init__(scenarios, list(range(NUM_REGIONS)), wrap=NUM_REGIONS)
        self.seed = seed
        self.flight = [[int(f) for f in self.rng.integers(0, MAX_FLIGHT + 1, size=4)]
                       for _ in range(NUM_REGIONS)]
        self.neighbour_outputs = neighbour_outputs
        self.checks = []
        self.models = None

    def check(self, function):
        self.checks.append(function)

    def end(self, extra=0):
        self.align()
        return max(sc.end(extra) for sc in self.regions)

    def end_after(self, number):
        self.run_to(number, DITAU_OFFSET + FRAME_WORDS)
        return self.end()

    def finish(self):
        """Runs the three region models. Without neighbour outputs only the tau links
        are meaningful, which is all the first of the two passes needs."""
        end_cycle = max(sc.end_cycle or sc.sync() for sc in self.regions)
        for sc in self.regions:
            sc.end_cycle = end_cycle
        if self.neighbour_outputs is not None:
            for region, sc in enumerate(self.regions):
                for lane in range(4):
                    source = self.neighbour_outputs[lane_source(region, lane)]
                    flight = self.flight[region][lane]
                    pins = exchange_pins(source, TAU_LINKS[lane % 2], flight, end_cycle)
                    feed_exchange(sc, lane, pins)
        self.models = [sc.finish() for sc in self.regions]
        if self.neighbour_outputs is not None:
            for function in self.checks:
                function(self.models)
        return self.models

    def flight_lines(self):
        return [" ".join(str(f) for f in lanes) for lanes in self.flight]


class Neighbours(RegionSet):
    """The region below and the region above a case scenario, as scenarios on its
    timeline. feed() runs them and puts their tau links on the exchange lanes of
    the case scenario. Region 0 of the set is the case scenario itself."""

    def __init__(self, sc, flight=(0, 0, 0, 0), builds=(None, None)):
        below = Scenario(builds[0] or sc.cfg.name, sc.seed * 16 + 1)
        above = Scenario(builds[1] or sc.cfg.name, sc.seed * 16 + 2)
        super().__init__([sc, below, above], [0, -1, 1])
        self.flight = list(flight)
        self.faults = {}
        self.models = None

    def fault(self, lane, number, kind):
        """Spoils the frame of crossing number on one exchange lane."""
        if kind not in FAULTS:
            raise ScenarioError(f"unknown exchange fault {kind}")
        self.faults[(lane, number)] = kind

    def _spoil(self, lane, pins):
        sc = self.regions[0]
        for (faulted, number), kind in sorted(self.faults.items()):
            if faulted != lane:
                continue
            start = sc.release(number) + OUTPUT_OFFSET + self.flight[lane]
            if start not in pins or not pins[start][2]:
                raise ScenarioError(f"no frame of crossing {number} on lane {lane} to spoil")
            words = [pins[start + w][0] for w in range(FRAME_WORDS)]
            if kind == "crc":
                pins[start + 4] = (words[4] ^ 1 << 9, True, False)
            elif kind == "gap":
                pins[start + 5] = (0, False, False)
            elif kind == "early_sof":
                pins[start + 6] = (words[6], True, True)
            elif kind == "missing":
                for w in range(FRAME_WORDS):
                    del pins[start + w]
            else:
                words[0] ^= 1 << 25
                words[9] = crc32_words(words[:9])
                pins[start] = (words[0], True, True)
                pins[start + 9] = (words[9], True, False)
        return pins

    @property
    def below(self):
        return self.regions[1]

    @property
    def above(self):
        return self.regions[2]

    def feed(self, end_cycle=None):
        """Ends the neighbours with the case scenario and feeds their tau links."""
        sc = self.regions[0]
        end_cycle = sc.end_cycle if end_cycle is None else end_cycle
        if end_cycle is None:
            raise ScenarioError("end the case scenario before feeding the neighbours")
        for neighbour in (self.below, self.above):
            neighbour.sync()
            neighbour.end_cycle = end_cycle
        self.models = [self.below.finish(), self.above.finish()]
        for lane in range(4):
            source = self.models[0 if lane < 2 else 1]
            pins = exchange_pins(source, TAU_LINKS[lane % 2], self.flight[lane], end_cycle)
            feed_exchange(sc, lane, self._spoil(lane, pins))
        return self.models


def set_region(sc, region_id, below_id, above_id, rule=None):
    """Writes the region and exchange IDs and, with rule = (thr, wp, dr2), the shadow
    pair rule."""
    sc.write(config.REG_REGION_ID, region_id, note="REGION_ID")
    sc.write(config.REG_EXCH_ID, below_id | above_id << 8, note="EXCH_ID")
    if rule is not None:
        for addr, value in zip((config.REG_DITAU_THR, config.REG_DITAU_WP, config.REG_DITAU_DR2), rule):
            sc.write(addr, value)


def dr2_limits(low, high):
    return low | high << 16


own_taus = exchange.own_taus


def lane_taus(cfg, xing):
    """Tau words of the two tau links of a neighbour crossing, as its exchange lanes carry them."""
    half = cfg.num_out // 2
    return [list(xing.frames[0][2:2 + half]), list(xing.frames[1][2:2 + half])]


def ditau_fields(xing):
    """Fields of the link 7 frame of a crossing, with the use bits of the four lanes."""
    fields = exchange.ditau_fields(xing.frames[DITAU_LINK])
    assert all(lane["zero"] == 0 for lane in fields["lanes"]), fields["lanes"]
    assert fields["summary_zero"] == 0 and list(fields["padding"]) == [0, 0, 0]
    fields["used"] = [lane["used"] for lane in fields["lanes"]]
    return fields


def generate(case_build, build="full", seed=1):
    """Builds the case twice: once for the tau links of every region, and once with
    those links on the exchange inputs of the neighbours."""
    first = Ring(build, seed)
    case_build(first)
    first.finish()
    ring = Ring(build, seed, neighbour_outputs=first.models)
    case_build(ring)
    ring.finish()
    for region, (before, after) in enumerate(zip(first.models, ring.models)):
        for cycle, words in before.outputs.items():
            for link in TAU_LINKS:
                if words.get(link) != after.outputs.get(cycle, {}).get(link):
                    raise ScenarioError(f"region {region} tau link {link} changed with the "
                                        f"exchange inputs at cycle {cycle}")
    return ring


__all__ = ["Ring", "Neighbours", "RegionSet", "set_region", "dr2_limits", "own_taus",
           "lane_taus", "ditau_fields", "NUM_REGIONS", "MAX_FLIGHT", "lane_source", "exchange_pins", "generate"]
