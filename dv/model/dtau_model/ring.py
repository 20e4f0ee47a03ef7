import numpy as np

from . import generators
from .config import FRAME_WORDS
from .scenario import Scenario, ScenarioError

NUM_REGIONS = 3
MAX_FLIGHT = 2
TAU_LINKS = (0, 1)
DITAU_OFFSET = 54            # word 0 on link 7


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
    feed = getattr(scenario, "exchange_pins", None)
    if feed is None:
        raise ScenarioError("the scenario takes no pin words on the exchange inputs")
    feed(lane, pins)


class Ring:
    """Three regions in a phi ring, each its own scenario on one shared timeline.

    Phi is counted from the first core row of region 0 and wraps at three cores.
    The tau links of every region feed the exchange lanes of both neighbours
    after the flight of each lane.
    """

    def __init__(self, build="full", seed=1, neighbour_outputs=None):
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.regions = [Scenario(build, seed * 16 + r) for r in range(NUM_REGIONS)]
        self.cfg = self.regions[0].cfg
        self.flight = [[int(f) for f in self.rng.integers(0, MAX_FLIGHT + 1, size=4)]
                       for _ in range(NUM_REGIONS)]
        self.neighbour_outputs = neighbour_outputs
        self.checks = []
        self.models = None

    def __getitem__(self, region):
        return self.regions[region]

    @property
    def ring_rows(self):
        return NUM_REGIONS * self.cfg.core_rows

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

    # CONTENT

    def grid_row(self, region, phi):
        """Grid row of ring phi in region, or None when the region does not see it."""
        cfg = self.cfg
        relative = (phi - region * cfg.core_rows + self.ring_rows // 2) % self.ring_rows - self.ring_rows // 2
        row = relative + cfg.halo_rows
        return row if 0 <= row < cfg.grid_rows else None

    def place(self, number, towers):
        """Towers as (ring phi, column, ET) into every region that sees them."""
        for region, sc in enumerate(self.regions):
            sc.content.setdefault(number, generators.empty(self.cfg))
            for phi, col, et in towers:
                row = self.grid_row(region, phi)
                if row is not None:
                    sc.deposit(number, row, col, et)

    def ring_grid(self, number, towers):
        """A whole ring of towers (ring rows x columns) sliced into the three grids."""
        for region, sc in enumerate(self.regions):
            grid = generators.empty(self.cfg)
            for row in range(self.cfg.grid_rows):
                phi = (row - self.cfg.halo_rows + region * self.cfg.core_rows) % self.ring_rows
                grid[row] = towers[phi]
            sc.towers(number, grid)

    def random_ring(self, first, count, kind="sparse", **params):
        """Random rings made of the core rows of random region grids."""
        make = {"sparse": generators.sparse, "dense": generators.dense}[kind]
        core = slice(self.cfg.halo_rows, self.cfg.grid_rows - self.cfg.halo_rows)
        for number in range(first, first + count):
            towers = np.concatenate([make(self.cfg, self.rng, **params)[core]
                                     for _ in range(NUM_REGIONS)])
            self.ring_grid(number, towers)

    # FINISH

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
                    pins = exchange_pins(source, TAU_LINKS[lane % 2], self.flight[region][lane],
                                         end_cycle)
                    feed_exchange(sc, lane, pins)
        self.models = [sc.finish() for sc in self.regions]
        if self.neighbour_outputs is not None:
            for function in self.checks:
                function(self.models)
        return self.models

    def flight_lines(self):
        return [" ".join(str(f) for f in lanes) for lanes in self.flight]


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


__all__ = ["Ring", "NUM_REGIONS", "MAX_FLIGHT", "lane_source", "exchange_pins", "generate"]
