import random
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from common.region_rules import (DEFAULT_GEOMETRY, Geometry, drive, geometry_inputs, global_position, locate, read,
                                 reset, signed)
from common.runner import run_cocotb, start_clock, watchdog

# SPECIFICATION FIGURES
PERIOD = 48
PORT_TO_EVENT = 2  # evt_start follows the phase-0 port beat
WINDOW_LAST = 8
CLOSE = 48
MIN_ACTIVE = 40
FLAG_CYCLE = 50
OBJ_DELAY = 5  # port cycle to obj_o
COUNT_DELAY = 6  # port cycle to the registered discard count
NUM_LANES = 4
BX_PER_ORBIT = 3564
POSITION_MASK = ((1 << 23) - 1) << 16
WORD_MASK = (1 << 64) - 1

# PACKED LAYOUTS
OBJ_W = 86  # valid, parity, eta, phi, word
CNT_W = 4  # flagged, discarded


# REFERENCE MODEL
def locate_word(word, geo):
    return locate(signed(word >> 16, 12), signed(word >> 28, 11), geo)


def object_word(eta, phi, pt=0, rest=0):
    return (pt & 0xFFFF) | ((eta & 0xFFF) << 16) | ((phi & 0x7FF) << 28) | ((rest << 39) & WORD_MASK)


@dataclass
class Expected:
    objects: dict = field(default_factory=dict)  # (cycle, lane) -> (parity, eta, phi, word)
    discarded: dict = field(default_factory=dict)  # cycle -> count
    flags: dict = field(default_factory=dict)  # cycle -> flag
    events: list = field(default_factory=list)  # (start, enabled, flag)


class Scenario:
    """Inputs of every cycle. Index c is the cycle in which the row is on the ports."""

    def __init__(self, length):
        self.length = length
        self.rst_n = [1] * length
        self.start = [0] * length
        self.ctx_bx = [0] * length
        self.ctx_parity = [0] * length
        self.ctx_commit = [0] * length
        self.geometry = [DEFAULT_GEOMETRY] * length
        self.rx_enable = [0] * length
        self.commit_now = [0] * length
        self.active = [0] * length
        self.bx = [0] * length
        self.valid = [[0] * NUM_LANES for _ in range(length)]
        self.data = [[random.getrandbits(64) for _ in range(NUM_LANES)] for _ in range(length)]
        self.number = 0

    # Stimulus helpers
    def add_event(self, start, bx, commit=False, enable=None, geometry=None):
        """Start an event at cycle start, return its phase-0 port cycle."""
        self.start[start] = 1
        self.ctx_bx[start] = bx
        self.ctx_parity[start] = self.number % 2
        self.ctx_commit[start] = int(commit)
        self.number += 1
        if enable is not None:
            self.set_from(start, rx_enable=enable)
        if geometry is not None:
            self.set_from(start, geometry=geometry)
        return start - PORT_TO_EVENT

    def set_from(self, cycle, rx_enable=None, geometry=None):
        for c in range(cycle, self.length):
            if rx_enable is not None:
                self.rx_enable[c] = int(rx_enable)
            if geometry is not None:
                self.geometry[c] = geometry

    def send(self, port, first, last, bx):
        """Active high with bx in port cycles port + first to port + last - 1."""
        for t in range(port + first, port + last):
            if 0 <= t < self.length:
                self.active[t] = 1
                self.bx[t] = bx

    def beat(self, t, lane, word):
        self.valid[t][lane] = 1
        self.data[t][lane] = word

    def reset_at(self, cycle, cycles=3):
        for c in range(cycle, cycle + cycles):
            self.rst_n[c] = 0

    # Model
    def expect(self):
        exp = Expected()
        n = self.length

        def lost(first, out):
            return any(not self.rst_n[r] for r in range(max(first, 0), min(out, n)))

        def seen_active(t):
            # Rows in or before a reset never reach the window stage
            if t < 0 or any(not self.rst_n[r] for r in range(t, min(t + PORT_TO_EVENT + 1, n))):
                return 0
            return self.active[t]

        geometry = DEFAULT_GEOMETRY
        held = 0
        event = None
        discards = {}
        for w in range(n):
            if not self.rst_n[w]:
                geometry = DEFAULT_GEOMETRY
                held = 0
                event = None
                continue
            if self.start[w]:
                if event is not None and event["closed_at"] is None:
                    self.finish(exp, event, w)
                commit = self.ctx_commit[w]
                event = {
                    "start": w,
                    "enabled": self.rx_enable[w] if commit else held,
                    "bx": self.ctx_bx[w],
                    "parity": self.ctx_parity[w],
                    "rise_seen": False,
                    "open": False,
                    "rise": None,
                    "flag": False,
                    "closed_at": None,
                }
            if (self.start[w] and self.ctx_commit[w]) or self.commit_now[w]:
                held = self.rx_enable[w]
                load = self.geometry[w]
            else:
                load = None
            if load is not None:
                geometry = load
            if event is None:
                continue

            e = w - event["start"]
            if e == CLOSE and event["closed_at"] is None:
                self.finish(exp, event, w)
            t = w - PORT_TO_EVENT
            if t < 0:
                continue
            active = seen_active(t)
            rise = active and not seen_active(t - 1)
            if event["enabled"] and e < CLOSE:
                if event["open"] and not active:
                    event["open"] = False
                    if e - event["rise"] < MIN_ACTIVE:
                        event["flag"] = True
                if rise and not event["rise_seen"] and e <= WINDOW_LAST:
                    event["rise_seen"] = True
                    if self.bx[t] == event["bx"]:
                        event["open"] = True
                        event["rise"] = e
                    else:
                        event["flag"] = True
            is_open = event["open"] and e < CLOSE
            if not event["enabled"]:
                continue
            for lane in range(NUM_LANES):
                if not self.valid[t][lane]:
                    continue
                if not is_open:
                    out = t + COUNT_DELAY
                    if not lost(t, out):
                        discards[out] = discards.get(out, 0) + 1
                    continue
                word = self.data[t][lane]
                inside, core, local_eta, local_phi = locate_word(word, geometry)
                if inside and not core:
                    out = t + OBJ_DELAY
                    if not lost(t, out):
                        exp.objects[(out, lane)] = (
                            event["parity"],
                            local_eta,
                            local_phi,
                            word & ~POSITION_MASK,
                        )
                else:
                    out = t + COUNT_DELAY
                    if not lost(t, out):
                        discards[out] = discards.get(out, 0) + 1
        if event is not None and event["closed_at"] is None:
            self.finish(exp, event, n)
        exp.discarded = discards
        for start, _, flag in exp.events:
            report = start + FLAG_CYCLE
            if report < n and not lost(start, report):
                exp.flags[report] = flag
        return exp

    def finish(self, exp, event, cycle):
        event["closed_at"] = cycle
        flag = bool(event["enabled"]) and (event["flag"] or not event["rise_seen"])
        exp.events.append((event["start"], event["enabled"], flag))


# TESTBENCH
IDLE = {
    "halo_active_i": 0,
    "halo_bx_i": 0,
    "halo_valid_i": 0,
    "halo_data_i": 0,
    "evt_start_i": 0,
    "evt_ctx_i": 0,
    "rx_enable_i": 0,
    "commit_now_i": 0,
    **geometry_inputs(DEFAULT_GEOMETRY),
}


def apply_row(dut, s, c):
    dut.rst_ni.value = s.rst_n[c]
    dut.evt_start_i.value = s.start[c]
    ctx = (s.ctx_bx[c] << 4) | (s.ctx_parity[c] << 3) | ((c % 3) << 1) | s.ctx_commit[c]
    dut.evt_ctx_i.value = ctx if s.start[c] else random.getrandbits(16)
    drive(dut, geometry_inputs(s.geometry[c]))
    dut.rx_enable_i.value = s.rx_enable[c]
    dut.commit_now_i.value = s.commit_now[c]
    dut.halo_active_i.value = s.active[c]
    dut.halo_bx_i.value = s.bx[c] if s.active[c] else random.getrandbits(12)
    dut.halo_valid_i.value = sum(v << lane for lane, v in enumerate(s.valid[c]))
    dut.halo_data_i.value = sum(d << (64 * lane) for lane, d in enumerate(s.data[c]))


class Checker:
    def __init__(self, exp):
        self.exp = exp
        self.objects = 0
        self.flags = 0
        self.discards = 0

    def check(self, dut, c):
        objects = read(dut, "obj_o")
        for lane in range(NUM_LANES):
            obj = (objects >> (OBJ_W * lane)) & ((1 << OBJ_W) - 1)
            valid = obj >> 85
            expected = self.exp.objects.get((c, lane))
            where = f"cycle {c}, lane {lane}"
            assert valid == int(expected is not None), f"{where}: valid {valid}, expected {expected}"
            if expected is not None:
                got = (
                    (obj >> 84) & 1,
                    signed(obj >> 74, 10),
                    signed(obj >> 64, 10),
                    obj & WORD_MASK,
                )
                assert got == expected, f"{where}: object {got} != {expected}"
                self.objects += 1
        cnt = read(dut, "cnt_o")
        discarded = cnt & 0x7
        flagged = cnt >> 3
        want = self.exp.discarded.get(c, 0)
        assert discarded == want, f"cycle {c}: discarded {discarded} != {want}"
        self.discards += discarded
        flag_valid = read(dut, "flag_valid_o")
        flag = read(dut, "flag_o")
        if c in self.exp.flags:
            want_flag = int(self.exp.flags[c])
            assert flag_valid == 1, f"cycle {c}: no flag report"
            assert flag == want_flag, f"cycle {c}: flag {flag} != {want_flag}"
            assert flagged == want_flag, f"cycle {c}: flagged count {flagged} != {want_flag}"
            self.flags += 1
        else:
            assert (flag_valid, flag, flagged) == (0, 0, 0), f"cycle {c}: unexpected flag report"


async def run_scenario(dut, s, min_objects=0, min_flags=0):
    exp = s.expect()
    await reset(dut, IDLE)
    guard = cocotb.start_soon(watchdog(dut.clk_i, s.length + 50, "halo receive scenario"))
    checker = Checker(exp)
    for c in range(s.length):
        await FallingEdge(dut.clk_i)
        checker.check(dut, c)
        apply_row(dut, s, c)
    guard.cancel()
    assert checker.objects == len(exp.objects), "objects left unchecked"
    assert checker.flags == len(exp.flags), "flag reports left unchecked"
    assert checker.objects >= min_objects, f"only {checker.objects} objects in the scenario"
    assert checker.flags >= min_flags, f"only {checker.flags} flag reports in the scenario"
    expected_total = sum(exp.discarded.values())
    assert checker.discards == expected_total, f"{checker.discards} discards != {expected_total}"
    return exp


# OBJECT HELPERS
def halo_word(geo, side=1, rest=0):
    """An object in the phi halo of a side (-1 minus, +1 plus) of geometry geo."""
    local_phi = geo.core_phi_half + geo.halo_phi // 2 if side > 0 else -geo.core_phi_half - 1
    local_eta = random.randrange(-geo.core_eta_half, geo.core_eta_half)
    eta, phi = global_position(local_eta, local_phi, geo)
    return object_word(eta, phi, pt=random.getrandbits(16), rest=rest or random.getrandbits(25))


def fill(s, port, phases, geo, lanes=range(NUM_LANES)):
    for phase in phases:
        for lane in lanes:
            s.beat(port + phase, lane, halo_word(geo, side=random.choice((-1, 1))))


def bx_after(bx, events):
    return (bx + 6 * events) % BX_PER_ORBIT


# TESTS
@cocotb.test()
async def window_rules(dut):
    """Rises at phases 0, 8, 9 and -1, bx mismatch, short and exact active, second rise."""
    random.seed(11)
    geo = DEFAULT_GEOMETRY
    s = Scenario(24 * PERIOD)
    bx0 = 100
    cases = [
        # (first, last, bx offset, beat phases)
        (0, 40, 0, [0, 5, 39, 40, 41]),  # rise at 0, exactly 40, not flagged
        (8, 48, 0, [7, 8, 30, 47]),  # rise at 8, falls at 48
        (9, 45, 0, [9, 10, 20]),  # rise at 9, flagged
        (-1, 38, 0, [0, 1, 10]),  # rise at -1, flagged
        (2, 42, 1, [2, 3, 4]),  # bx mismatch
        (0, 39, 0, [0, 38, 39, 40]),  # 39 cycles, flagged
        (3, 20, 0, [3, 19, 20]),  # sender reset in mid-event
        None,  # nothing sent, flagged
        (4, 44, 0, [4, 43, 44]),  # plain
    ]
    first_start = 10
    starts = [first_start + PERIOD * (2 * k + 1) for k in range(len(cases))]
    for k, case in enumerate(cases):
        # every case follows an empty event, so a rise at -1 stays apart
        s.add_event(starts[k] - PERIOD, bx_after(bx0, 2 * k), commit=(k == 0), enable=1)
        port = s.add_event(starts[k], bx_after(bx0, 2 * k + 1))
        if case is None:
            continue
        first, last, offset, phases = case
        s.send(port, first, last, bx_after(bx0, 2 * k + 1) + offset)
        fill(s, port, phases, geo)
    # second rise: short first active opens, the later rise opens nothing
    port = s.add_event(starts[-1] + PERIOD, bx_after(bx0, 2 * len(cases)))
    s.send(port, 1, 4, bx_after(bx0, 2 * len(cases)))
    s.send(port, 6, 46, bx_after(bx0, 2 * len(cases)))
    fill(s, port, [1, 3, 4, 6, 7, 30], geo)
    # second rise after a mismatch
    port = s.add_event(starts[-1] + 2 * PERIOD, bx_after(bx0, 2 * len(cases) + 1))
    s.send(port, 0, 2, 7)
    s.send(port, 4, 44, bx_after(bx0, 2 * len(cases) + 1))
    fill(s, port, [0, 4, 5], geo)
    exp = await run_scenario(dut, s, min_objects=40, min_flags=len(cases) + 10)
    flagged = [e[0] for e in exp.events if e[2]]
    assert len(flagged) >= 8, f"expected most cases flagged, got {len(flagged)}"


@cocotb.test()
async def disabled_side(dut):
    """A disabled side takes, flags and counts nothing, then the token enables it."""
    random.seed(12)
    geo = DEFAULT_GEOMETRY
    s = Scenario(8 * PERIOD)
    bx = 3560
    for k in range(6):
        start = 20 + PERIOD * k
        enable = {0: 0, 3: 1, 5: 0}.get(k)
        port = s.add_event(start, bx_after(bx, k), commit=enable is not None, enable=enable)
        if k != 2:
            s.send(port, 4, 44, bx_after(bx, k))
        fill(s, port, [4, 10, 44, 45], geo)
    # beats before the first event
    fill(s, 0, [1, 2, 3], geo)
    exp = await run_scenario(dut, s, min_objects=8, min_flags=6)
    enabled = [e[1] for e in exp.events]
    assert enabled == [0, 0, 0, 1, 1, 0], f"enables {enabled}"


@cocotb.test()
async def region_classes(dut):
    """Objects outside the region, in the core, in the halo and on every edge."""
    random.seed(13)
    geo = Geometry(center_eta=-300, center_phi=700, core_eta_half=100, core_phi_half=60,
                   halo_eta=40, halo_phi=30)
    s = Scenario(6 * PERIOD)
    bx = 7
    he = geo.core_eta_half + geo.halo_eta
    hp = geo.core_phi_half + geo.halo_phi
    local_etas = [-he - 1, -he, -geo.core_eta_half - 1, -geo.core_eta_half, 0,
                  geo.core_eta_half - 1, geo.core_eta_half, he - 1, he]
    local_phis = [-hp - 1, -hp, -geo.core_phi_half - 1, -geo.core_phi_half, 0,
                  geo.core_phi_half - 1, geo.core_phi_half, hp - 1, hp, 719, -720]
    words = []
    for le in local_etas:
        for lp in local_phis:
            words.append(object_word(*global_position(le, lp, geo), pt=random.getrandbits(16),
                                     rest=random.getrandbits(25)))
    words += [object_word(random.randrange(-2048, 2048), random.randrange(-1024, 1024),
                          rest=random.getrandbits(25)) for _ in range(40)]
    for k in range(4):
        port = s.add_event(10 + PERIOD * k, bx_after(bx, k), commit=(k == 0), enable=1,
                           geometry=geo if k == 0 else None)
        s.send(port, 2, 42, bx_after(bx, k))
        for phase in range(2, 42):
            for lane in range(NUM_LANES):
                if words:
                    s.beat(port + phase, lane, words.pop())
    assert not words
    exp = await run_scenario(dut, s, min_objects=20)
    assert sum(exp.discarded.values()) >= 60


@cocotb.test()
async def geometry_token(dut):
    """Token geometry between events, objects at phase 47 of one and phase 0 of the next."""
    random.seed(14)
    old = Geometry(center_phi=0, core_phi_half=80, halo_phi=72)
    new = Geometry(center_phi=40, core_phi_half=60, halo_phi=40, center_eta=10)
    s = Scenario(9 * PERIOD)
    bx = 500
    starts = [10 + PERIOD * k for k in range(7)]
    ports = []
    plan = {0: old, 2: new, 4: old, 5: new}
    for k, start in enumerate(starts):
        geometry = plan.get(k)
        ports.append(s.add_event(start, bx_after(bx, k), commit=geometry is not None, enable=1,
                                 geometry=geometry))
    # Event 1 is open up to phase 47 and event 2 brings the token. An event open
    # at phase 47 leaves no rise at phase 0 of the next, so event 5 takes the
    # token after event 4 ended at phase 39 and rises at phase 0.
    s.send(ports[1], 8, 48, bx_after(bx, 1))
    s.send(ports[3], 0, 40, bx_after(bx, 3))
    s.send(ports[4], 0, 40, bx_after(bx, 4))
    s.send(ports[5], 0, 40, bx_after(bx, 5))
    s.send(ports[6], 8, 48, bx_after(bx, 6))
    # words whose class differs between the two geometries
    probes = [object_word(0, phi) for phi in (-153, -152, -100, -81, -80, -61, -60, 99, 100,
                                              139, 140, 151, 152, 153)]
    for k in range(1, 7):
        for phase in (0, 1, 46, 47):
            for lane in range(NUM_LANES):
                s.beat(ports[k] + phase, lane, random.choice(probes))
    await run_scenario(dut, s, min_objects=12, min_flags=7)


@cocotb.test()
async def commit_now(dut):
    """commit_now while the timer hunts loads geometry and enable for the next event."""
    random.seed(15)
    geo = Geometry(center_phi=-700, core_phi_half=90, halo_phi=50)
    s = Scenario(10 * PERIOD)
    bx = 1000
    port = s.add_event(10, bx, commit=True, enable=1)
    s.send(port, 8, 70, bx)
    fill(s, port, [8, 20, 47], DEFAULT_GEOMETRY)
    # Lock lost, so the event closes at event cycle 48 with the active bit still
    # high. Later beats are refused and counted.
    fill(s, port + PERIOD, [0, 5, 30, 60], DEFAULT_GEOMETRY)
    s.send(port + PERIOD, 0, 40, bx_after(bx, 1))
    s.set_from(150, geometry=geo, rx_enable=0)
    s.commit_now[150] = 1
    s.set_from(160, rx_enable=1)
    start = 10 + 4 * PERIOD
    port = s.add_event(start, bx_after(bx, 4))  # disabled by commit_now
    s.send(port, 0, 40, bx_after(bx, 4))
    fill(s, port, [0, 10], geo)
    s.commit_now[start + 60] = 1  # enable again, geometry unchanged
    port = s.add_event(start + 2 * PERIOD, bx_after(bx, 6))
    s.send(port, 3, 43, bx_after(bx, 6))
    fill(s, port, [3, 10, 42], geo)
    port = s.add_event(start + 3 * PERIOD, bx_after(bx, 7), commit=True)
    s.send(port, 1, 41, bx_after(bx, 7))
    fill(s, port, [1, 2], geo)
    s.commit_now[start + 3 * PERIOD] = 1  # at the same time as the token
    exp = await run_scenario(dut, s, min_objects=10, min_flags=4)
    assert [e[1] for e in exp.events] == [1, 0, 1, 1], exp.events


@cocotb.test()
async def reset_mid_event(dut):
    """Resets of the receiver in an open event and before a flag report."""
    random.seed(16)
    geo = Geometry(center_eta=50, center_phi=300)
    s = Scenario(11 * PERIOD)
    bx = 42
    for k in range(9):
        commit = k in (0, 4, 7)
        port = s.add_event(10 + PERIOD * k, bx_after(bx, k), commit=commit,
                           enable=1 if commit else None, geometry=geo if k == 0 else None)
        s.send(port, 1, 41, bx_after(bx, k))
        fill(s, port, [1, 2, 20, 21, 22, 23, 40], geo)
    # event 1 is cut in its open cycles, event 6 in event cycle 1 before the report of event 5
    s.reset_at(10 + PERIOD + 20, cycles=4)
    s.reset_at(10 + 6 * PERIOD + 1, cycles=2)
    exp = await run_scenario(dut, s, min_objects=40, min_flags=6)
    assert [e[1] for e in exp.events] == [1, 0, 0, 1, 1, 1, 1], exp.events
    assert 10 + 5 * PERIOD + FLAG_CYCLE not in exp.flags


@cocotb.test()
async def random_traffic(dut):
    """Random events, senders, objects, tokens and losses of lock."""
    random.seed(17)
    s = Scenario(60 * PERIOD)
    bx = random.randrange(BX_PER_ORBIT)
    start = 12
    k = 0
    geos = [DEFAULT_GEOMETRY, Geometry(center_phi=360, core_phi_half=40, halo_phi=100),
            Geometry(center_eta=-200, center_phi=-715, core_eta_half=300, halo_eta=250,
                     core_phi_half=200, halo_phi=400)]
    geo = DEFAULT_GEOMETRY
    while start + PERIOD < s.length:
        commit = random.random() < 0.3
        if commit:
            geo = random.choice(geos)
        enable = random.random() < 0.8 if commit else None
        port = s.add_event(start, bx_after(bx, k), commit=commit, enable=enable,
                           geometry=geo if commit else None)
        if random.random() < 0.9:
            first = random.choice([-2, -1, 0, 0, 1, 4, 8, 8, 9])
            length = random.choice([10, 39, 40, 40, 40, 41])
            wrong = random.random() < 0.1
            s.send(port, first, first + length, bx_after(bx, k) + int(wrong))
        for phase in range(-3, 50):
            for lane in range(NUM_LANES):
                if random.random() < 0.3 and 0 <= port + phase < s.length:
                    s.beat(port + phase, lane, halo_word(geo, random.choice((-1, 1)))
                           if random.random() < 0.7 else random.getrandbits(64))
        if random.random() < 0.03:
            s.commit_now[start + random.randrange(PERIOD)] = 1
        k += 1
        start += PERIOD if random.random() < 0.9 else 3 * PERIOD + random.randrange(48)
    await run_scenario(dut, s, min_objects=200, min_flags=40)


@cocotb.test()
async def reset_sync_chain(dut):
    """The synchronized reset follows rst_ni after two edges, on both edges."""
    dut.rst_ni.value = 0
    start_clock(dut.clk_i)
    await ClockCycles(dut.clk_i, 3)
    pattern = [0, 0, 1, 1, 1, 0, 1, 1, 0, 0, 0, 1, 1, 1, 1]
    seen = []
    for level in pattern:
        await FallingEdge(dut.clk_i)
        seen.append(int(dut.rst_no.value))
        dut.rst_ni.value = level
    for _ in range(3):
        await FallingEdge(dut.clk_i)
        seen.append(int(dut.rst_no.value))
    # value set at falling edge i is taken at rising edge i+1 and reaches rst_no one edge later
    expected = [0, 0] + pattern + [pattern[-1]]
    assert seen == expected[: len(seen)], f"rst_no {seen} != {expected}"


HALO_TESTS = [
    "window_rules",
    "disabled_side",
    "region_classes",
    "geometry_token",
    "commit_now",
    "reset_mid_event",
    "random_traffic",
]


def test_halo_rx():
    unit = Path(__file__).parent
    run_cocotb(
        name="halo_rx",
        toplevel="tb_halo_rx",
        test_module="test_halo_rx",
        filelist=None,
        sources=[
            "rtl/gpf_pkg.sv",
            "rtl/gpf_regionizer_locate.sv",
            "rtl/gpf_halo_rx.sv",
            unit / "tb_halo_rx.sv",
        ],
        testcase=HALO_TESTS,
    )


def test_reset_sync():
    run_cocotb(
        name="reset_sync",
        toplevel="gpf_reset_sync",
        test_module="test_halo_rx",
        filelist=None,
        sources=["rtl/gpf_reset_sync.sv"],
        testcase="reset_sync_chain",
    )
