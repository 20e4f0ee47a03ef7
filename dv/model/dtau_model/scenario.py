import math
from dataclasses import dataclass

import numpy as np

from . import algorithm, exchange, generators, jets, lut_errors, readout, sums
from .block import (AXI_REG_DONE, AXI_WIN_DONE, AxiOp, Block, ModelError,
                    Stimulus)
from .config import *  # noqa: F401,F403
from .frames import header_word, input_frame, link_slots
from .block import AXI_READY, AXI_SPY_CTRL_DONE, SPY_CTRL_DELAY, SPY_GUARD, SPY_LAST_CYCLE
from .timing_system import DaqReady, TimingSystem, drain_cycles


class ScenarioError(Exception):
    pass


class Scenario:
    def __init__(self, build="full", seed=1):
        self.cfg = BUILDS[build]
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.now = 20
        self.end_cycle = None
        self.quiet_cycle = None
        self.axi = []
        self.axi_free = 0
        self.resets = [(0, 10)]
        self.reset_release = 10
        self.checks = []
        self.model = None

        # timing system and links
        self.orbit_len = ORBIT_LEN_RESET
        self.latency = RELEASE_LAT_RESET
        self.bc0_origin = None
        self.bc0_extra = set()
        self.bc0_missing = set()
        self.bc0_stop = None
        self.link_origin = None
        self.first_crossing = -2
        self.skew = self._default_skews()
        self.slips = {k: [] for k in range(self.cfg.num_links)}
        self.stops = {k: [] for k in range(self.cfg.num_links)}
        self.faults = {}
        self.content = {}
        self.neighbours = {}
        self.exch_pins = {}
        self.pin_words = {"L": {}, "E": {}}   # words in place of the rendered ones
        self.far_end = []         # drive lines of the testbench's output link receivers

        # readout
        self.timing = TimingSystem(self.cfg, seed)
        self.daq = DaqReady(seed)
        self.readout_rng = np.random.default_rng([seed, 5])
        self.ram_upsets = []

    def _default_skews(self):
        ages = [int(a) for a in self.rng.integers(ANCHOR_AGE_MIN, ANCHOR_AGE_MAX + 1,
                                                   size=self.cfg.num_links)]
        ages[int(self.rng.integers(0, self.cfg.num_links))] = ANCHOR_AGE_MIN
        return ages

    # TIME

    def wait(self, cycles):
        self.now += cycles
        return self.now

    def at(self, cycle):
        if cycle < self.now:
            raise ScenarioError(f"cannot move back from {self.now} to {cycle}")
        self.now = cycle
        return self.now

    def sync(self):
        self.now = max(self.now, self.axi_free)
        return self.now

    def release(self, number):
        """Release cycle of link-side crossing number (0 is BX 0 of the first lock)."""
        return self.link_origin + CYCLES_PER_BX * number

    def run_to(self, number, offset=0):
        return self.at(max(self.now, self.release(number) + offset))

    # RESET

    def reset(self, cycles=6):
        if self.axi_free > self.now:
            raise ScenarioError(f"AXI queue may still be busy at reset {self.now}")
        self.resets.append((self.now, cycles))
        self.now += cycles
        self.reset_release = self.now
        return self.now

    # AXI

    def _queue(self, op, window=False, busy_until=None):
        start = max(self.now, self.axi_free)
        done = AXI_WIN_DONE if window else AXI_REG_DONE
        if op.addr & ADDR_MASK == REG_SPY_CTRL:
            done = AXI_SPY_CTRL_DONE
        if op.within is not None:
            done = op.within
        if window:
            start = max(start, self.reset_release + INIT_MAX_CYCLES)
        if busy_until is not None:
            start = max(start, busy_until)
        self.axi_free = start + done + 1
        self.axi.append(op)
        return op

    @staticmethod
    def _window(addr):
        addr &= ADDR_MASK
        return (0x01000 <= addr < 0x09000 or WIN_EG_SHAPE_SHADOW <= addr < WIN_JET_ACTIVE + 0x1000
                or addr >= WIN_SPY)

    def write(self, addr, data, resp=None, within=None, note="", taken_at=None):
        return self._queue(AxiOp("W", self.now, addr, data, resp=resp, within=within, note=note,
                                 taken_at=taken_at), self._window(addr))

    def read(self, addr, mask=0xFFFFFFFF, expect=None, resp=None, within=None, note=""):
        return self._queue(AxiOp("R", self.now, addr, mask=mask, resp=resp, expect_data=expect,
                                 within=within, note=note), self._window(addr))

    def write_before(self, number, addr, data, resp=None, note=""):
        """Writes inside crossing number - 1, clear of both releases, so it acts from number on."""
        self.sync()
        target = self.release(number - 1) + 1
        latest = target + AXI_READY + SPY_CTRL_DELAY + SPY_GUARD
        if self.now > target or latest >= self.release(number):
            raise ScenarioError(f"cannot write {addr:#x} inside crossing {number - 1} from {self.now}")
        self.at(target)
        return self.write(addr, data, resp=resp, note=note)

    def poll(self, addr, data, mask=0xFFFFFFFF, ready_by=None, note=""):
        return self._queue(AxiOp("P", self.now, addr, data, mask=mask, note=note),
                           busy_until=ready_by)

    def wait_lut_init(self):
        self.poll(REG_LUT_STATUS, 1, 1, ready_by=self.reset_release + INIT_MAX_CYCLES,
                  note="LUT init done")
        return self.sync()

    def load_lut(self, kind, entries):
        base = {"cal": WIN_CAL_SHADOW, "iso": WIN_ISO_SHADOW, "pu": WIN_PU_SHADOW,
                "shape": WIN_EG_SHAPE_SHADOW, "hoe": WIN_EG_HOE_SHADOW, "jet": WIN_JET_SHADOW}[kind]
        for index, value in sorted(entries.items()):
            self.write(base + 4 * index, value, note=f"{kind} {index}")

    def commit(self, orbit):
        return self.write(REG_LUT_COMMIT, orbit, note="commit")

    def set_sums(self, sum_thr=None, ht_thr=None, coefs=None, commit=None):
        """Writes the shadow SUM_THR, HT_THR and SUM_COEF registers.

        coefs is a list of SUM_COEF words, one per core row (see region_coefs), or a dict of
        row to word. Crossings see the values only after a commit, which commit=orbit
        requests here once the writes are done, so its handshake time is known closely.
        Before lock, commit=0 makes them active from the first BX 0.
        """
        ops = []
        if sum_thr is not None:
            ops.append(self.write(REG_SUM_THR, sum_thr, note="SUM_THR"))
        if ht_thr is not None:
            ops.append(self.write(REG_HT_THR, ht_thr, note="HT_THR"))
        if coefs is not None:
            rows = coefs.items() if isinstance(coefs, dict) else enumerate(coefs)
            for row, word in sorted(rows):
                ops.append(self.write(REG_SUM_COEF + 4 * row, word, note=f"SUM_COEF {row}"))
        if commit is not None:
            self.sync()
            ops.append(self.commit(commit))
        return ops

    def region_coefs(self, region=0, towers_per_turn=72):
        """SUM_COEF words of region number region, whose core row i is centred on
        phi = (region x core rows + i + 0.5) x 2 pi / towers_per_turn."""
        return region_coefs(self.cfg, region, towers_per_turn)

    def configure(self, orbit_len=None, latency=None, readout_ctrl="random"):
        """Writes the orbit length and release latency for the next lock, and READOUT_CTRL:
        by default the readout enabled with a random L1A_LAT that records crossings at this
        release latency and random busy thresholds, or the given word, or nothing for None."""
        if orbit_len is not None:
            self.write(REG_ORBIT_LEN, orbit_len)
            if ORBIT_LEN_MIN <= orbit_len <= ORBIT_LEN_MAX:
                self.orbit_len = orbit_len
        if latency is not None:
            self.write(REG_RELEASE_LAT, latency)
            self.latency = latency & 0x3FF
        if readout_ctrl == "random":
            readout_ctrl = self.random_readout_ctrl().word
        if readout_ctrl is not None:
            self.write(REG_READOUT_CTRL, readout_ctrl, note="READOUT_CTRL")
        return self.sync()

    def random_readout_ctrl(self):
        rng = self.readout_rng
        low, high = readout.lat_window(self.cfg, self.latency)
        lat = int(rng.integers(low, min(high, low + 24) + 1))
        top = readout.busy_on_max(self.cfg)
        busy_on = int(rng.integers(max(1, top - 3), top + 1))
        busy_off = int(rng.integers(1, busy_on + 1))
        return readout.Ctrl(True, lat, busy_on, busy_off)

    # TIMING SYSTEM

    def lock(self, at=None):
        """Starts bc0_i once per orbit from now; the links follow the same timeline."""
        self.sync()
        if at is not None:
            self.at(at)
        self.bc0_origin = self.now
        self.link_origin = self.now + self.latency
        self.timing.phase = self.bc0_origin % CYCLES_PER_BX
        if self.timing.first is None:
            self.timing.first = self.bc0_origin
        return self.now

    def bc0_cycle(self, orbit):
        return self.bc0_origin + CYCLES_PER_BX * self.orbit_len * orbit

    def miss_bc0(self, orbit):
        self.bc0_missing.add(self.bc0_cycle(orbit))

    def extra_bc0(self, cycle):
        self.bc0_extra.add(cycle)

    # SPY AND PLAYBACK

    def spy_arm(self, number=None):
        """Arms a capture of crossings number to number + 63, or of the first 64 after lock."""
        if number is None:
            return self.write(REG_SPY_CTRL, SPY_ARM, note="arm")
        return self.write_before(number, REG_SPY_CTRL, SPY_ARM, note="arm")

    def spy_wait_done(self, first):
        """Polls CAPTURE_DONE of the capture that started at crossing first."""
        ready = self.release(first + SPY_CROSSINGS - 1) + SPY_LAST_CYCLE + SPY_GUARD + SPY_CTRL_DELAY
        self.poll(REG_SPY_CTRL, SPY_DONE, SPY_DONE | SPY_BUSY, ready_by=ready, note="capture done")
        return self.sync()

    def spy_playback(self, number):
        return self.write_before(number, REG_SPY_CTRL, SPY_PLAYBACK, note="playback")

    def spy_stop(self, number):
        return self.write_before(number, REG_SPY_CTRL, 0, note="playback stop")

    def stop_bc0(self):
        """No bc0_i from now to the end of the run."""
        self.bc0_stop = self.now - 1

    def hold_bc0(self, until):
        """Drops bc0_i from now through cycle until."""
        orbit = 0
        while self.bc0_cycle(orbit) <= until:
            if self.bc0_cycle(orbit) >= self.now:
                self.miss_bc0(orbit)
            orbit += 1

    def relock(self):
        return self.write(REG_CTRL, 1, note="relock")

    # READOUT

    def l1a(self, cycle=None):
        """l1a_i strobe in cycle, now by default, sent whatever busy_o says."""
        self.timing.l1a.add(self.now if cycle is None else cycle)

    def ecr(self, cycle=None):
        self.timing.ecr.add(self.now if cycle is None else cycle)

    def local_cycle(self, number, origin=None):
        """Phase 0 of local crossing number of the lock at origin (the first lock by default)."""
        return (self.bc0_origin if origin is None else origin) + CYCLES_PER_BX * number

    def ram_upset(self, ram, addr, link, bits, cycle=None):
        """Flips code bits of one link's pair in a row of the latency buffer (ram 0) or the
        derandomizer (ram 1) in cycle, now by default."""
        self.ram_upsets.append(readout.RamUpset(self.now if cycle is None else cycle, ram, addr,
                                                readout.row_bits(link, bits)))

    def ram_write_upset(self, addr, link, bits, first, last):
        """Flips code bits of one link's pair in every write to a row of the derandomizer
        from cycle first to last, as the RAM takes the word."""
        self.ram_upsets.append(readout.RamUpset(first, readout.DERANDOMIZER, addr,
                                                readout.row_bits(link, bits), last))

    # LINKS

    def set_skew(self, link, age):
        self.skew[link] = age

    def link_off(self, link):
        self.stops[link].append((-10 ** 6, 0, None))

    def stop_link(self, link, number, word=0, until=None):
        """Link silent from word of crossing number up to crossing until (exclusive)."""
        self.stops[link].append((number, word, until))

    def slip(self, link, number, cycles):
        """From crossing number on, the link sends its frames cycles later."""
        self.slips[link].append((number, cycles))

    def inject(self, link, number, kind, **params):
        """Fault on link in crossing number. A gap with hold=True leaves its word on the
        data pins while valid is low."""
        kinds = {"crc", "gap", "early_sof", "missing_sof", "id", "bx"}
        if kind not in kinds:
            raise ScenarioError(f"unknown fault {kind}")
        self.faults.setdefault((link, number), []).append((kind, params))

    def link_words(self, link, pins, kind="L"):
        """Pin words {cycle: (data, valid, sof)} of an input link (kind L) or an exchange lane
        (kind E) in place of what the lane would carry in those cycles."""
        self.pin_words[kind].setdefault(link, {}).update(pins)

    def far_end_clear(self, link, cycle):
        """Clears the testbench's receiver of an output link, dropping the word of cycle."""
        self.far_end.append((cycle, 0, f"{cycle} PZ {link}"))

    def far_end_check(self, link, cycle, locked, errors, losses=0):
        """Lock and counts of that receiver with every word up to that of cycle seen."""
        self.far_end.append((cycle, 1, f"{cycle} PX {link} {int(locked)} {errors} {losses}"))

    def header_cycle(self, link, number):
        shift = sum(c for n, c in self.slips[link] if n <= number)
        return self.link_origin + CYCLES_PER_BX * number - self.skew[link] + shift

    # CROSSING CONTENT

    def towers(self, number, grid):
        self.content[number] = np.array(grid, dtype=np.int64)

    def deposit(self, number, row, col, et):
        grid = self.content.setdefault(number, generators.empty(self.cfg))
        grid[row, col] = et

    def random_crossings(self, first, count, kind="sparse", **params):
        make = {"sparse": generators.sparse, "dense": generators.dense}[kind]
        for number in range(first, first + count):
            self.towers(number, make(self.cfg, self.rng, **params))

    def random_luts(self, numbers, entries=16):
        """Loads random calibration and isolation words at addresses the crossings will use.

        Addresses come from the placed towers with every link valid, so pick crossings that
        carry no injected faults.
        """
        cfg = self.cfg
        cal = np.full(cfg.cal_words, CAL_DEFAULT, dtype=np.int64)
        iso = np.zeros(cfg.iso_words, dtype=np.int64)
        valid = np.ones((cfg.grid_rows, cfg.grid_cols), dtype=bool)
        pileup = np.zeros((8, cfg.pileup_bins), dtype=np.int64)

        def used(kind):
            counts = {}
            for number in numbers:
                et = self.content[number] & cfg.et_mask
                result = algorithm.process(cfg, et, valid, 0, 0, cal, iso, pileup, True)
                cands = result.kept if kind == "cal" else result.sent
                for cand in cands:
                    addr = cand.cal_addr if kind == "cal" else cand.iso_addr
                    counts[addr] = counts.get(addr, 0) + 1
            return sorted(counts, key=lambda a: (-counts[a], a))[:entries]

        cal_words = {}
        for addr in used("cal"):
            cal_words[addr] = int(self.rng.integers(0, 1024))
            cal[addr] = cal_words[addr]
        iso_words = {}
        for addr in used("iso"):
            iso_words[addr] = int(self.rng.integers(0, 1 << 18))
        self.load_lut("cal", cal_words)
        self.load_lut("iso", iso_words)
        return cal_words, iso_words

    def eg_addresses(self, numbers, eg_thr=0, seed_thr=0):
        """Shape and H/E word addresses that the e/gamma candidates of the crossings use,
        with every link valid and the default LUTs, most used first."""
        cfg = self.cfg
        cal = np.full(cfg.cal_words, CAL_DEFAULT, dtype=np.int64)
        iso = np.zeros(cfg.iso_words, dtype=np.int64)
        pileup = np.zeros((8, cfg.pileup_bins), dtype=np.int64)
        valid = np.ones((cfg.grid_rows, cfg.grid_cols), dtype=bool)
        counts = {"shape": {}, "hoe": {}}
        for number in numbers:
            grid = self.content[number]
            result = algorithm.process(
                cfg, grid & cfg.et_mask, valid, seed_thr, 0, cal, iso, pileup, True,
                hoe=grid >> HOE_LSB & HOE_MASK, fine_grain=grid >> FINE_GRAIN_BIT & 1,
                eg_thr=eg_thr)
            for cand in result.eg_sent:
                for kind, addr in (("shape", cand.shape_addr), ("hoe", cand.hoe_addr)):
                    counts[kind][addr] = counts[kind].get(addr, 0) + 1
        return {kind: sorted(found, key=lambda a: (-found[a], a)) for kind, found in counts.items()}

    def random_eg_luts(self, numbers, entries=16, eg_thr=0, seed_thr=0):
        """Loads random shower-shape and H/E words at addresses the crossings will use."""
        used = self.eg_addresses(numbers, eg_thr, seed_thr)
        shape_words = {a: int(self.rng.integers(0, 1 << 32)) for a in used["shape"][:entries]}
        hoe_words = {a: int(self.rng.integers(0, 1 << 16)) for a in used["hoe"][:entries]}
        self.load_lut("shape", shape_words)
        self.load_lut("hoe", hoe_words)
        return shape_words, hoe_words

    def jet_addresses(self, numbers, jet_thr=0):
        """Jet LUT words that the sent jets of the crossings use, with every link valid and the
        default LUTs, most used first, each with the factor halves (k[0]) it serves."""
        cfg = self.cfg
        valid = np.ones((cfg.grid_rows, cfg.grid_cols), dtype=bool)
        used = {}
        for number in numbers:
            et = self.content[number] & cfg.et_mask
            sent, _ = jets.sort_jets(cfg, jets.find_jets(cfg, et, et, valid, jet_thr))
            for jet in sent:
                halves = used.setdefault(jets.jet_lut_addr(jet), {})
                halves[jet.comp_et & 1] = halves.get(jet.comp_et & 1, 0) + 1
        order = sorted(used, key=lambda a: (-sum(used[a].values()), a))
        return {addr: sorted(used[addr]) for addr in order}

    def random_jet_luts(self, numbers, entries=16, jet_thr=0):
        """Loads random jet words, two random factors each, at words the crossings will use."""
        used = self.jet_addresses(numbers, jet_thr)
        words = {a: int(self.rng.integers(0, 1 << 2 * JET_FACTOR_BITS)) for a in list(used)[:entries]}
        self.load_lut("jet", words)
        return words

    def deposit_strip(self, number, towers, region=0):
        """Places towers given as (phi, column, ET), with phi counted from the first core row
        of region 0, into the grid of region 0 or of a neighbour shifted by whole cores.
        Towers outside the grid are left out, so neighbours see one shared set."""
        cfg = self.cfg
        for phi, col, et in towers:
            row = phi - region * cfg.core_rows + cfg.halo_rows
            if 0 <= row < cfg.grid_rows:
                self.deposit(number, row, col, et)

    # NEIGHBOURS

    def neighbour(self, side, **settings):
        """Sends the tau links of the region below or above on its two exchange lanes.

        settings: region_id, bank, playback, bx_offset, flight (cycles per lane, 0 to 2),
        first and last crossing sent, seed_thr and ntt_thr of its region model.
        """
        try:
            neighbour = exchange.Neighbour(self.cfg, side, **settings)
        except ValueError as error:
            raise ScenarioError(str(error)) from error
        self.neighbours[side] = neighbour
        return neighbour

    def exch_fault(self, lane, number, kind, **params):
        """Fault on exchange lane lane in crossing number: crc (word, bit), gap (word),
        early_sof (word), kind (value), link, region (value), bx (value), bc0, playback,
        bank, early, late or missing."""
        side = exchange.LANE_SIDE[lane]
        if side not in self.neighbours:
            raise ScenarioError(f"no neighbour {side} for a fault on lane {lane}")
        try:
            self.neighbours[side].fault(lane, number, kind, **params)
        except ValueError as error:
            raise ScenarioError(str(error)) from error

    def exchange_pins(self, lane, pins):
        """Pin words of one exchange lane as {cycle: (data, valid, sof)}, in place of any
        neighbour frames on that lane, for benches that model the neighbours themselves."""
        self.exch_pins[lane] = dict(pins)

    def shared_strip(self, number, towers):
        """Places towers (phi from the first core row of our region, column, ET) into our
        grid and into the grids of the neighbours, so each region sees its part."""
        self.deposit_strip(number, towers)
        cfg = self.cfg
        for side, region in (("below", -1), ("above", 1)):
            neighbour = self.neighbours.get(side)
            if neighbour is None:
                continue
            for phi, col, et in towers:
                row = phi - region * cfg.core_rows + cfg.halo_rows
                if 0 <= row < cfg.grid_rows:
                    neighbour.deposit(number, row, col, et)

    # STIMULUS

    def check(self, function):
        self.checks.append(function)

    def end_after(self, number):
        """Ends once the output frames of crossing number have left."""
        self.run_to(number, SUMS_OFFSET + FRAME_WORDS)
        return self.end()

    def quiet(self):
        """From now on the pins carry nothing and the block releases nothing, so the testbench
        may end the run once the AXI queue is done."""
        self.quiet_cycle = self.now
        return self.now

    def end(self, extra=0):
        self.sync()
        self.end_cycle = self.now + extra
        return self.end_cycle

    def _render(self):
        cfg = self.cfg
        size = self.end_cycle + 1
        data = np.zeros((size, cfg.num_links), dtype=np.uint32)
        valid = np.zeros((size, cfg.num_links), dtype=bool)
        sof = np.zeros((size, cfg.num_links), dtype=bool)
        if self.link_origin is not None:
            last = (self.end_cycle - self.link_origin) // CYCLES_PER_BX + 2
            for link in range(cfg.num_links):
                # a link stopped for good sends nothing more
                silent = [number for number, word, until in self.stops[link] if until is None]
                for number in range(self.first_crossing, min([last] + [n + 1 for n in silent])):
                    self._render_frame(link, number, data, valid, sof)
        exch = exchange.render_neighbours(
            list(self.neighbours.values()), self.release if self.link_origin is not None else None,
            self.orbit_len, self.first_crossing, size)
        for lane, pins in self.exch_pins.items():
            for array in exch:
                array[:, lane] = 0
            for cycle, (word, word_valid, word_sof) in pins.items():
                if 0 <= cycle < size:
                    exch[0][cycle, lane] = word
                    exch[1][cycle, lane] = word_valid
                    exch[2][cycle, lane] = word_sof
        for kind, arrays in (("L", (data, valid, sof)), ("E", exch)):
            for lane, pins in self.pin_words[kind].items():
                for cycle, words in pins.items():
                    if 0 <= cycle < size:
                        for array, value in zip(arrays, words):
                            array[cycle, lane] = value
        for start, length in self.resets:
            for array in (data, valid, sof) + exch:
                array[start:start + length] = 0
        return (data, valid, sof) + exch

    def _render_frame(self, link, number, data, valid, sof):
        cfg = self.cfg
        words_sent = 10
        for start, word, until in self.stops[link]:
            if number == start:
                words_sent = min(words_sent, word)
            elif start < number and (until is None or number < until):
                words_sent = 0
        if words_sent == 0:
            return
        bx = number % self.orbit_len
        header = header_word(bx, link)
        faults = self.faults.get((link, number), [])
        for kind, params in faults:
            if kind == "id":
                header = header & ~(0x3F << 13) | (params.get("value", link ^ 1) & 0x3F) << 13
            elif kind == "bx":
                header = header & ~0xFFF | params.get("value", (bx + 1) % self.orbit_len) & 0xFFF
        grid = self.content.get(number)
        slots = link_slots(cfg, grid, link) if grid is not None else [0] * TOWER_SLOTS
        words = input_frame(header, slots)
        frame_valid = [True] * 10
        frame_sof = [True] + [False] * 9
        held = set()
        for kind, params in faults:
            if kind == "crc":
                words[params.get("word", 9)] ^= 1 << params.get("bit", 0)
            elif kind == "gap":
                frame_valid[params.get("word", 4)] = False
                if params.get("hold"):
                    held.add(params.get("word", 4))
            elif kind == "early_sof":
                frame_sof[params.get("word", 5)] = True
            elif kind == "missing_sof":
                frame_sof[0] = False
        first = self.header_cycle(link, number)
        for word in range(words_sent):
            cycle = first + word
            if cycle < 0 or cycle >= data.shape[0]:
                continue
            data[cycle, link] = words[word] if frame_valid[word] or word in held else 0
            valid[cycle, link] = frame_valid[word]
            sof[cycle, link] = frame_sof[word] and frame_valid[word]

    def _bc0_cycles(self):
        cycles = set()
        if self.bc0_origin is not None:
            period = CYCLES_PER_BX * self.orbit_len
            stop = self.end_cycle if self.bc0_stop is None else self.bc0_stop
            cycles = set(range(self.bc0_origin, stop + 1, period))
        cycles = (cycles - self.bc0_missing) | self.bc0_extra
        for start, length in self.resets:
            cycles -= set(range(start, start + length))
        return {c for c in cycles if c <= self.end_cycle}

    def finish(self):
        if self.end_cycle is None:
            self.end()
        data, valid, sof, exch_data, exch_valid, exch_sof = self._render()
        stim = Stimulus(self.cfg, self.end_cycle, data, valid, sof, self._bc0_cycles(),
                        self.resets, self.axi, exch_data, exch_valid, exch_sof)
        lut_errors.attach(self, stim)
        if self.quiet_cycle is not None:
            self.timing.quiet = self.quiet_cycle
            self.daq.high_from = self.quiet_cycle - drain_cycles(self.cfg)
        stim.timing_system = self.timing
        stim.daq_ready = self.daq.pattern(self.end_cycle)
        stim.ram_upsets = sorted(self.ram_upsets, key=lambda u: u.cycle)
        self.stim = stim
        self.model = Block(stim).run()
        self._check_quiet()
        for function in self.checks:
            function(self.model)
        return self.model

    def _check_quiet(self):
        quiet = self.quiet_cycle
        if quiet is None:
            return
        model, stim = self.model, self.stim
        busy = []
        if quiet > self.end_cycle:
            busy.append("END comes first")
        if stim.valid[quiet:].any() or stim.sof[quiet:].any() or stim.data[quiet:].any():
            busy.append("link words")
        if stim.exch_valid[quiet:].any() or stim.exch_sof[quiet:].any() or stim.exch_data[quiet:].any():
            busy.append("exchange words")
        if any(cycle >= quiet for cycle in stim.bc0):
            busy.append("bc0_i")
        if any(start + length >= quiet for start, length in self.resets):
            busy.append("a reset")
        if any(cycle >= quiet for cycle in model.outputs):
            busy.append("output words")
        if model.locked:
            busy.append("a lock at END")
        if any(u.cycle >= quiet for u in stim.upsets) or any(c >= quiet for c in stim.irq_checks):
            busy.append("upsets or irq checks")
        if any(line[0] >= quiet for line in model.lut_errors.k_lines):
            busy.append("LUT word checks")
        ro = model.readout
        if any(c >= quiet for c in ro.l1a_pins + ro.ecr_pins):
            busy.append("L1A or ECR strobes")
        if any(cycle >= quiet for cycle, _, _ in ro.port):
            busy.append("readout words")
        if any(max(u.cycle, u.last or 0) >= quiet for u in stim.ram_upsets):
            busy.append("RAM upsets")
        if busy:
            raise ScenarioError(f"block not quiet from {quiet}: {', '.join(busy)}")

    # OUTPUT FILES

    def drive_lines(self):
        stim = self.stim
        events = []
        for cycle, link in zip(*np.nonzero(stim.valid | stim.sof | (stim.data != 0))):
            events.append((int(cycle), 1, f"{cycle} L {link} {int(stim.data[cycle, link]):08x} "
                                          f"{int(stim.valid[cycle, link])} {int(stim.sof[cycle, link])}"))
        pins = stim.exch_valid | stim.exch_sof | (stim.exch_data != 0)
        for cycle, lane in zip(*np.nonzero(pins)):
            events.append((int(cycle), 1, f"{cycle} E {lane} {int(stim.exch_data[cycle, lane]):08x} "
                                          f"{int(stim.exch_valid[cycle, lane])} "
                                          f"{int(stim.exch_sof[cycle, lane])}"))
        for cycle in sorted(stim.bc0):
            events.append((cycle, 0, f"{cycle} B"))
        for start, length in self.resets[1:]:
            events.append((start, 0, f"{start} RST {length}"))
        for order, op in enumerate(stim.axi):
            if op.kind == "W":
                text = f"{op.cycle} W {op.addr:08x} {op.data & 0xFFFFFFFF:08x} {op.resp}"
                if op.taken_at is not None:
                    text += f" {op.taken_at}"
            elif op.kind == "R" and op.timed is not None:
                first, values = op.timed
                table = "".join(f" {data & mask:08x} {mask:08x}" for data, mask in values)
                text = f"{op.cycle} T {op.addr:08x} {op.resp} {first} {len(values)}{table}"
            elif op.kind == "R":
                text = f"{op.cycle} R {op.addr:08x} {op.data:08x} {op.mask:08x} {op.resp}"
            elif op.kind == "N":
                text = f"{op.cycle} N {op.addr:08x} {op.data:08x} {op.mask:08x} {op.resp}"
            else:
                text = f"{op.cycle} P {op.addr:08x} {op.data:08x} {op.mask:08x} {op.tries}"
            events.append((op.cycle, 2 + order, text))
        events += lut_errors.drive_events(self)
        events += self._readout_drive_events()
        events += self.far_end
        if self.quiet_cycle is not None:
            events.append((self.quiet_cycle, 0, f"{self.quiet_cycle} QUIET"))
        events.sort(key=lambda e: (e[0], e[1]))
        lines = [text for _, _, text in events]
        lines.append(f"{self.end_cycle} END")
        return lines

    def expect_lines(self):
        model = self.model
        lines = []
        for cycle in sorted(model.outputs):
            if cycle > self.end_cycle:
                continue
            for link, (word, first) in sorted(model.outputs[cycle].items()):
                lines.append(lut_errors.expect_line(model, cycle, link, word, first))
        for cycle, bx, ref in model.x_lines:
            if cycle <= self.end_cycle:
                lines.append(f"{cycle} X {bx} {ref}")
        lines += self._readout_expect_lines()
        lines.sort(key=lambda line: int(line.split()[0]))
        return lines

    def _readout_drive_events(self):
        ro = self.model.readout
        events = [(cycle, 0, f"{cycle} L1A") for cycle in ro.l1a_pins]
        events += [(cycle, 0, f"{cycle} ECR") for cycle in ro.ecr_pins]
        ready = self.stim.daq_ready
        changes = [0] + [int(c) for c in np.nonzero(ready[1:] != ready[:-1])[0] + 1]
        events += [(cycle, 0, f"{cycle} DR {int(ready[cycle])}") for cycle in changes]
        for upset in self.stim.ram_upsets:
            bits = " ".join(str(bit) for bit in upset.bits)
            if upset.last is None:
                text = f"{upset.cycle} V {upset.ram} {upset.addr} {bits}"
            else:
                text = f"{upset.cycle} VW {upset.addr} {upset.last} {bits}"
            events.append((upset.cycle, 1, text))
        return events

    def _readout_expect_lines(self):
        ro = self.model.readout
        lines = []
        for cycle, fragment, index in ro.port:
            if cycle > self.end_cycle:
                continue
            sof, eof = int(index == 0), int(index == fragment.length - 1)
            mask = fragment.masks.get(index, 0xFFFFFFFF)
            if mask is None:
                lines.append(f"{cycle} DC {sof} {eof}")
            elif mask != 0xFFFFFFFF:
                lines.append(f"{cycle} DM {fragment.words[index]:08x} {mask:08x} {sof} {eof}")
            else:
                lines.append(f"{cycle} D {fragment.words[index]:08x} {sof} {eof}")
            if index == 0 and cycle == fragment.start:
                lines.append(f"{cycle} F {fragment.l1a.cycle}")
        for cycle, value in ro.busy_changes:
            if cycle <= self.end_cycle:
                lines.append(f"{cycle} Y {value}")
        return lines


# JET LINKS

@dataclass
class JetWord:
    cal_et: int
    eta: int
    phi: int
    q_lut: bool
    q_window: bool


def jet_factors(even, odd):
    """Jet LUT word with the factor of even compressed jet ET low and that of odd ET high."""
    mask = (1 << JET_FACTOR_BITS) - 1
    return even & mask | (odd & mask) << JET_FACTOR_BITS


def jet_words(cfg, xing):
    """Jets of links 4 and 5 in rank order, decoded from the output words of a crossing."""
    per_link = cfg.num_out // 2
    found = []
    empty = False
    for link in (4, 5):
        for slot, word in enumerate(xing.frames[link][2:8]):
            if slot >= per_link or not word >> 31:
                assert word == 0, f"jet link {link} word {slot + 2} is {word:#010x}"
                empty = empty or slot < per_link
                continue
            assert not empty, f"jet link {link} word {slot + 2} follows an empty slot"
            assert word & 0xFF == 0, f"jet link {link} word {slot + 2} is {word:#010x}"
            found.append(JetWord(word >> 18 & JET_CAL_MAX, word >> 13 & 0x1F, word >> 10 & 7,
                                 bool(word >> 9 & 1), bool(word >> 8 & 1)))
    return found


def jet_summary(xing):
    """Header and summary fields of links 4 and 5 of a crossing."""
    count_word, flag_word = xing.frames[4][8], xing.frames[5][8]
    headers = [xing.frames[link][0] for link in (4, 5)]
    assert [h >> 13 & 1 for h in headers] == [0, 1] and all(h >> 22 & 3 == 2 for h in headers)
    assert headers[0] ^ headers[1] == 1 << 13, [hex(h) for h in headers]
    assert count_word & ~(0x7F | 0x1F << 14) == 0 and flag_word >> 13 == 0
    mask = xing.frames[4][1] | (headers[0] >> 14 & 0xF) << 32
    return dict(count=count_word & 0x7F, overflow=count_word >> 14 & 0x1F,
                header_overflow=headers[0] >> 18 & 1, mask=mask,
                lut_sec=flag_word & 1, lut_ded=flag_word >> 1 & 1, pileup_sec=flag_word >> 4 & 1,
                pileup_ded=flag_word >> 5 & 1, bank=flag_word >> 6 & 1,
                invalid=flag_word >> 7 & 0x3F, any_invalid=headers[0] >> 21 & 1)


# SUMS LINK

def region_coefs(cfg, region=0, towers_per_turn=72):
    """SUM_COEF words of a region of a real phi sector.

    Core row i of region k is centred on phi = (k x core rows + i + 0.5) x 2 pi /
    towers_per_turn. cos and sin are each scaled by 2^14, rounded to the nearest
    integer with ties away from zero and clamped to the 16-bit code range.
    """
    step = 2 * math.pi / towers_per_turn
    first = (region * cfg.core_rows + 0.5) * step
    return sums.sector_coefs(cfg, first, step)


def sign_extended(word, bits):
    """Value of a signed sums word, checking that bits bits..31 repeat the sign."""
    value = word - (1 << 32) if word >> 31 else word
    assert -(1 << (bits - 1)) <= value < 1 << (bits - 1), f"{word:#010x} is not {bits}-bit signed"
    return value


def sums_words(xing):
    """ET, Ex, Ey, HT, MHTx and MHTy decoded from the link 6 frame of a crossing."""
    words = xing.frames[SUMS_LINK]
    for index in (2, 5):
        assert words[index] >> 17 == 0, f"sums word {index} is {words[index]:#010x}"
    return dict(et=words[2], ex=sign_extended(words[3], 19), ey=sign_extended(words[4], 19),
                ht=words[5], mhtx=sign_extended(words[6], 19), mhty=sign_extended(words[7], 19))


def sums_summary(xing):
    """Header and summary fields of link 6 of a crossing, checked against link 5."""
    words = xing.frames[SUMS_LINK]
    header, summary = words[0], words[8]
    assert header >> 22 & 3 == KIND_SUMS and header >> 13 & 1 == 0 and header >> 24 == 0
    assert header ^ xing.frames[4][0] == (KIND_SUMS ^ KIND_JET) << 22, hex(header)
    assert words[1] == xing.frames[4][1]
    assert summary & 0x1FFF == xing.frames[5][8] & 0x1FFF and summary >> 27 == 0
    assert summary >> 2 & 3 == 0
    return dict(lut_sec=summary & 1, lut_ded=summary >> 1 & 1, pileup_sec=summary >> 4 & 1,
                pileup_ded=summary >> 5 & 1, bank=summary >> 6 & 1, invalid=summary >> 7 & 0x3F,
                jet_count=summary >> 13 & 0x7F, ht_count=summary >> 20 & 0x7F,
                overflow=header >> 18 & 1, lut_ready=header >> 20 & 1,
                any_invalid=header >> 21 & 1, mask=words[1] | (header >> 14 & 0xF) << 32)


__all__ = ["Scenario", "ScenarioError", "ModelError", "JetWord", "jet_factors", "jet_words",
           "jet_summary", "region_coefs", "sign_extended", "sums_words", "sums_summary"]
