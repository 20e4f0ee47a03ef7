import numpy as np

from .config import CYCLES_PER_BX, FRAGMENT_WORDS, READOUT_LATENCY

L1A_RATE = 0.1                # L1As per crossing by default
ECR_RATE = 0.01
READY_HIGH_MEAN = 40          # cycles, random DAQ ready runs
READY_LOW_MEAN = 12


class TimingSystem:
    """L1A and ECR strobes, decided cycle by cycle while the model runs, so that the
    reaction rule can follow busy_o: once busy_o rises in cycle b, no L1A in b + 10K or
    later while it stays high."""

    def __init__(self, cfg, seed):
        self.rng = np.random.default_rng([seed, 7])
        self.reaction = cfg.busy_reaction
        self.rate = L1A_RATE
        self.ecr_rate = ECR_RATE
        self.obey = True
        self.first = None             # random strobes start at the first lock by default
        self.last = None
        self.quiet = None             # every fragment must have left by then
        self.l1a = set()              # strobes placed by the case, sent whatever busy_o says
        self.ecr = set()
        self.phase = 0                # cycle modulo 10 of local phase 0
        self.rise = 0
        self.was_busy = True
        self.held_back = 0            # random L1As the rule or a register write kept back
        self.sent = []

    def random(self, rate=L1A_RATE, ecr_rate=0.0, first=0, last=None, obey=True):
        """Random strobes in phase 0, at most one L1A per crossing, from cycle first to last."""
        self.rate, self.ecr_rate = rate, ecr_rate
        self.first, self.last, self.obey = first, last, obey

    def off(self):
        self.rate = self.ecr_rate = 0.0

    def allowed(self, cycle, busy):
        return not self.obey or not busy or cycle < self.rise + CYCLES_PER_BX * self.reaction

    def drains(self, cycle, readout):
        """True when one more fragment would still leave before the quiet cycle."""
        if self.quiet is None or readout is None:
            return True
        return cycle + (readout.descriptors + 2) * FRAGMENT_WORDS + READOUT_LATENCY < self.quiet

    def step(self, cycle, busy, readout):
        if busy and not self.was_busy:
            self.rise = cycle
        self.was_busy = bool(busy)
        l1a, ecr = cycle in self.l1a, cycle in self.ecr
        inside = (self.first is not None and cycle >= self.first and (self.last is None or cycle <= self.last)
                  and (self.quiet is None or cycle < self.quiet))
        if inside and (cycle - self.phase) % CYCLES_PER_BX == 0:
            draw_l1a, draw_ecr = self.rng.random(2)
            if not l1a and draw_l1a < self.rate:
                if (self.allowed(cycle, busy) and self.drains(cycle, readout)
                        and (readout is None or readout.settled(cycle))):
                    l1a = True
                else:
                    self.held_back += 1
            if not ecr and draw_ecr < self.ecr_rate:
                ecr = True
        if l1a:
            self.sent.append(cycle)
        return l1a, ecr


class DaqReady:
    """daq_ready_i pattern: random runs, spans held low, or always high."""

    def __init__(self, seed):
        self.rng = np.random.default_rng([seed, 11])
        self.mode = "random"
        self.low = []                 # (first, last) spans held low
        self.high_from = None

    def always_high(self):
        self.mode = "high"

    def random(self):
        self.mode = "random"

    def hold_low(self, first, last):
        self.low.append((first, last))

    def stall_each_word(self, start, words):
        """Ready low in the first cycle of every word of a fragment whose word 0 is on the
        port in cycle start, so that each word waits exactly one cycle."""
        for word in range(words):
            cycle = start + 2 * word
            self.low.append((cycle, cycle))

    def pattern(self, end):
        size = end + 1
        ready = np.ones(size, dtype=bool)
        if self.mode == "random":
            cycle = 0
            while cycle < size:
                cycle += int(self.rng.geometric(1 / READY_HIGH_MEAN))
                span = int(self.rng.geometric(1 / READY_LOW_MEAN))
                ready[cycle:cycle + span] = False
                cycle += span
        for first, last in self.low:
            ready[max(first, 0):last + 1] = False
        if self.high_from is not None:
            ready[max(self.high_from, 0):] = True
        return ready


def drain_cycles(cfg):
    """Cycles that a full queue needs to leave with the DAQ ready."""
    return cfg.descriptors * FRAGMENT_WORDS + READOUT_LATENCY + 4 * CYCLES_PER_BX
