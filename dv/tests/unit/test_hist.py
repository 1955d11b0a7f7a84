import os
import random

import cocotb
from cocotb.triggers import FallingEdge, Timer

from common.runner import run_cocotb, start_clock, watchdog

# See test_sorter.py: random initial values give a clock edge at time zero.
TIME_ZERO_PLUSARGS = ["+verilator+rand+reset+1"]

CADENCE = 48
WIDTHS_RESET = 0x6A01  # HIST_WIDTHS after reset, two bits per histogram
WIDTH_MAX = 3

FULL_SIZE = {"NumHistograms": 8, "NumBins": 32, "ValueW": 8, "BinW": 32, "EventW": 32}
SATURATING = {**FULL_SIZE, "BinW": 4, "EventW": 4}
SMALL = {"NumHistograms": 3, "NumBins": 8, "ValueW": 5, "BinW": 4, "EventW": 4}


def read(signal):
    raw = signal.value
    return raw.to_unsigned() if hasattr(raw, "to_unsigned") else int(raw)


class Config:
    def __init__(self, dut):
        self.histograms = int(os.environ["HIST_HISTOGRAMS"])
        self.bins = int(os.environ["HIST_BINS"])
        self.value_w = int(os.environ["HIST_VALUE_W"])
        self.bin_w = int(os.environ["HIST_BIN_W"])
        self.event_w = int(os.environ["HIST_EVENT_W"])
        self.value_max = (1 << self.value_w) - 1
        self.bin_max = (1 << self.bin_w) - 1
        self.event_max = (1 << self.event_w) - 1
        self.update_cycles = self.histograms + 1
        self.reset_widths = [(WIDTHS_RESET >> 2 * h) & 3 for h in range(self.histograms)]

        # The build must have the parameters the test was told
        assert len(dut.read_data_o) == self.bin_w
        assert len(dut.frozen_events_o) == self.event_w
        assert len(dut.frozen_widths_o) == 2 * self.histograms
        assert len(dut.record_value_i) == self.value_w * self.histograms
        assert 1 << len(dut.read_bin_i) == self.bins

    def pack_values(self, values):
        return sum(v << (self.value_w * h) for h, v in enumerate(values))

    def pack_widths(self, widths):
        return sum(w << (2 * h) for h, w in enumerate(widths))


# REFERENCE MODEL
# Written from the Occupancy histograms section of the interface
# specification. An update lands whole in the bank live at its record cycle,
# because the frozen bank, the only one read, changes only at a swap.
class Bank:
    def __init__(self, widths):
        self.counts = {}  # (histogram, bin), absent bins read zero
        self.events = 0
        self.widths = list(widths)


class Model:
    def __init__(self, cfg):
        self.cfg = cfg
        self.cases = {}
        self.reset()

    def hit(self, name):
        self.cases[name] = self.cases.get(name, 0) + 1

    def reset(self):
        self.banks = [Bank(self.cfg.reset_widths), Bank(self.cfg.reset_widths)]
        self.live = 0
        self.last_record = None
        self.request_cycle = None  # swap_req_i cycle C + 1 of the waiting swap
        self.swap_cycle = None  # its cycle S
        self.reads = []  # (cycle the data shows, value)

    @property
    def frozen(self):
        return self.banks[1 - self.live]

    def in_flight(self, cycle):
        return self.last_record is not None and self.last_record <= cycle <= self.last_record + self.cfg.histograms

    def swap_for(self, cycle):
        """Cycle S of a request seen in cycle."""
        return self.last_record + self.cfg.update_cycles if self.in_flight(cycle) else cycle

    def bin_of(self, value, width):
        return min(value >> width, self.cfg.bins - 1)

    def expected(self, cycle):
        waiting = self.swap_cycle is not None and self.request_cycle < cycle <= self.swap_cycle
        shown = [value for at, value in self.reads if at <= cycle]
        return {
            "pending": int(waiting),
            "frozen_widths": self.cfg.pack_widths(self.frozen.widths),
            "frozen_events": self.frozen.events,
            "read_data": shown[-1] if shown else None,
        }

    def step(self, cycle, stim):
        cfg = self.cfg
        if stim.record is not None:
            assert not self.in_flight(cycle), f"stimulus: record in cycle {cycle} inside an update"
            assert self.swap_cycle != cycle, f"stimulus: record in the swap cycle {cycle}"
            self.last_record = cycle
            bank = self.banks[self.live]
            for h, value in enumerate(stim.record):
                key = (h, self.bin_of(value, bank.widths[h]))
                count = bank.counts.get(key, 0)
                if count == cfg.bin_max:
                    self.hit("bin_saturated")
                bank.counts[key] = min(count + 1, cfg.bin_max)
            if bank.events == cfg.event_max:
                self.hit("events_saturated")
            bank.events = min(bank.events + 1, cfg.event_max)

        if stim.read is not None:
            h, b = stim.read
            self.reads = self.reads[-1:] + [(cycle + 2, self.frozen.counts.get((h, b), 0))]

        if stim.swap:
            if self.swap_cycle is not None and cycle <= self.swap_cycle:
                self.hit("absorbed")
                if cycle == self.swap_cycle:
                    self.hit("absorbed_in_swap_cycle")
            else:
                self.request_cycle = cycle
                self.swap_cycle = self.swap_for(cycle)
                self.hit("swap_waits" if self.swap_cycle > cycle else "swap_at_once")

        if self.swap_cycle == cycle:
            self.live = 1 - self.live
            self.banks[self.live] = Bank(stim.widths)
            self.swap_cycle = None
            self.hit("swap")


# STIMULUS
class Stim:
    def __init__(self, widths):
        self.record = None
        self.swap = False
        self.widths = widths
        self.read = None


class Plan:
    """Inputs by cycle. Records may be a callable that draws the values from the live widths."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.records = {}
        self.swaps = set()
        self.reads = {}
        self.widths = {}  # cycle from which widths_i holds a new setting
        self.resets = {}  # cycle of the assertion and the cycles held
        self.sweep_gaps = None  # background reads of every bin, gaps drawn from this list
        self.length = 0

    def add_swap(self, cycle):
        self.swaps.add(cycle)
        self.length = max(self.length, cycle + 1)

    def add_record(self, cycle, values):
        self.records[cycle] = values
        self.length = max(self.length, cycle + 1)

    def add_random_record(self, cycle, rng):
        """A record whose values are drawn in its cycle from the widths of the live bank."""
        self.add_record(cycle, lambda model: [
            random_value(rng, self.cfg, w) for w in model.banks[model.live].widths])


def edge_values(cfg, width):
    """Values on both sides of every bin edge of a width, with zero and the largest value."""
    values = {0, cfg.value_max}
    for b in range(1, cfg.bins):
        values.update(v for v in ((b << width) - 1, b << width) if v <= cfg.value_max)
    return sorted(values)


def random_value(rng, cfg, width):
    edge = rng.randrange(1, cfg.bins) << width
    top = (cfg.bins - 1) << width
    value = rng.choice([edge, edge - 1, top, top - 1, 0, cfg.value_max, rng.randrange(cfg.value_max + 1)])
    return max(0, min(cfg.value_max, value))


def random_widths(rng, cfg):
    return [rng.randrange(WIDTH_MAX + 1) for _ in range(cfg.histograms)]


def record_cycles(rng, first, count, spacings=(CADENCE, CADENCE + 1)):
    cycles = [first]
    for _ in range(count - 1):
        cycles.append(cycles[-1] + rng.choice(spacings))
    return cycles


# BENCH
class Bench:
    def __init__(self, dut, cfg):
        self.dut = dut
        self.cfg = cfg
        self.model = Model(cfg)
        self.junk = random.Random(5)  # inputs outside their valid cycles
        self.read_seen = {}  # (histogram, width of the frozen bank, bin) read with a nonzero count
        self.reads_checked = 0

    def drive(self, stim):
        dut, cfg = self.dut, self.cfg
        dut.record_valid_i.value = int(stim.record is not None)
        values = stim.record if stim.record is not None else [
            self.junk.randrange(cfg.value_max + 1) for _ in range(cfg.histograms)]
        dut.record_value_i.value = cfg.pack_values(values)
        dut.swap_req_i.value = int(stim.swap)
        dut.widths_i.value = cfg.pack_widths(stim.widths)
        read = stim.read if stim.read is not None else (
            self.junk.randrange(cfg.histograms), self.junk.randrange(cfg.bins))
        dut.read_req_i.value = int(stim.read is not None)
        dut.read_hist_i.value = read[0]
        dut.read_bin_i.value = read[1]

    def check_reset_values(self, when):
        dut, cfg = self.dut, self.cfg
        assert read(dut.pending_o) == 0, f"pending_o {when}"
        assert read(dut.frozen_widths_o) == cfg.pack_widths(cfg.reset_widths), f"frozen_widths_o {when}"
        assert read(dut.frozen_events_o) == 0, f"frozen_events_o {when}"

    def check(self, cycle):
        dut = self.dut
        want = self.model.expected(cycle)
        got = {
            "pending": read(dut.pending_o),
            "frozen_widths": read(dut.frozen_widths_o),
            "frozen_events": read(dut.frozen_events_o),
            "read_data": read(dut.read_data_o),
        }
        for name in ("pending", "frozen_widths", "frozen_events"):
            assert got[name] == want[name], f"cycle {cycle}: {name} {got[name]:#x}, expected {want[name]:#x}"
        if want["read_data"] is not None:
            assert got["read_data"] == want["read_data"], (
                f"cycle {cycle}: read_data_o {got['read_data']:#x}, expected {want['read_data']:#x}")

    async def start(self, watchdog_cycles):
        dut = self.dut
        dut.rst_ni.value = 0
        self.drive(Stim(self.cfg.reset_widths))
        await Timer(1, "ns")
        start_clock(dut.clk_i)
        cocotb.start_soon(watchdog(dut.clk_i, watchdog_cycles, "histogram test"))
        for _ in range(3):
            await FallingEdge(dut.clk_i)
            self.check_reset_values("in reset")
        dut.rst_ni.value = 1

    async def run(self, plan, rng):
        """Drive the plan from cycle 0 and compare every output in every cycle with the model."""
        dut, cfg, model = self.dut, self.cfg, self.model
        widths = list(cfg.reset_widths)
        queue, next_sweep = [], 0
        cycle = 0
        while cycle < plan.length:
            await FallingEdge(dut.clk_i)
            self.check(cycle)
            if any(at == cycle for at, _ in model.reads):
                self.reads_checked += 1

            # RESET
            if cycle in plan.resets:
                held = plan.resets[cycle]
                dut.rst_ni.value = 0
                await Timer(1, "ns")
                self.check_reset_values("right after the reset edge")
                model.reset()
                model.hit("reset")
                for _ in range(held):
                    await FallingEdge(dut.clk_i)
                    self.check_reset_values("in reset")
                dut.rst_ni.value = 1
                cycle += held
                next_sweep = cycle

            stim = Stim(widths)
            if cycle in plan.widths:
                widths = list(plan.widths[cycle])
                stim.widths = widths
            if cycle in plan.records:
                record = plan.records[cycle]
                stim.record = record(model) if callable(record) else record
            stim.swap = cycle in plan.swaps
            if cycle in plan.reads:
                stim.read = plan.reads[cycle]
            elif plan.sweep_gaps is not None and cycle >= next_sweep:
                if not queue:
                    queue = [(h, b) for h in range(cfg.histograms) for b in range(cfg.bins)]
                    rng.shuffle(queue)
                stim.read = queue.pop()
                next_sweep = cycle + rng.choice(plan.sweep_gaps)

            if stim.read is not None:
                h, b = stim.read
                if model.frozen.counts.get((h, b), 0):
                    key = (h, model.frozen.widths[h], b)
                    self.read_seen[key] = self.read_seen.get(key, 0) + 1
            self.drive(stim)
            model.step(cycle, stim)
            cycle += 1

        # Let the last read show
        for _ in range(3):
            await FallingEdge(dut.clk_i)
            self.check(cycle)
            cycle += 1
        dut._log.info("cases %s, reads checked %d", model.cases, self.reads_checked)

    def require(self, *names):
        for name in names:
            assert self.model.cases.get(name, 0) > 0, f"case {name} never happened, cases {self.model.cases}"


async def bench_for(dut, watchdog_cycles, seed):
    """A started bench, its configuration, the random stream of the test and an empty plan."""
    cfg = Config(dut)
    bench = Bench(dut, cfg)
    await bench.start(watchdog_cycles)
    return bench, cfg, random.Random(seed), Plan(cfg)


def reachable_bins(cfg, width):
    return sorted({min(v >> width, cfg.bins - 1) for v in range(cfg.value_max + 1)})


# TESTS
@cocotb.test()
async def random_traffic(dut):
    """Records at 48 and 49 cycles, random widths and swaps, and reads of every bin all the time."""
    bench, cfg, rng, plan = await bench_for(dut, 40_000, 17)
    plan.sweep_gaps = [1, 2, 3, 4, 4, 5]

    for cycle in record_cycles(rng, 30, 300):
        plan.add_random_record(cycle, rng)
    for cycle in range(0, plan.length, 20):
        plan.widths[cycle + rng.randrange(20)] = random_widths(rng, cfg)
    cycle, end = 10, plan.length
    while cycle < end:
        plan.add_swap(cycle)
        if rng.random() < 0.3:
            plan.add_swap(cycle + rng.randrange(1, 12))
        cycle += rng.choice([1, 2, 9, 30, 200, 400, 700])
    plan.length += 40

    await bench.run(plan, rng)
    bench.require("swap_waits", "swap_at_once", "absorbed")
    assert bench.reads_checked > 1000


@cocotb.test()
async def bin_edges(dut):
    """Every width in every histogram, with values on both sides of every bin edge, zero and the maximum."""
    bench, cfg, rng, plan = await bench_for(dut, 60_000, 23)
    plan.sweep_gaps = [1, 2, 3, 4]

    cycle = 5
    for shift in range(WIDTH_MAX + 1):
        widths = [(shift + h) % (WIDTH_MAX + 1) for h in range(cfg.histograms)]
        plan.widths[cycle] = widths
        plan.add_swap(cycle + 1)
        edges = [edge_values(cfg, w) for w in widths]
        count = max(len(e) for e in edges)
        first = cycle + 3
        for k, at in enumerate(record_cycles(rng, first, count)):
            plan.add_record(at, [edges[h][(k + h) % len(edges[h])] for h in range(cfg.histograms)])
        cycle = plan.length + 20
    plan.add_swap(cycle)

    # Long enough for several sweeps of the last frozen bank
    plan.length = cycle + 8 * cfg.histograms * cfg.bins

    await bench.run(plan, rng)
    for h in range(cfg.histograms):
        for w in range(WIDTH_MAX + 1):
            for b in reachable_bins(cfg, w):
                assert (h, w, b) in bench.read_seen, f"bin {b} of histogram {h} at width {w} never read counted"


@cocotb.test()
async def swap_around_update(dut):
    """A swap request in every cycle relative to an update, with absorbed requests and reads at the swap.

    widths_i changes in every cycle, so the swap must take the widths of its
    own cycle.
    """
    bench, cfg, rng, plan = await bench_for(dut, 40_000, 31)
    span = cfg.update_cycles
    offsets = range(-3, span + 3)
    variants = ["alone", "next", "at_swap", "after_swap", "every_cycle", "two_after"]
    reads = [-1, 0, 1, 2]

    first = 20
    number = 0
    for variant in variants:
        for offset in offsets:
            record = first + number * CADENCE
            plan.add_random_record(record, rng)
            request = record + offset
            swap = record + span if 0 <= offset < span else request
            plan.add_swap(request)
            if variant == "next":
                plan.add_swap(request + 1)
            elif variant == "at_swap":
                plan.add_swap(swap)
            elif variant == "after_swap":
                plan.add_swap(swap + 1)
            elif variant == "every_cycle":
                for extra in range(request + 1, swap + 2):
                    plan.add_swap(extra)
            elif variant == "two_after":
                plan.add_swap(swap + 2)
            at = swap + reads[number % len(reads)]
            if at >= request:
                plan.reads[at] = (rng.randrange(cfg.histograms), rng.randrange(cfg.bins))
            number += 1
    plan.length += 60
    for cycle in range(plan.length):
        plan.widths[cycle] = random_widths(rng, cfg)

    # Reads of every bin between the directed ones
    plan.sweep_gaps = [3, 4]

    await bench.run(plan, rng)
    bench.require("swap_waits", "swap_at_once", "absorbed", "absorbed_in_swap_cycle")


@cocotb.test()
async def held_requests(dut):
    """swap_req_i high for long stretches, over updates and between them."""
    bench, cfg, rng, plan = await bench_for(dut, 20_000, 37)
    plan.sweep_gaps = [1, 3]
    for cycle in record_cycles(rng, 10, 60):
        plan.add_random_record(cycle, rng)
    cycle = 0
    while cycle < plan.length:
        stretch = rng.choice([1, 2, 3, 10, 30, 60])
        for at in range(cycle, cycle + stretch):
            plan.add_swap(at)
        cycle += stretch + rng.choice([1, 2, 5, 40, 100])
    for cycle in range(0, plan.length, 7):
        plan.widths[cycle] = random_widths(rng, cfg)
    plan.length += 20

    await bench.run(plan, rng)
    bench.require("swap_waits", "swap_at_once", "absorbed", "absorbed_in_swap_cycle")


@cocotb.test()
async def reset_in_update(dut):
    """Reset in every cycle of an update and while a swap waits, with a read in the first cycle after it."""
    bench, cfg, rng, plan = await bench_for(dut, 80_000, 41)
    plan.sweep_gaps = [2, 3, 4]
    span = cfg.update_cycles

    cycle = 10
    for offset in range(1, span + 2):
        for held in (1, 3):
            for waiting in (False, True):
                # Fill both banks, then a record and the reset inside its update
                plan.widths[cycle] = random_widths(rng, cfg)
                records = record_cycles(rng, cycle + 2, 6)
                for at in records:
                    plan.add_random_record(at, rng)
                plan.add_swap(records[2] + 20)
                last = records[-1]
                if waiting:
                    plan.add_swap(last + rng.randrange(offset))
                reset = last + offset
                plan.resets[reset] = held
                after = reset + held
                plan.reads[after] = (rng.randrange(cfg.histograms), rng.randrange(cfg.bins))
                plan.length = max(plan.length, after + 1)

                # Then the banks must count from zero again
                records = record_cycles(rng, after + rng.choice([1, 5, 30]), 4)
                for at in records:
                    plan.add_random_record(at, rng)
                plan.add_swap(records[-1] + rng.randrange(-2, span + 2))
                cycle = plan.length + 300
                plan.length = cycle

    await bench.run(plan, rng)
    bench.require("reset", "swap_waits", "swap_at_once")


@cocotb.test()
async def saturation(dut):
    """Bins and event counts at their largest value counted again, at reduced count widths."""
    bench, cfg, rng, plan = await bench_for(dut, 20_000, 43)
    assert cfg.bin_max < 1000 and cfg.event_max < 1000, "saturation needs a build with narrow counts"
    plan.sweep_gaps = [1, 2, 3]
    plan.widths[0] = [0] * cfg.histograms
    plan.add_swap(1)

    # Even bins saturate while the odd bin of the same word keeps counting
    count = max(cfg.bin_max, cfg.event_max) + 5
    cycle = 5
    for at in record_cycles(rng, cycle, count):
        plan.add_record(at, [2 * (h % (cfg.bins // 2)) for h in range(cfg.histograms)])
    odd = record_cycles(rng, plan.length + CADENCE, 4)
    for at in odd:
        plan.add_record(at, [2 * (h % (cfg.bins // 2)) + 1 for h in range(cfg.histograms)])
    plan.add_swap(plan.length + 3)

    # The other bank, with odd bins saturating and the largest value in the top bin
    for at in record_cycles(rng, plan.length + 10, count):
        plan.add_record(at, [cfg.value_max if h % 2 else 1 for h in range(cfg.histograms)])
    plan.add_swap(plan.length + 3)
    plan.length += 8 * cfg.histograms * cfg.bins

    await bench.run(plan, rng)
    bench.require("bin_saturated", "events_saturated")


# RUNNERS
ALL_TESTS = ["random_traffic", "bin_edges", "swap_around_update", "held_requests", "reset_in_update",
             "saturation"]
# Saturation of 32-bit counts is out of reach in simulation, so the full-size
# builds leave that test to the narrow builds.
FULL_SIZE_TESTS = [name for name in ALL_TESTS if name != "saturation"]


def environment(parameters):
    return {
        "HIST_HISTOGRAMS": str(parameters["NumHistograms"]),
        "HIST_BINS": str(parameters["NumBins"]),
        "HIST_VALUE_W": str(parameters["ValueW"]),
        "HIST_BIN_W": str(parameters["BinW"]),
        "HIST_EVENT_W": str(parameters["EventW"]),
    }


def run_hist(name, parameters, tests, macro=False):
    models = ["dv/models/fakeregfile_64x64.sv", "dv/models/fakeregfile_128x64.sv"] if macro else []
    run_cocotb(
        name=f"hist/{name}",
        toplevel="gpf_hist",
        test_module="test_hist",
        filelist=None,
        sources=["rtl/gpf_pkg.sv", *models, "rtl/gpf_ram_1r1w.sv", "rtl/gpf_hist.sv"],
        defines={"GPF_MACRO_RAM": 1} if macro else None,
        parameters=None if parameters == FULL_SIZE else parameters,
        build_args=["-j", "2"],
        testcase=tests,
        plusargs=TIME_ZERO_PLUSARGS,
        extra_env=environment(parameters),
    )


def test_hist():
    """Default parameters, behavioural RAM."""
    run_hist("unit_hist", FULL_SIZE, FULL_SIZE_TESTS)


def test_hist_macro():
    """Default parameters on the 128x64 register-file macro model."""
    run_hist("unit_hist_macro", FULL_SIZE, FULL_SIZE_TESTS, macro=True)


def test_hist_saturation():
    """4-bit bins and event counts, so that both saturate."""
    run_hist("unit_hist_saturation", SATURATING, ALL_TESTS)


def test_hist_small():
    """Three histograms of eight bins and 5-bit values."""
    run_hist("unit_hist_small", SMALL, ALL_TESTS)
