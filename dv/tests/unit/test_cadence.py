import random
from dataclasses import dataclass
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from common.runner import run_cocotb, start_clock, watchdog

# SPECIFICATION FIGURES
NUM_LINKS = 4
CADENCE = 48
WINDOW = 8
QUIET = 8
EARLY = 7
LOSS_RUN = 4
BX_PER_EVENT = 6
BX_PER_ORBIT = 3564
CAPACITY = (32, 24, 16, 4)
MUON_LINK = 3

# Port cycle 1 is the first rising edge with reset released, and tready is high from cycle 2.
FIRST_READY = 2

# Event cycle 0 is two port cycles after phase 0, and the receivers add one output register.
EVENT_DELAY = 2
RX_DELAY = 3
WINDOW_END = 8
SETTLE = 12
CLOSE = 60
SWAP = 64

FLAG_BITS = ("bx_mismatch", "truncated", "overlong", "missing", "framing")
COUNTER_BITS = ("overflow", "discarded", "framing", "missing", "overlong", "truncated", "bx_mismatch")


def bx_advance(bx):
    bx += BX_PER_EVENT
    return bx - BX_PER_ORBIT if bx >= BX_PER_ORBIT else bx


HEADER_IGNORED = 0xFFFF_FFFF_FF00_F000


def header_word(bx, count, junk=0):
    """Header beat with the ignored bits filled from junk."""
    return (bx & 0xFFF) | ((count & 0xFF) << 16) | (junk & HEADER_IGNORED)


# STIMULUS
class Stimulus:
    """Port beats per link, keyed by the port cycle of their transfer."""

    def __init__(self):
        self.beats = [{} for _ in range(NUM_LINKS)]
        self.commit = {}  # DUT cycle -> commit_pending_i
        self.held = [False] * NUM_LINKS  # beat of cycle FIRST_READY offered during reset

    def beat(self, link, cycle, data, last=False, user=False):
        assert cycle >= FIRST_READY, f"link {link}: beat at cycle {cycle} before tready"
        assert cycle not in self.beats[link], f"link {link}: two beats at cycle {cycle}"
        self.beats[link][cycle] = (data & ((1 << 64) - 1), bool(last), bool(user))

    def free(self, link, cycle):
        return cycle not in self.beats[link]

    def header(self, link, cycle, bx, count, last=False, junk=0):
        self.beat(link, cycle, header_word(bx, count, junk), last=last, user=True)

    def event(self, link, cycle, bx, count, beats=None, rng=None, gap=0.0):
        """Header at cycle and then beats object beats (announced by default), tlast on the last one.

        Returns the cycle after the final beat.
        """
        announced = count + (1 if link == MUON_LINK else 0)
        beats = announced if beats is None else beats
        rng = rng or random.Random(cycle * 7 + link)
        self.header(link, cycle, bx, count, last=beats == 0, junk=rng.getrandbits(64))
        cycle += 1
        for n in range(beats):
            while rng.random() < gap:
                cycle += 1
            self.beat(link, cycle, rng.getrandbits(64), last=n == beats - 1)
            cycle += 1
        return cycle

    def length(self):
        return max((max(b) for b in self.beats if b), default=0)


# CADENCE REFERENCE
@dataclass
class Event:
    phase0: int  # port cycle
    bx: int
    number: int
    commit: bool

    @property
    def parity(self):
        return self.number % 2

    @property
    def set(self):
        return self.number % 3

    @property
    def start(self):
        return self.phase0 + EVENT_DELAY


class CadenceRef:
    """The cadence rules of the interface specification, one port cycle at a time."""

    def __init__(self):
        self.header_cycles = set()
        self.locked = False
        self.candidate = None  # (cycle, bx)
        self.next_phase0 = None
        self.miss_run = 0
        self.early_run = 0
        self.events = []
        self.losses = []
        self.confirms = []
        self.locked_after = {}  # port cycle -> lock state after it

    def step(self, cycle, headers, commit_pending):
        """headers: crossing numbers of the header beats in this cycle, lowest link first."""
        bx = headers[0] if headers else None
        recent = [c in self.header_cycles for c in range(cycle - QUIET, cycle)]
        leading = bool(headers) and cycle - QUIET >= FIRST_READY and not any(recent)

        if self.locked and cycle == self.next_phase0:
            miss = not headers
            early = any(c in self.header_cycles for c in range(cycle - EARLY, cycle))
            self.miss_run = self.miss_run + 1 if miss else 0
            self.early_run = self.early_run + 1 if early else 0
            if self.miss_run >= LOSS_RUN or self.early_run >= LOSS_RUN:
                self.locked = False
                self.losses.append(cycle)
            else:
                self._start(cycle, bx_advance(self.events[-1].bx), commit_pending)

        if not self.locked and leading:
            candidate = self.candidate
            if candidate and cycle - candidate[0] == CADENCE and bx == bx_advance(candidate[1]):
                self.locked = True
                self.candidate = None
                self.miss_run = self.early_run = 0
                self.confirms.append(cycle)
                self._start(cycle, bx, commit_pending)
            else:
                self.candidate = (cycle, bx)

        if headers:
            self.header_cycles.add(cycle)
        self.locked_after[cycle] = self.locked

    def _start(self, cycle, bx, commit_pending):
        self.events.append(Event(cycle, bx, len(self.events), commit_pending))
        self.next_phase0 = cycle + CADENCE

    def latest(self, cycle):
        """Latest event started at or before this port cycle."""
        found = None
        for event in self.events:
            if event.phase0 <= cycle:
                found = event
        return found


def cadence_expect(ref, cycles):
    """Expected cadence outputs per DUT cycle, 1 to cycles."""
    by_start = {e.start: e for e in ref.events}
    closes = {e.start + CLOSE: e for e in ref.events}
    swaps = {e.start + SWAP: e for e in ref.events}
    takes = {e.phase0 + 1 for e in ref.events if e.commit}
    losses = {c + EVENT_DELAY for c in ref.losses}
    expected = {}
    latest = None
    for cycle in range(1, cycles + 1):
        latest = by_start.get(cycle, latest)
        age = cycle - latest.start if latest else None
        ctx = (latest.bx << 4 | latest.parity << 3 | latest.set << 1 | latest.commit) if latest else 0
        expected[cycle] = {
            "evt_start_o": int(cycle in by_start),
            "evt_ctx_o": ctx,
            "expected_bx_o": latest.bx if latest else 0,
            "window_o": int(age is not None and age < WINDOW),
            "late_o": int(age is not None and WINDOW <= age < CADENCE),
            "window_end_o": int(age == WINDOW_END),
            "settle_o": int(age == SETTLE),
            "close_o": int(cycle in closes),
            "close_parity_o": closes[cycle].parity if cycle in closes else 0,
            "swap_o": int(cycle in swaps),
            "swap_parity_o": swaps[cycle].parity if cycle in swaps else 0,
            "locked_o": int(ref.locked_after.get(cycle - EVENT_DELAY, False)),
            "lock_lost_o": int(cycle in losses),
            "commit_take_o": int(cycle in takes),
        }
    return expected


def run_reference(stim, cycles, link_refs=()):
    ref = CadenceRef()
    for cycle in range(1, cycles + 1):
        beats = [stim.beats[link].get(cycle) for link in range(NUM_LINKS)]
        headers = [b[0] & 0xFFF for b in beats if b and b[2]]
        ref.step(cycle, headers, bool(stim.commit.get(cycle + 1, 0)))
        for link_ref in link_refs:
            link_ref.step(cycle, beats[link_ref.link], ref)
    return ref


# HARNESS
def _drive(dut, stim, cycle, in_reset=False):
    data = valid = last = user = 0
    for link in range(NUM_LINKS):
        beat = stim.beats[link].get(cycle)
        if in_reset or cycle < FIRST_READY:
            beat = stim.beats[link].get(FIRST_READY) if stim.held[link] else None
        if beat:
            data |= beat[0] << (64 * link)
            valid |= 1 << link
            last |= beat[1] << link
            user |= beat[2] << link
    dut.tdata_i.value = data
    dut.tvalid_i.value = valid
    dut.tlast_i.value = last
    dut.tuser_i.value = user
    dut.commit_pending_i.value = int(bool(stim.commit.get(cycle, 0)))


async def run_front(dut, stim, cycles, checks=()):
    """Drive the stimulus from reset and compare every output with the expectations each cycle.

    checks are callables (cycle, dut) that raise on a mismatch of other outputs.
    """
    expected = cadence_expect(run_reference(stim, cycles), cycles)

    dut.rst_ni.value = 0
    _drive(dut, stim, 0, in_reset=True)
    await Timer(1, "ns")
    dut.hold_release.value = 1
    start_clock(dut.clk_i)
    cocotb.start_soon(watchdog(dut.clk_i, cycles + 40, "front test"))
    for _ in range(5):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        assert int(dut.tready_o.value) == 0, "tready high in reset"
        assert int(dut.evt_start_o.value) == 0
        assert int(dut.locked_o.value) == 0

    for cycle in range(1, cycles + 1):
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        _drive(dut, stim, cycle)
        await ReadOnly()
        tready = int(dut.tready_o.value)
        assert tready == (0xF if cycle >= FIRST_READY else 0), f"cycle {cycle}: tready {tready:x}"
        for name, value in expected[cycle].items():
            got = int(getattr(dut, name).value)
            assert got == value, f"cycle {cycle}: {name} is {got:#x}, expected {value:#x}"
        for check in checks:
            check(cycle, dut)
        await RisingEdge(dut.clk_i)


# SCENARIOS
def grid_events(stim, first, count, bx, lags=None, rng=None, links=range(NUM_LINKS), objects=0):
    """Events on a 48-cycle grid from port cycle first, one header per link at its lag."""
    rng = rng or random.Random(first)
    for k in range(count):
        phase0 = first + k * CADENCE
        event_lags = lags(k) if callable(lags) else (lags or [0] * NUM_LINKS)
        for link in links:
            n = objects if link != MUON_LINK else min(objects, CAPACITY[MUON_LINK])
            stim.event(link, phase0 + event_lags[link], bx, n, rng=rng)
        bx = bx_advance(bx)
    return bx


def random_lags(rng):
    def lags(_):
        values = [rng.randint(0, 7) for _ in range(NUM_LINKS)]
        values[rng.randrange(NUM_LINKS)] = 0
        return values

    return lags


@cocotb.test()
async def lock_from_reset(dut):
    stim = Stimulus()
    grid_events(stim, 20, 8, 100, objects=3)
    ref = run_reference(stim, 480)
    assert ref.confirms == [68] and len(ref.events) == 9 and not ref.losses
    await run_front(dut, stim, 480)


@cocotb.test()
async def header_held_through_reset(dut):
    stim = Stimulus()
    stim.held = [True, False, False, False]
    grid_events(stim, FIRST_READY, 6, 3560, links=[0])
    grid_events(stim, FIRST_READY + 1, 6, 3560, links=[1, 2, 3])
    ref = run_reference(stim, 360)
    assert ref.confirms == [FIRST_READY + 2 * CADENCE], "held header must not be leading"
    await run_front(dut, stim, 360)


@cocotb.test()
@cocotb.parametrize(first=[9, 10])
async def early_header_after_reset(dut, first):
    stim = Stimulus()
    grid_events(stim, first, 6, 7)
    ref = run_reference(stim, 360)
    assert ref.confirms == [first + (2 if first < FIRST_READY + QUIET else 1) * CADENCE]
    await run_front(dut, stim, 360)


@cocotb.test()
async def lowest_link_bx(dut):
    stim = Stimulus()
    for cycle, bxs in ((20, (100, 100)), (68, (555, 106)), (116, (561, 112))):
        stim.header(1, cycle, bxs[0], 0, last=True)
        stim.header(3, cycle, bxs[1], 0, last=True)
    ref = run_reference(stim, 250)
    assert ref.confirms == [116] and ref.events[0].bx == 561
    await run_front(dut, stim, 250)


@cocotb.test()
async def lagging_links(dut):
    rng = random.Random(11)
    stim = Stimulus()
    grid_events(stim, 30, 12, 1000, lags=random_lags(rng), rng=rng, objects=4)
    ref = run_reference(stim, 700)
    assert ref.confirms == [78] and not ref.losses
    await run_front(dut, stim, 700)


@cocotb.test()
async def every_lag(dut):
    stim = Stimulus()
    grid_events(stim, 30, 10, 50, lags=lambda k: [0, k % 8, (k + 3) % 8, 7])
    ref = run_reference(stim, 600)
    assert ref.confirms == [78] and not ref.losses
    await run_front(dut, stim, 600)


@cocotb.test()
async def leading_link(dut):
    stim = Stimulus()
    # Link 2 moves 3 cycles ahead of the grid from event 3 on.
    grid_events(stim, 30, 14, 200, lags=lambda k: [0, 2, -3 if k >= 3 else 1, 4])
    ref = run_reference(stim, 800)
    assert len(ref.losses) == 1, ref.losses
    assert ref.losses[0] == 30 + 6 * CADENCE, "lost at the fourth early phase 0"
    assert ref.confirms[1] % CADENCE == (30 - 3) % CADENCE, "relocked on the leading link"
    await run_front(dut, stim, 800)


@cocotb.test()
async def early_window_edges(dut):
    stim = Stimulus()
    grid_events(stim, 30, 16, 900)
    # Stray headers at phase 40 are not early, the ones at phase 41 are.
    for k in range(2, 7):
        stim.header(1, 30 + k * CADENCE + 40, 5, 0, last=True)
    for k in range(8, 12):
        stim.header(2, 30 + k * CADENCE + 41, 5, 0, last=True)
    ref = run_reference(stim, 800)
    assert ref.losses == [30 + 12 * CADENCE], ref.losses
    await run_front(dut, stim, 800)


@cocotb.test()
async def misses_lose_lock(dut):
    stim = Stimulus()
    bx = grid_events(stim, 40, 4, 3550)
    bx = bx_advance(bx_advance(bx_advance(bx_advance(bx))))
    grid_events(stim, 40 + 8 * CADENCE + 13, 6, bx, lags=lambda k: [1, 0, 2, 3])
    ref = run_reference(stim, 900)
    assert ref.losses[0] == 40 + 7 * CADENCE, ref.losses
    assert ref.confirms[1] == 40 + 9 * CADENCE + 13, ref.confirms
    await run_front(dut, stim, 900)


@cocotb.test()
async def three_misses_keep_lock(dut):
    stim = Stimulus()
    bx = grid_events(stim, 40, 3, 10)
    for _ in range(3):
        bx = bx_advance(bx)
    grid_events(stim, 40 + 6 * CADENCE, 3, bx)
    ref = run_reference(stim, 500)
    assert not ref.losses and [e.phase0 for e in ref.events][:8] == list(range(88, 425, CADENCE))
    await run_front(dut, stim, 500)


@cocotb.test()
async def wrong_bx_at_confirmation(dut):
    stim = Stimulus()
    for link in range(NUM_LINKS):
        stim.header(link, 20, 600, 0, last=True)
        stim.header(link, 20 + CADENCE, 607, 0, last=True)
        stim.header(link, 20 + 2 * CADENCE, 613, 0, last=True)
    grid_events(stim, 20 + 3 * CADENCE, 3, 619)
    ref = run_reference(stim, 400)
    assert ref.confirms == [20 + 2 * CADENCE], ref.confirms
    assert ref.events[0].bx == 613
    await run_front(dut, stim, 400)


@cocotb.test()
async def track_link_silent(dut):
    stim = Stimulus()
    grid_events(stim, 25, 24, 400, lags=lambda k: [0, 1, 2, 3], links=[1, 2, 3])
    bx = 400
    for k in range(24):
        if not (3 <= k < 6 or 9 <= k < 14):
            stim.event(0, 25 + k * CADENCE, bx, 2)
        bx = bx_advance(bx)
    ref = run_reference(stim, 1250)
    # Three misses keep the lock, four lose it and the links lagging by one take over. The
    # returning track link then leads that grid, so the early rule hands the lock back.
    assert ref.losses[0] == 25 + 12 * CADENCE, ref.losses
    assert len(ref.losses) == 2 and len(ref.confirms) == 3
    assert ref.confirms[1] % CADENCE == 26 % CADENCE and ref.confirms[2] % CADENCE == 25 % CADENCE
    await run_front(dut, stim, 1250)


@cocotb.test()
async def strobes_after_loss(dut):
    stim = Stimulus()
    grid_events(stim, 30, 3, 0, objects=2)
    ref = run_reference(stim, 600)
    assert ref.losses == [30 + 6 * CADENCE] and len(ref.events) == 5
    await run_front(dut, stim, 600)


@cocotb.test()
async def commit_token(dut):
    rng = random.Random(5)
    stim = Stimulus()
    grid_events(stim, 30, 10, 77)
    for cycle in range(1, 600):
        stim.commit[cycle] = rng.random() < 0.3
    for k in range(9):
        stim.commit[30 + (k + 1) * CADENCE + 1] = k % 2
    await run_front(dut, stim, 600)


@cocotb.test()
@cocotb.parametrize(seed=[1, 2, 3, 4])
async def random_grid(dut, seed):
    rng = random.Random(seed)
    stim = Stimulus()
    phase0 = 20 + rng.randrange(40)
    bx = rng.randrange(BX_PER_ORBIT)
    cycles = 2000
    while phase0 < cycles - 60:
        lags = random_lags(rng)(0)
        if rng.random() < 0.1:
            lags[rng.randrange(NUM_LINKS)] = -rng.randint(1, 5)
        for link in range(NUM_LINKS):
            cycle = phase0 + lags[link]
            if rng.random() < 0.9 and cycle >= FIRST_READY and stim.free(link, cycle):
                wrong = rng.random() < 0.05
                stim.header(link, cycle, bx + 1 if wrong else bx, 0, last=True)
        if rng.random() < 0.05:
            link = rng.randrange(NUM_LINKS)
            extra = phase0 + rng.randrange(10, 45)
            if stim.free(link, extra):
                stim.header(link, extra, rng.randrange(BX_PER_ORBIT), 0, last=True)
        bx = bx_advance(bx)
        phase0 += CADENCE + (rng.randint(-9, 9) if rng.random() < 0.05 else 0)
    ref = run_reference(stim, cycles)
    dut._log.info("%d events, %d losses, %d locks", len(ref.events), len(ref.losses), len(ref.confirms))
    assert ref.events, "random stimulus never locked"
    await run_front(dut, stim, cycles)


def build_front(test_module, testcase=None):
    here = Path(__file__).parent
    run_cocotb(
        name="front/unit_front",
        toplevel="tb_gpf_front",
        test_module=test_module,
        filelist=None,
        sources=["rtl/gpf_pkg.sv", "rtl/gpf_cadence.sv", "rtl/gpf_link_rx.sv", here / "tb_gpf_front.sv"],
        testcase=testcase,
    )


def test_cadence():
    build_front("test_cadence")
