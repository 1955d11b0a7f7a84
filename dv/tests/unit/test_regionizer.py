import random
from collections import Counter, defaultdict
from dataclasses import dataclass, field, replace
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge

from common.region_rules import (DEFAULT_GEOMETRY, LOCAL_MAX, LOCAL_MIN, PHI_TURN, Geometry, drive, geometry_inputs,
                                 global_position, locate, read, reset, signed, wrap)
from common.runner import run_cocotb, watchdog

# SPECIFICATION FIGURES
PERIOD = 48
SETTLE = 12
LAST_ARRIVAL = 60  # beat of event cycle 59 reaches the regionizer one cycle later
FLAGS_FINAL = 61
SWAP = 64
STREAM = 66
READ_FIRST = 65
READ_LAST = 97
NUM_LINKS = 4
TRK, HAD, EM, MU = range(NUM_LINKS)
CAPACITY = [32, 24, 16, 4]
NUM_SLOTS = 32
BX_PER_ORBIT = 3564
NUM_SIDES = 2
MINUS, PLUS = range(NUM_SIDES)
LOCATE_DELAY = 2  # link object at the locate input to its store write
SEND_DELAY = 1  # locate input to the output group register
ACTIVE_FIRST, ACTIVE_LAST = 2, 41  # port cycles P + 4 to P + 43
LAST_SENT_PHASE = 39
PORT_TO_EVENT = 2  # receive port beat to the receiver's window stage
RX_OBJ_DELAY = 5  # receive port beat to the store write
RX_WINDOW_LAST = 8
STORED_SHOWN = 64
OPEN_CYCLES = 48  # longest open run of a receive side
COUNT_MAX = 255


@dataclass(frozen=True)
class Halo:
    send: int = 0
    rx_minus: int = 0
    rx_plus: int = 0

    def value(self):
        return self.send | (self.rx_minus << 1) | (self.rx_plus << 2)


NO_HALO = Halo()


# REFERENCE MODEL
def halo_discard(local_phi, geo, halo):
    """Link object in the phi halo of an enabled receive side."""
    return (halo.rx_minus and local_phi < -geo.core_phi_half) or (
        halo.rx_plus and local_phi >= geo.core_phi_half
    )


def send_rule(eta, phi, geo, halo):
    """Every rule of Sending but the phase limit."""
    inside, _, _, local_phi = locate(eta, phi, geo)
    core_phi = -geo.core_phi_half <= local_phi < geo.core_phi_half
    band = local_phi < geo.halo_phi - geo.core_phi_half or local_phi >= geo.core_phi_half - geo.halo_phi
    return bool(halo.send and inside and core_phi and band)


# LINK WORDS
def pack(fields):
    """fields: (value, width) from bit 0 upward."""
    word, offset = 0, 0
    for value, width in fields:
        word |= (value & ((1 << width) - 1)) << offset
        offset += width
    return word


def unpack(word, layout):
    result, offset = {}, 0
    for name, width, is_signed in layout:
        raw = (word >> offset) & ((1 << width) - 1)
        result[name] = signed(raw, width) if is_signed else raw
        offset += width
    return result


@dataclass
class Obj:
    link: int
    cycle: int  # absolute arrival cycle at the regionizer
    pt: int = 0
    eta: int = 0
    phi: int = 0
    z0: int = 0
    d0: int = 0
    quality: int = 0
    charge: int = 0
    junk: int = 0  # ignored word bits
    vertex: bool = False

    def word(self):
        if self.vertex:
            return pack([(self.z0, 12), (self.junk, 52)])
        position = [(self.pt, 16), (self.eta, 12), (self.phi, 11)]
        if self.link == TRK:
            return pack(
                position + [(self.z0, 12), (self.d0, 8), (self.quality, 4), (self.charge, 1)]
            )
        if self.link == MU:
            return pack(position + [(self.charge, 1), (self.quality, 4), (self.junk, 20)])
        return pack(position + [(self.quality, 4), (self.junk, 21)])

    def expected(self, geo, halo=NO_HALO):
        """The stored local object, or None when outside the region or in an enabled side's halo."""
        inside, core, local_eta, local_phi = locate(self.eta, self.phi, geo)
        if not inside or halo_discard(local_phi, geo, halo):
            return None
        return self.local(local_eta, local_phi, core)

    def local(self, local_eta, local_phi, core):
        local = {"pt": self.pt, "eta": local_eta, "phi": local_phi, "core": int(core)}
        if self.link == TRK:
            local.update(z0=self.z0, d0=self.d0, quality=self.quality, charge=self.charge)
        elif self.link == MU:
            local.update(charge=self.charge, quality=self.quality)
        else:
            local.update(quality=self.quality)
        return local


@dataclass
class XObj(Obj):
    """Exchange object as a receive unit delivers it, eta and phi local, in its store cycle."""

    side: int = MINUS

    def word(self):
        return Obj.word(replace(self, eta=0, phi=0))

    def entry(self):
        return self.local(self.eta, self.phi, False)


# OUTPUT LAYOUTS, from bit 0 upward
POSITION = [("pt", 16, False), ("eta", 10, True), ("phi", 10, True), ("core", 1, False)]
TRACK_LAYOUT = POSITION + [("z0", 12, True), ("d0", 8, True), ("quality", 4, False), ("charge", 1, False)]
CLUSTER_LAYOUT = POSITION + [("quality", 4, False)]
MUON_LAYOUT = POSITION + [("charge", 1, False), ("quality", 4, False)]
SLOT_LAYOUT = [("slot", 6, False), ("last", 1, False), ("first", 1, False), ("active", 1, False)]
DESC_LAYOUT = [
    ("objects", 32, False),
    ("suppressed", 7, False),
    ("built", 7, False),
    ("set", 2, False),
    ("capture", 1, False),
    ("commit", 1, False),
    ("vtx_missing", 1, False),
    ("flags", 20, False),
    ("bx", 12, False),
]
CLUSTER_W, MUON_W = 41, 42
FLAGS_W = 5
XOBJ_W = 86  # valid, parity, eta, phi, word
LANE_W = 65
GROUP_W = 1 + 12 + NUM_LINKS * LANE_W


# CAPTURE TRIGGER
MARK_CYCLE = 65  # descriptor formed, mark shown one cycle later
MODE_IMMEDIATE, MODE_NEXT, MODE_CROSSING, MODE_ERROR = range(4)


@dataclass
class Trigger:
    live: int = 0
    mode: int = MODE_IMMEDIATE
    bx: int = 0
    mask: int = 0

    def value(self):
        return (self.live << 34) | (self.mode << 32) | (self.bx << 20) | self.mask


# SCENARIO
@dataclass
class Event:
    number: int
    start: int
    bx: int
    commit: bool = False
    headers: list = field(default_factory=lambda: [0] * NUM_LINKS)  # phase, or None when missing
    flags: list = field(default_factory=lambda: [0] * NUM_LINKS)
    objects: list = field(default_factory=list)
    xobjs: list = field(default_factory=list)
    runs: list = field(default_factory=list)  # (side, rise, fall, bx) in receiver event cycles
    beats: list = field(default_factory=list)  # (side, link, event cycle, Obj) on the receive ports

    @property
    def parity(self):
        return self.number % 2

    @property
    def set(self):
        return self.number % 3


class Scenario:
    def __init__(self, first_start=16):
        self.events = []
        self.shadow = [(0, DEFAULT_GEOMETRY)]  # (cycle, geometry) in cycle order
        self.halo_shadow = [(0, NO_HALO)]
        self.commit_now = []
        self.next_start = first_start
        self.receivers = False  # exchange objects from the receive units, not from xobj_i
        self.capture = [(0, Trigger())]  # (cycle, capture_i) in cycle order

    def add_event(self, commit=False, headers=None, flags=None, gap=0, bx=None):
        number = len(self.events)
        start = self.next_start + gap
        if bx is None:
            bx = (number * 6 + 100) % BX_PER_ORBIT
        event = Event(number, start, bx, commit)
        if headers is not None:
            event.headers = list(headers)
        if flags is not None:
            event.flags = list(flags)
        self.events.append(event)
        self.next_start = start + PERIOD
        return event

    def set_shadow(self, cycle, geo):
        self.shadow.append((cycle, geo))
        self.shadow.sort(key=lambda item: item[0])

    def shadow_at(self, cycle, shadow=None):
        shadow = self.shadow if shadow is None else shadow
        current = shadow[0][1]
        for when, value in shadow:
            if when <= cycle:
                current = value
        return current

    def set_capture(self, cycle, trigger):
        self.capture.append((cycle, trigger))
        self.capture.sort(key=lambda item: item[0])

    def marked(self, event):
        """Capture mark of the spec: armed at the event start, live and triggered at the descriptor."""
        armed = self.shadow_at(event.start, self.capture).live
        trigger = self.shadow_at(event.start + MARK_CYCLE, self.capture)
        if not (armed and trigger.live):
            return False
        if trigger.mode == MODE_NEXT:
            return True
        if trigger.mode == MODE_CROSSING:
            return trigger.bx == event.bx
        if trigger.mode == MODE_ERROR:
            flags = sum(f << (FLAGS_W * link) for link, f in enumerate(event.flags))
            return flags & trigger.mask != 0
        return False

    def set_halo(self, cycle, halo):
        self.halo_shadow.append((cycle, halo))
        self.halo_shadow.sort(key=lambda item: item[0])

    def arrival_limit(self, event, link):
        """Last arrival cycle for the event's objects on a link."""
        limit = event.start + LAST_ARRIVAL
        later = [e for e in self.events if e.number == event.number + 1]
        if later and later[0].headers[link] is not None:
            limit = min(limit, later[0].start + later[0].headers[link])
        return limit

    def first_arrival(self, event, link):
        return event.start + event.headers[link] + 2

    # Reference
    def geometry_of(self, event, shadow=None):
        """Shadow at the latest commit at or before the event's phase 0."""
        shadow = self.shadow if shadow is None else shadow
        points = [(0, shadow[0][1])]
        points += [(e.start, self.shadow_at(e.start, shadow)) for e in self.events if e.commit]
        points += [(c, self.shadow_at(c, shadow)) for c in self.commit_now]
        points = [p for p in points if p[0] <= event.start]
        return max(points, key=lambda p: p[0])[1]

    def halo_of(self, event):
        return self.geometry_of(event, self.halo_shadow)

    def expected_store(self, event):
        geo, halo = self.geometry_of(event), self.halo_of(event)
        stores = [[] for _ in range(NUM_LINKS)]
        vertex = None
        for obj in sorted(event.objects, key=lambda o: o.cycle):
            if obj.vertex:
                vertex = obj.z0
                continue
            local = obj.expected(geo, halo)
            if local is not None:
                stores[obj.link].append(local)
        return stores, vertex

    def class_counts(self, event):
        """Objects of each class for the histograms: link objects stored in the region, and
        every exchange object that reaches the store, whether it is stored, finds no slot or
        is pushed out later by a link object."""
        stores = self.expected_store(event)[0]
        counts = []
        for link in range(NUM_LINKS):
            exchange = sum(1 for x in event.xobjs if x.link == link)
            counts.append(min(COUNT_MAX, len(stores[link]) + exchange))
        return counts

    def port_cycle(self, event, event_cycle):
        return event.start - PORT_TO_EVENT + event_cycle

    def receive_model(self):
        """Exchange objects that the receive units pass to the store, by the rules of Receiving."""
        active = [dict() for _ in range(NUM_SIDES)]  # port cycle -> bx
        for event in self.events:
            for side, rise, fall, bx in event.runs:
                for cycle in range(rise, fall):
                    port = self.port_cycle(event, cycle)
                    assert port not in active[side], f"two active runs of side {side} in port cycle {port}"
                    active[side][port] = bx
        owner = {}  # (side, port cycle) -> event whose side is open in that cycle
        for index, event in enumerate(self.events):
            halo = self.halo_of(event)
            limit = PERIOD
            if index + 1 < len(self.events):
                limit = min(limit, self.events[index + 1].start - event.start)
            for side, enabled in enumerate((halo.rx_minus, halo.rx_plus)):
                if not enabled:
                    continue
                rises = [
                    cycle
                    for cycle in range(RX_WINDOW_LAST + 1)
                    if self.port_cycle(event, cycle) in active[side]
                    and self.port_cycle(event, cycle) - 1 not in active[side]
                ]
                if not rises or active[side][self.port_cycle(event, rises[0])] != event.bx:
                    continue
                cycle = rises[0]
                while cycle < limit and self.port_cycle(event, cycle) in active[side]:
                    owner[(side, self.port_cycle(event, cycle))] = event
                    cycle += 1
        for event in self.events:
            event.xobjs = []
        for event in self.events:
            for side, link, cycle, obj in event.beats:
                port = self.port_cycle(event, cycle)
                target = owner.get((side, port))
                if target is None:
                    continue
                inside, core, local_eta, local_phi = locate(obj.eta, obj.phi, self.geometry_of(target))
                if inside and not core:
                    fields = {name: getattr(obj, name) for name in ("pt", "z0", "d0", "quality", "charge", "junk")}
                    target.xobjs.append(
                        XObj(link=link, cycle=port + RX_OBJ_DELAY, eta=local_eta, phi=local_phi, side=side, **fields)
                    )

    def store_model(self):
        """Slot contents of every event by the slot rule of Stores, and the
        exchange objects lost or without room per store cycle and side."""
        contents, sources = {}, {}
        losses = defaultdict(lambda: [0] * NUM_SIDES)
        for event in self.events:
            geo, halo = self.geometry_of(event), self.halo_of(event)
            writes = defaultdict(list)  # store cycle -> (order, link, side or None, entry)
            for obj in event.objects:
                local = None if obj.vertex else obj.expected(geo, halo)
                if local is not None:
                    writes[obj.cycle + LOCATE_DELAY].append((0, obj.link, None, local))
            for x in event.xobjs:
                writes[x.cycle].append((1 + x.side, x.link, x.side, x.entry()))
            content = [[None] * cap for cap in CAPACITY]
            source = [[None] * cap for cap in CAPACITY]
            links, exchange = [0] * NUM_LINKS, [0] * NUM_LINKS
            for cycle in sorted(writes):
                for _, link, side, entry in sorted(writes[cycle], key=lambda w: w[0]):
                    cap = CAPACITY[link]
                    if side is None:
                        slot = links[link]
                        if links[link] + exchange[link] == cap:
                            losses[cycle][source[link][slot]] += 1
                            exchange[link] -= 1
                        content[link][slot], source[link][slot] = entry, "link"
                        links[link] += 1
                    elif links[link] + exchange[link] < cap:
                        slot = cap - 1 - exchange[link]
                        content[link][slot], source[link][slot] = entry, side
                        exchange[link] += 1
                    else:
                        losses[cycle][side] += 1
            contents[event.number], sources[event.number] = content, source
        return contents, sources, losses

    def send_model(self):
        """Output group per cycle (bx and lane words while active) and late beats per cycle."""
        group, late = {}, Counter()
        for event in self.events:
            geo, halo = self.geometry_of(event), self.halo_of(event)
            if halo.send:
                for cycle in range(event.start + ACTIVE_FIRST, event.start + ACTIVE_LAST + 1):
                    group[cycle] = (event.bx, {})
            for obj in event.objects:
                if obj.vertex or not send_rule(obj.eta, obj.phi, geo, halo):
                    continue
                phase = obj.cycle - event.start - 1
                if phase <= LAST_SENT_PHASE:
                    group[obj.cycle + SEND_DELAY][1][obj.link] = obj.word()
                else:
                    late[obj.cycle + SEND_DELAY] += 1
        return group, late

    def expected_counts(self):
        accepted, outside = [0] * NUM_LINKS, [0] * NUM_LINKS
        for event in self.events:
            geo, halo = self.geometry_of(event), self.halo_of(event)
            for obj in event.objects:
                if obj.vertex:
                    continue
                if obj.expected(geo, halo) is None:
                    outside[obj.link] += 1
                else:
                    accepted[obj.link] += 1
        return accepted, outside

    def check_legal(self):
        """Stimulus sanity: one beat per link and cycle, objects inside their event."""
        used = {}
        for event in self.events:
            for link, phase in enumerate(event.headers):
                if phase is not None:
                    key = (link, event.start + phase + 1)
                    assert key not in used, f"two beats on link {link} in cycle {key[1]}"
                    used[key] = "header"
            per_link = [0] * NUM_LINKS
            for obj in event.objects:
                assert event.headers[obj.link] is not None, "object on a missing link"
                assert self.first_arrival(event, obj.link) <= obj.cycle
                assert obj.cycle <= self.arrival_limit(event, obj.link)
                key = (obj.link, obj.cycle)
                assert key not in used, f"two beats on link {obj.link} in cycle {obj.cycle}"
                used[key] = "object"
                per_link[obj.link] += 0 if obj.vertex else 1
            assert all(n <= cap for n, cap in zip(per_link, CAPACITY))
            for side, link, cycle, _ in event.beats:
                key = ("beat", side, link, self.port_cycle(event, cycle))
                assert key not in used, f"two receive beats in {key}"
                used[key] = "beat"
            for x in event.xobjs:
                # written after the bank is cleared and before it is selected for reading
                assert event.start + 1 <= x.cycle <= event.start + SWAP - 2
                key = ("x", x.side, x.link, x.cycle)
                assert key not in used, f"two exchange objects in {key}"
                used[key] = "exchange"
        for a, b in zip(self.events, self.events[1:]):
            assert b.start - a.start >= PERIOD
        for event in self.events:
            if event.commit:
                # shadow held from the token until every link has loaded
                for when, _ in self.shadow[1:] + self.halo_shadow[1:]:
                    assert not event.start - 1 <= when <= event.start + SETTLE + 2

    def end_cycle(self):
        return max(e.start for e in self.events) + READ_LAST + 8


# INPUT SCHEDULE
def build_inputs(scenario):
    end = scenario.end_cycle()
    rows = []
    objects = {}
    for event in scenario.events:
        for obj in event.objects:
            objects[(obj.link, obj.cycle)] = (obj, event.parity)
    starts = {e.start: e for e in scenario.events}
    settles = {e.start + SETTLE for e in scenario.events}
    swaps = {e.start + SWAP: e.parity for e in scenario.events}
    accepts = {
        (link, e.start + phase + 1)
        for e in scenario.events
        for link, phase in enumerate(e.headers)
        if phase is not None
    }
    xobjs = defaultdict(int)
    for event in scenario.events:
        for x in event.xobjs:
            value = (1 << 85) | (event.parity << 84) | ((x.eta & 0x3FF) << 74) | ((x.phi & 0x3FF) << 64)
            xobjs[x.cycle] |= (value | x.word()) << (XOBJ_W * (NUM_LINKS * x.side + x.link))
    groups = defaultdict(int)
    for event in scenario.events:
        for side, rise, fall, bx in event.runs:
            for cycle in range(rise, fall):
                port = scenario.port_cycle(event, cycle)
                groups[port] |= ((1 << (GROUP_W - 1)) | (bx << (GROUP_W - 13))) << (GROUP_W * side)
        for side, link, cycle, obj in event.beats:
            lane = (1 << 64) | obj.word()
            groups[scenario.port_cycle(event, cycle)] |= lane << (GROUP_W * side + LANE_W * link)
    ctx = 0
    for cycle in range(end):
        row = {}
        if cycle in starts:
            e = starts[cycle]
            ctx = int(e.commit) | (e.set << 1) | (e.parity << 3) | (e.bx << 4)
        row["evt_start_i"] = int(cycle in starts)
        row["evt_ctx_i"] = ctx
        row["settle_i"] = int(cycle in settles)
        row["swap_i"] = int(cycle in swaps)
        row["swap_parity_i"] = swaps.get(cycle, 0)
        valid = vertex = parity = data = accept = 0
        for link in range(NUM_LINKS):
            if (link, cycle) in objects:
                obj, obj_parity = objects[(link, cycle)]
                valid |= 1 << link
                vertex |= int(obj.vertex) << link
                parity |= obj_parity << link
                data |= obj.word() << (64 * link)
            if (link, cycle) in accepts:
                accept |= 1 << link
        row.update(
            obj_valid_i=valid,
            obj_vertex_i=vertex,
            obj_parity_i=parity,
            obj_data_i=data,
            hdr_accept_i=accept,
        )
        flags = 0
        for e in scenario.events:
            if e.start + FLAGS_FINAL <= cycle <= e.start + READ_LAST:
                for link in range(NUM_LINKS):
                    flags |= e.flags[link] << (FLAGS_W * (2 * link + e.parity))
        row["link_flags_i"] = flags
        row.update(geometry_inputs(scenario.shadow_at(cycle)))
        row["commit_now_i"] = int(cycle in scenario.commit_now)
        row["halo_cfg_i"] = scenario.shadow_at(cycle, scenario.halo_shadow).value()
        row["xobj_i"] = 0 if scenario.receivers else xobjs.get(cycle, 0)
        row["rx_path_i"] = int(scenario.receivers)
        row["halo_i"] = groups.get(cycle, 0)
        row["capture_i"] = scenario.shadow_at(cycle, scenario.capture).value()
        rows.append(row)
    return rows


def decode_array(word, count, width, layout):
    mask = (1 << width) - 1
    return [unpack((word >> (width * i)) & mask, layout) for i in range(count)]


# TESTBENCH
IDLE = {
    "evt_start_i": 0,
    "evt_ctx_i": 0,
    "settle_i": 0,
    "swap_i": 0,
    "swap_parity_i": 0,
    "obj_valid_i": 0,
    "obj_vertex_i": 0,
    "obj_parity_i": 0,
    "obj_data_i": 0,
    "hdr_accept_i": 0,
    "link_flags_i": 0,
    **geometry_inputs(DEFAULT_GEOMETRY),
    "commit_now_i": 0,
    "halo_cfg_i": 0,
    "xobj_i": 0,
    "rx_path_i": 0,
    "halo_i": 0,
    "capture_i": 0,
}


class Checker:
    def __init__(self, scenario):
        self.scenario = scenario
        self.read = {}  # cycle -> (event, stores, vertex)
        self.stream = {}  # cycle -> (event, slot, expected track or None)
        self.desc = {}  # cycle -> expected descriptor
        self.marks = {}  # cycle -> expected mark_o
        self.marked = 0
        self.missing_swaps = set()
        self.vertex_missing_seen = []
        self.accepted = [0] * NUM_LINKS
        self.outside = [0] * NUM_LINKS
        self.checks = 0
        self.halo_checks = 0
        self.sent = self.late = 0
        self.lost = [0] * NUM_SIDES
        self.group, self.late_model = scenario.send_model()
        contents, sources, self.losses = scenario.store_model()
        self.stored = {}  # cycle -> stored count per side
        events = scenario.events
        for index, event in enumerate(events):
            stores = contents[event.number]
            vertex = scenario.expected_store(event)[1]
            for cycle in range(event.start + READ_FIRST, event.start + READ_LAST + 1):
                self.read[cycle] = (event, stores, vertex)
            for slot in range(NUM_SLOTS):
                self.stream[event.start + STREAM + slot] = (event, slot, stores[TRK][slot])
            held = [sum(src.count(side) for src in sources[event.number]) for side in range(NUM_SIDES)]
            self.stored[event.start + STORED_SHOWN] = held
            flags = 0
            for link in range(NUM_LINKS):
                flags |= event.flags[link] << (FLAGS_W * link)
            descriptor = {
                "suppressed": 0,
                "built": 0,
                "set": event.set,
                "commit": int(event.commit),
                "capture": int(scenario.marked(event)),
                "vtx_missing": int(vertex is None),
                "flags": flags,
                "bx": event.bx,
                "objects": scenario.class_counts(event),
            }
            if scenario.marked(event):
                self.marks[event.start + MARK_CYCLE + 1] = (1 << 13) | (event.parity << 12) | event.bx
            until = events[index + 1].start + STREAM if index + 1 < len(events) else scenario.end_cycle()
            for cycle in range(event.start + STREAM, until):
                self.desc[cycle] = descriptor
            if vertex is None:
                self.missing_swaps.add(event.number)

    def check(self, dut, cycle):
        self.check_stream(dut, cycle)
        self.check_read_side(dut, cycle)
        if cycle in self.desc:
            got = unpack(read(dut, "desc_o"), DESC_LAYOUT)
            got["objects"] = [(got["objects"] >> (8 * link)) & 0xFF for link in range(NUM_LINKS)]
            assert got == self.desc[cycle], f"cycle {cycle}: descriptor {got} != {self.desc[cycle]}"
            self.checks += 1
        mark = read(dut, "mark_o")
        if cycle in self.marks:
            assert mark == self.marks[cycle], f"cycle {cycle}: mark {mark:#x} != {self.marks[cycle]:#x}"
            self.marked += 1
        else:
            assert mark >> 13 == 0, f"cycle {cycle}: mark {mark:#x} for no event"
        counters = read(dut, "cnt_o")
        for link in range(NUM_LINKS):
            outside = (counters >> (2 * link)) & 1
            accepted = (counters >> (2 * link + 1)) & 1
            assert not (outside and accepted), f"cycle {cycle}: link {link} counts twice"
            self.accepted[link] += accepted
            self.outside[link] += outside
        if read(dut, "vertex_missing_o"):
            self.vertex_missing_seen.append(cycle)
        self.check_halo(dut, cycle)

    def check_halo(self, dut, cycle):
        group = read(dut, "halo_o")
        bx, lanes = self.group.get(cycle, (0, {}))
        active = int(cycle in self.group)
        assert group >> (NUM_LINKS * LANE_W + 12) == active, f"cycle {cycle}: halo active"
        got_bx = (group >> (NUM_LINKS * LANE_W)) & 0xFFF
        assert got_bx == bx, f"cycle {cycle}: halo bx {got_bx} != {bx}"
        for link in range(NUM_LINKS):
            lane = (group >> (LANE_W * link)) & ((1 << LANE_W) - 1)
            expected = ((1 << 64) | lanes[link]) if link in lanes else 0
            assert lane == expected, f"cycle {cycle}: lane {link} {lane:#x} != {expected:#x}"
        cnt = read(dut, "halo_cnt_o")
        lost = [(cnt >> (4 * side)) & 0xF for side in range(NUM_SIDES)]
        stored = [(cnt >> (8 + 7 * side)) & 0x7F for side in range(NUM_SIDES)]
        late, sent = (cnt >> 22) & 7, (cnt >> 25) & 7
        assert sent == len(lanes), f"cycle {cycle}: sent {sent} != {len(lanes)}"
        assert late == self.late_model[cycle], f"cycle {cycle}: late {late} != {self.late_model[cycle]}"
        expected_lost = self.losses.get(cycle - 1, [0] * NUM_SIDES)
        assert lost == expected_lost, f"cycle {cycle}: lost {lost} != {expected_lost}"
        expected_stored = self.stored.get(cycle, [0] * NUM_SIDES)
        assert stored == expected_stored, f"cycle {cycle}: stored {stored} != {expected_stored}"
        self.sent += sent
        self.late += late
        self.lost = [a + b for a, b in zip(self.lost, lost)]
        self.halo_checks += 1

    def check_stream(self, dut, cycle):
        slot = unpack(read(dut, "trk_slot_o"), SLOT_LAYOUT)
        valid = read(dut, "trk_valid_o")
        if cycle not in self.stream:
            assert slot["active"] == 0 and valid == 0, f"cycle {cycle}: stream active outside 66..97"
            return
        event, number, track = self.stream[cycle]
        where = f"cycle {cycle}, event {event.number}, slot {number}"
        expected_slot = {
            "slot": number,
            "last": int(number == NUM_SLOTS - 1),
            "first": int(number == 0),
            "active": 1,
        }
        assert slot == expected_slot, f"{where}: slot {slot} != {expected_slot}"
        assert valid == int(track is not None), f"{where}: valid {valid}"
        if track is not None:
            got = unpack(read(dut, "trk_o"), TRACK_LAYOUT)
            assert got == track, f"{where}: track {got} != {track}"
        self.checks += 1

    def check_read_side(self, dut, cycle):
        if cycle not in self.read:
            return
        event, stores, vertex = self.read[cycle]
        where = f"cycle {cycle}, event {event.number}"
        sides = [
            ("had", HAD, 24, CLUSTER_W, CLUSTER_LAYOUT),
            ("em", EM, 16, CLUSTER_W, CLUSTER_LAYOUT),
            ("mu", MU, 4, MUON_W, MUON_LAYOUT),
        ]
        for name, link, count, width, layout in sides:
            expected = stores[link]
            valid = read(dut, f"{name}_valid_o")
            mask = sum(1 << slot for slot, e in enumerate(expected) if e is not None)
            assert valid == mask, f"{where}: {name}_valid {valid:#x} != {mask:#x}"
            got = decode_array(read(dut, f"{name}_o"), count, width, layout)
            for slot, (g, e) in enumerate(zip(got, expected)):
                if e is not None:
                    assert g == e, f"{where}: {name} slot {slot} {g} != {e}"
        vtx_valid = read(dut, "vtx_valid_o")
        vtx_z0 = signed(read(dut, "vtx_z0_o"), 12)
        assert vtx_valid == int(vertex is not None), f"{where}: vtx_valid {vtx_valid}"
        assert vtx_z0 == (0 if vertex is None else vertex), f"{where}: vtx_z0 {vtx_z0}"
        self.checks += 1

    def finish(self):
        accepted, outside = self.scenario.expected_counts()
        assert self.accepted == accepted, f"ACCEPTED pulses {self.accepted} != {accepted}"
        assert self.outside == outside, f"OUTSIDE pulses {self.outside} != {outside}"
        seen = set()
        for cycle in self.vertex_missing_seen:
            owners = [e.number for e in self.scenario.events if e.start + SWAP <= cycle <= e.start + SWAP + 1]
            assert owners, f"vertex_missing_o at cycle {cycle} is not at a swap"
            seen.add(owners[0])
        assert len(self.vertex_missing_seen) == len(seen), "vertex_missing_o pulsed twice for one event"
        expected = sorted(self.missing_swaps)
        assert seen == self.missing_swaps, f"vertex missing for events {sorted(seen)}, expected {expected}"
        assert self.marked == len(self.marks), f"{self.marked} marks seen, {len(self.marks)} expected"
        expected_stream = NUM_SLOTS * len(self.scenario.events)
        assert self.checks >= expected_stream, "fewer checks than stream slots"
        assert self.sent == sum(len(lanes) for _, lanes in self.group.values())
        assert self.late == sum(self.late_model.values())
        assert self.lost == [sum(c[side] for c in self.losses.values()) for side in range(NUM_SIDES)]


async def run_scenario(dut, scenario):
    if scenario.receivers:
        scenario.receive_model()
    scenario.check_legal()
    rows = build_inputs(scenario)
    await reset(dut, IDLE)

    # Outputs as reset leaves them, still shown until the first edge
    for name in ("trk_valid_o", "trk_slot_o", "had_valid_o", "em_valid_o", "mu_valid_o", "vtx_valid_o",
                 "vertex_missing_o"):
        assert read(dut, name) == 0, f"{name} is not idle in reset"

    guard = cocotb.start_soon(watchdog(dut.clk_i, len(rows) + 50, "regionizer scenario"))
    checker = Checker(scenario)
    for cycle, row in enumerate(rows):
        await FallingEdge(dut.clk_i)
        checker.check(dut, cycle)
        drive(dut, row)
    guard.cancel()
    checker.finish()
    dut._log.info(
        "%d events, %d cycle checks, accepted %s, outside %s, sent %d, late %d, lost %s",
        len(scenario.events),
        checker.checks,
        checker.accepted,
        checker.outside,
        checker.sent,
        checker.late,
        checker.lost,
    )
    return checker


# STIMULUS HELPERS
def random_object(rng, link, cycle, geo, near=0.6):
    if rng.random() < near:
        eta_span = geo.core_eta_half + geo.halo_eta + 30
        phi_span = geo.core_phi_half + geo.halo_phi + 30
        eta = geo.center_eta + rng.randint(-eta_span, eta_span)
        phi = wrap(geo.center_phi + rng.randint(-phi_span, phi_span))
        eta = max(-2048, min(2047, eta))
    else:
        eta = rng.randint(-2048, 2047)
        phi = rng.randint(-720, 719) if rng.random() < 0.9 else rng.randint(-1024, 1023)
    return Obj(
        link=link,
        cycle=cycle,
        pt=rng.randint(0, 0xFFFF),
        eta=eta,
        phi=phi,
        z0=rng.randint(-2048, 2047),
        d0=rng.randint(-128, 127),
        quality=rng.randint(0, 15),
        charge=rng.randint(0, 1),
        junk=rng.getrandbits(52),
    )


def fill_random(rng, scenario, geometry_hint, vertex_rate=0.85):
    """Random objects for every event, at random cycles inside each link's arrival range."""
    for event in scenario.events:
        geo = geometry_hint(event)
        for link in range(NUM_LINKS):
            if event.headers[link] is None:
                continue
            first = scenario.first_arrival(event, link)
            last = scenario.arrival_limit(event, link)
            cycles = list(range(first, last + 1))
            with_vertex = link == MU and rng.random() < vertex_rate
            count = rng.randint(0, CAPACITY[link]) + int(with_vertex)
            count = min(count, len(cycles))
            chosen = sorted(rng.sample(cycles, count))
            for position, cycle in enumerate(chosen):
                if with_vertex and position == 0:
                    z0 = rng.randint(-2048, 2047)
                    junk = rng.getrandbits(52)
                    event.objects.append(Obj(link=MU, cycle=cycle, z0=z0, junk=junk, vertex=True))
                else:
                    event.objects.append(random_object(rng, link, cycle, geo))


def random_geometry(rng):
    return Geometry(
        center_eta=rng.randint(-1500, 1500),
        center_phi=rng.choice([rng.randint(-720, 719), rng.choice([700, -700, 719, -720])]),
        core_eta_half=rng.randint(20, 300),
        core_phi_half=rng.randint(20, 300),
        halo_eta=rng.randint(0, 250),
        halo_phi=rng.randint(0, 250),
    )


def edge_points(geo):
    """Local (eta, phi) on both sides of every half-open boundary, plus the clamp and wrap points."""
    eta_half = geo.core_eta_half + geo.halo_eta
    phi_half = geo.core_phi_half + geo.halo_phi
    eta_edges = [-eta_half, eta_half, -geo.core_eta_half, geo.core_eta_half, LOCAL_MIN, LOCAL_MAX + 1]
    phi_edges = [-phi_half, phi_half, -geo.core_phi_half, geo.core_phi_half, LOCAL_MIN, LOCAL_MAX + 1]
    points = []
    for edge in eta_edges:
        points += [(edge - 1, 0), (edge, 0)]
    for edge in phi_edges:
        points += [(0, edge - 1), (0, edge)]
    corners = [
        (-eta_half, -phi_half),
        (eta_half - 1, phi_half - 1),
        (eta_half, phi_half - 1),
        (eta_half - 1, phi_half),
    ]
    corners += [(-geo.core_eta_half, geo.core_phi_half - 1), (geo.core_eta_half - 1, -geo.core_phi_half)]
    return points + corners


def global_objects(geo, points, link, rng):
    """Global link coordinates of local points, keeping those the link words can carry."""
    result = []
    for local_eta, local_phi in points:
        eta, phi = global_position(local_eta, local_phi, geo)
        if not -2048 <= eta <= 2047:
            continue
        if locate(eta, phi, geo)[2:] != (local_eta, local_phi):
            continue  # local phi beyond half a turn has no global position
        obj = random_object(rng, link, 0, geo)
        obj.eta, obj.phi = eta, phi
        result.append(obj)
    return result


def raw_phi_objects(geo, link, rng):
    """Objects whose raw phi difference sits on the wrap thresholds."""
    result = []
    for difference in (-PHI_TURN // 2 - 1, -PHI_TURN // 2, PHI_TURN // 2 - 1, PHI_TURN // 2):
        phi = geo.center_phi + difference
        if -1024 <= phi <= 1023:
            obj = random_object(rng, link, 0, geo)
            obj.eta, obj.phi = geo.center_eta, phi
            result.append(obj)
    for phi in (-720, 719):  # both sides of phi = +-pi
        obj = random_object(rng, link, 0, geo)
        obj.eta, obj.phi = geo.center_eta, phi
        result.append(obj)
    return result


def place(scenario, event, link, objects):
    """Put objects on consecutive cycles of a link after its header."""
    cycle = scenario.first_arrival(event, link)
    for obj in objects:
        obj.link, obj.cycle = link, cycle
        event.objects.append(obj)
        cycle += 1
    assert cycle - 1 <= scenario.arrival_limit(event, link)


# TESTS
@cocotb.test()
async def random_events(dut):
    """Random objects, headers, flags and geometry commits on fixed seeds."""
    for seed in (11, 12, 13):
        rng = random.Random(seed)
        scenario = Scenario()
        count = 14
        commits = {2: random_geometry(rng), 8: random_geometry(rng), 13: random_geometry(rng)}
        for number in range(count):
            headers = [None if rng.random() < 0.1 else rng.randint(0, 7) for _ in range(NUM_LINKS)]
            flags = [rng.getrandbits(FLAGS_W) for _ in range(NUM_LINKS)]
            bx = rng.randint(0, BX_PER_ORBIT - 1)
            event = scenario.add_event(commit=number in commits, headers=headers, flags=flags, bx=bx)
            if number in commits:
                scenario.set_shadow(event.start - 10, commits[number])
        fill_random(rng, scenario, scenario.geometry_of)
        await run_scenario(dut, scenario)


@cocotb.test()
async def capture_mark(dut):
    """Capture marks under a trigger that changes between and inside events, in every mode."""
    rng = random.Random(116)
    scenario = Scenario()
    events = []
    for _ in range(40):
        flags = [rng.getrandbits(FLAGS_W) if rng.random() < 0.25 else 0 for _ in range(NUM_LINKS)]
        events.append(scenario.add_event(flags=flags, bx=rng.randint(0, BX_PER_ORBIT - 1)))
    cycle = events[0].start - 20
    while cycle < events[-1].start + MARK_CYCLE:
        # The crossing number is mostly that of the next descriptor, so the crossing mode hits
        upcoming = [e for e in events if e.start + MARK_CYCLE >= cycle]
        target = upcoming[0] if upcoming and rng.random() < 0.6 else rng.choice(events)
        mask = rng.getrandbits(20) if rng.random() < 0.5 else 1 << rng.randrange(20)
        trigger = Trigger(live=int(rng.random() < 0.7), mode=rng.randrange(4), bx=target.bx, mask=mask)
        scenario.set_capture(cycle, trigger)
        cycle += rng.choice([5, 17, 30, 48, 60])
    fill_random(rng, scenario, scenario.geometry_of)

    cases = Counter()
    for event in events:
        armed = scenario.shadow_at(event.start, scenario.capture).live
        trigger = scenario.shadow_at(event.start + MARK_CYCLE, scenario.capture)
        if scenario.marked(event):
            cases[f"marked mode {trigger.mode}"] += 1
        elif armed and trigger.live:
            cases[f"missed mode {trigger.mode}"] += 1
        elif armed != trigger.live:
            cases["armed" if armed else "live late"] += 1
    for case in ("marked mode 1", "marked mode 2", "marked mode 3", "missed mode 0", "missed mode 2", "missed mode 3",
                 "armed", "live late"):
        assert cases[case], f"scenario has no {case} event: {dict(cases)}"
    checker = await run_scenario(dut, scenario)
    assert checker.marked == sum(cases[f"marked mode {mode}"] for mode in (1, 2, 3))


@cocotb.test()
async def region_edges(dut):
    """Objects on every core, halo, clamp and wrap boundary for several geometries."""
    rng = random.Random(21)
    geometries = [
        DEFAULT_GEOMETRY,
        Geometry(center_eta=300, center_phi=700),
        Geometry(center_eta=-300, center_phi=-700),
        Geometry(100, 719, core_eta_half=450, core_phi_half=400, halo_eta=100, halo_phi=200),
        Geometry(-2000, -720, core_eta_half=10, core_phi_half=5, halo_eta=0, halo_phi=3),
        Geometry(1900, 360, core_eta_half=511, core_phi_half=511, halo_eta=511, halo_phi=511),
    ]
    scenario = Scenario()
    for index, geo in enumerate(geometries):
        queues = [
            global_objects(geo, edge_points(geo), link, rng) + raw_phi_objects(geo, link, rng)
            for link in range(NUM_LINKS)
        ]
        rng.shuffle(queues[MU])
        if index == 0:
            cycle = scenario.next_start - 8
        else:
            # idle gap after the previous group's read side, then an immediate commit
            cycle = scenario.next_start + READ_LAST
            scenario.commit_now.append(cycle)
            scenario.next_start = cycle + 20
        scenario.set_shadow(cycle - 4, geo)
        first = True
        while any(queues[link] for link in (TRK, HAD, EM)):
            event = scenario.add_event(commit=first and index == 0, headers=[0, 1, 2, 3])
            first = False
            for link in range(NUM_LINKS):
                batch = queues[link][: CAPACITY[link]]
                queues[link] = queues[link][CAPACITY[link] :]
                if link == MU:
                    batch = [Obj(link=MU, cycle=0, z0=rng.randint(-2048, 2047), vertex=True)] + batch
                    queues[MU] = queues[MU] + batch[1:]  # muons repeat while the other links drain
                place(scenario, event, link, batch)
    await run_scenario(dut, scenario)


@cocotb.test()
async def geometry_commit(dut):
    """Geometry taken at the header of the token event, or at settle on a link without one."""
    rng = random.Random(31)
    old = DEFAULT_GEOMETRY
    new = Geometry(center_phi=300, core_phi_half=40, halo_phi=10)
    later = Geometry(center_eta=200, center_phi=-300)
    scenario = Scenario()

    def probes(link, geo_list, local_phi=5):
        objects = []
        for geo in geo_list:
            for local_eta in (-10, 10):
                obj = random_object(rng, link, 0, geo)
                obj.eta, obj.phi = global_position(local_eta, local_phi, geo)
                objects.append(obj)
        return objects

    # event 0 with the reset geometry and late objects up to each link's limit
    first = scenario.add_event(headers=[0, 0, 0, 0], flags=[1, 2, 4, 8])
    # event 1 takes the token: track header phase 3, hadronic missing, em phase 7, muon phase 0
    token = scenario.add_event(commit=True, headers=[3, None, 7, 0], flags=[16, 8, 3, 0])
    scenario.set_shadow(token.start - 10, new)
    third = scenario.add_event(headers=[5, 2, 0, 6])
    fourth = scenario.add_event(headers=[1, 1, 1, 1])
    # shadow write without a commit changes nothing until commit_now
    scenario.set_shadow(third.start + 20, later)
    scenario.commit_now.append(fourth.start + READ_LAST + 4)
    fifth = scenario.add_event(headers=[0, 0, 0, 0], gap=READ_LAST + 20)

    for link in range(NUM_LINKS):
        early = probes(link, [later])
        # one inside each geometry only, the old one also beyond the new halo
        late = probes(link, [new])[1:] + probes(link, [old], local_phi=100)[:1]
        if link == MU:
            early = [Obj(link=MU, cycle=0, z0=-5, vertex=True)] + early
        place(scenario, first, link, early)
        # two late objects at the very end of the link's range, the last one
        # of the hadronic link in the settle cycle of the token event
        limit = scenario.arrival_limit(first, link)
        for offset, obj in zip((1, 0), late):
            obj.link, obj.cycle = link, limit - offset
            first.objects.append(obj)
    settle_object = [o for o in first.objects if o.link == HAD and o.cycle == token.start + SETTLE]
    assert settle_object and settle_object[0].expected(old) and not settle_object[0].expected(new)
    assert locate(settle_object[0].eta, settle_object[0].phi, old)[3] >= new.core_phi_half + new.halo_phi
    for event in (token, third, fourth, fifth):
        for link in range(NUM_LINKS):
            if event.headers[link] is None:
                continue
            objects = probes(link, [old, new, later])
            if link == MU:
                objects = [Obj(link=MU, cycle=0, z0=event.number, vertex=True)] + objects[:4]
            place(scenario, event, link, objects)
    assert scenario.geometry_of(first) == old and scenario.geometry_of(token) == new
    assert scenario.geometry_of(fourth) == new and scenario.geometry_of(fifth) == later
    await run_scenario(dut, scenario)


@cocotb.test()
async def stream_and_vertex(dut):
    """Full and empty stores, vertex missing, back-to-back and isolated events."""
    rng = random.Random(41)
    geo = DEFAULT_GEOMETRY
    scenario = Scenario()

    def inside_objects(link, count, outside_every=0):
        objects = []
        for n in range(count):
            obj = random_object(rng, link, 0, geo)
            obj.eta = rng.randint(-200, 200)
            obj.phi = rng.randint(-150, 150)
            if outside_every and n % outside_every == outside_every - 1:
                obj.phi = 400
            objects.append(obj)
        return objects

    full = scenario.add_event(headers=[0, 0, 0, 0], flags=[31, 0, 0, 31])
    for link in range(NUM_LINKS):
        objects = inside_objects(link, CAPACITY[link])
        if link == MU:
            objects = [Obj(link=MU, cycle=0, z0=-2048, vertex=True)] + objects
        place(scenario, full, link, objects)
    # header on the muon link without a vertex word
    empty = scenario.add_event(headers=[7, 7, 7, 7])
    # muon link missing
    sparse = scenario.add_event(headers=[0, 4, 2, None], flags=[0, 0, 0, 8])
    place(scenario, sparse, TRK, inside_objects(TRK, 9, outside_every=3))
    place(scenario, sparse, HAD, inside_objects(HAD, 5, outside_every=2))
    nearly = scenario.add_event(headers=[2, 2, 2, 2])
    tracks = inside_objects(TRK, CAPACITY[TRK])
    tracks[17].phi = -153  # just outside the halo
    place(scenario, nearly, TRK, tracks)
    place(scenario, nearly, MU, [Obj(link=MU, cycle=0, z0=2047, vertex=True)])
    alone = scenario.add_event(headers=[0, 0, 0, 0], gap=2 * PERIOD + 5)
    place(scenario, alone, TRK, inside_objects(TRK, 1))
    muons = inside_objects(MU, 4, outside_every=2)
    place(scenario, alone, MU, [Obj(link=MU, cycle=0, z0=0, vertex=True)] + muons)
    assert len(scenario.expected_store(nearly)[0][TRK]) == CAPACITY[TRK] - 1
    await run_scenario(dut, scenario)


def random_xobj(rng, side, link, cycle):
    obj = random_object(rng, link, cycle, DEFAULT_GEOMETRY)
    fields = {name: getattr(obj, name) for name in ("pt", "z0", "d0", "quality", "charge", "junk")}
    eta, phi = rng.randint(LOCAL_MIN, LOCAL_MAX), rng.randint(LOCAL_MIN, LOCAL_MAX)
    return XObj(link=link, cycle=cycle, eta=eta, phi=phi, side=side, **fields)


def fill_exchange(rng, event, counts, first=3, last=50):
    """counts[side][link] exchange objects at random store cycles of the event."""
    for side in range(NUM_SIDES):
        for link in range(NUM_LINKS):
            cycles = rng.sample(range(event.start + first, event.start + last + 1), counts[side][link])
            event.xobjs += [random_xobj(rng, side, link, cycle) for cycle in sorted(cycles)]


def store_cycles(scenario, event, link):
    """Store cycles of the event's link objects that are stored."""
    geo, halo = scenario.geometry_of(event), scenario.halo_of(event)
    return [
        o.cycle + LOCATE_DELAY
        for o in event.objects
        if o.link == link and not o.vertex and o.expected(geo, halo) is not None
    ]


@cocotb.test()
async def exchange_stores(dut):
    """Exchange objects of both sides in every store and bank, the ends meeting, three writes a cycle."""
    rng = random.Random(51)
    scenario = Scenario()
    for number in range(10):
        headers = [rng.randint(0, 7) for _ in range(NUM_LINKS)]
        scenario.add_event(headers=headers, bx=rng.randint(0, BX_PER_ORBIT - 1))
    fill_random(rng, scenario, scenario.geometry_of)
    events = scenario.events

    # random loads, light to overfull
    for event in events[:6]:
        counts = [[rng.randint(0, CAPACITY[link] // 2 + 3) for link in range(NUM_LINKS)] for _ in range(NUM_SIDES)]
        fill_exchange(rng, event, counts)

    # link objects arriving last take the exchange slots of a full store
    late_links = events[6]
    late_links.objects = [o for o in late_links.objects if o.link != MU or o.vertex]
    fill_exchange(rng, late_links, [[min(CAPACITY[link], 7) for link in range(NUM_LINKS)]] * NUM_SIDES, 3, 9)
    muons = [random_object(rng, MU, 0, DEFAULT_GEOMETRY, near=0) for _ in range(CAPACITY[MU])]
    for n, obj in enumerate(muons):
        obj.eta, obj.phi = 10 * n, -5 * n
        obj.link, obj.cycle = MU, late_links.start + 30 + n
        late_links.objects.append(obj)

    # exchange objects arriving last find the store full
    full_links = events[7]
    full_links.objects = [o for o in full_links.objects if o.link != HAD]
    place(scenario, full_links, HAD, [random_object(rng, HAD, 0, DEFAULT_GEOMETRY) for _ in range(CAPACITY[HAD])])
    for obj in full_links.objects[-CAPACITY[HAD] :]:
        obj.eta, obj.phi = rng.randint(-150, 150), rng.randint(-140, 140)
    fill_exchange(rng, full_links, [[0, 6, 0, 0], [0, 6, 0, 0]], 40, 50)

    # one link write and both exchange writes of one class in one cycle
    for event in events[8:]:
        for link in range(NUM_LINKS):
            for cycle in store_cycles(scenario, event, link)[:3]:
                if event.start + 3 <= cycle <= event.start + SWAP - 2:
                    for side in range(NUM_SIDES):
                        event.xobjs.append(random_xobj(rng, side, link, cycle))

    contents, sources, losses = scenario.store_model()
    lost_to_link = sum(
        1
        for event in events
        for link in range(NUM_LINKS)
        for cycle in store_cycles(scenario, event, link)
        if cycle in losses and any(x.cycle < cycle and x.link == link for x in event.xobjs)
    )
    assert lost_to_link > 0 and sum(sum(c) for c in losses.values()) > 0
    held = [[{src for src in sources[e.number][link]} for link in range(NUM_LINKS)] for e in events[:6]]
    assert all(
        any(side in held[number][link] for number in range(6) if number % 2 == parity)
        for link in range(NUM_LINKS)
        for side in range(NUM_SIDES)
        for parity in (0, 1)
    ), "both sides in every store and bank"
    assert sources[late_links.number][MU] == ["link"] * CAPACITY[MU]
    assert sources[full_links.number][HAD] == ["link"] * CAPACITY[HAD]
    triple = [
        (e.number, link)
        for e in events[8:]
        for link in range(NUM_LINKS)
        if set(store_cycles(scenario, e, link)) & {x.cycle for x in e.xobjs if x.link == link and x.side == MINUS}
        & {x.cycle for x in e.xobjs if x.link == link and x.side == PLUS}
    ]
    assert len({link for _, link in triple}) == NUM_LINKS, triple
    await run_scenario(dut, scenario)


@cocotb.test()
async def class_counts(dut):
    """Class counts of the descriptor at their largest values, with link objects outside the
    region or in an enabled side's halo, and banks that restart from zero."""
    rng = random.Random(71)
    geo = DEFAULT_GEOMETRY
    scenario = Scenario()

    def link_object(link, eta, phi):
        obj = random_object(rng, link, 0, geo)
        obj.eta, obj.phi = eta, phi
        return obj

    def core_objects(link, count):
        return [link_object(link, rng.randint(-150, 150), rng.randint(-70, 70)) for _ in range(count)]

    # Full link stores and both sides open for 48 cycles in every class
    bound = scenario.add_event(headers=[0, 0, 0, 0])
    for link in range(NUM_LINKS):
        objects = core_objects(link, CAPACITY[link])
        if link == MU:
            objects = [Obj(link=MU, cycle=0, z0=7, vertex=True)] + objects
        place(scenario, bound, link, objects)
    fill_exchange(rng, bound, [[OPEN_CYCLES] * NUM_LINKS] * NUM_SIDES, 3, 3 + OPEN_CYCLES - 1)

    # Both sides enabled: the links' phi halo is discarded, the eta halo in the phi core is kept
    mixed = scenario.add_event(commit=True, headers=[1, 2, 3, 0])
    scenario.set_halo(mixed.start - 10, Halo(rx_minus=1, rx_plus=1))
    positions = [(0, 0), (1500, 0), (0, -100), (0, 100), (200, 10), (-230, -60)]
    for link in range(NUM_LINKS):
        objects = [link_object(link, *positions[n % len(positions)]) for n in range(CAPACITY[link])]
        if link == MU:
            objects = [Obj(link=MU, cycle=0, z0=-7, vertex=True)] + objects
        place(scenario, mixed, link, objects)
    fill_exchange(rng, mixed, [[5, 0, 3, 1], [2, 4, 0, 1]])

    # Bank 0 again, then an event with no object at all
    again = scenario.add_event(headers=[4, 4, None, None])
    place(scenario, again, TRK, core_objects(TRK, 3))
    fill_exchange(rng, again, [[0, 1, 0, 0], [0, 1, 0, 0]])
    empty = scenario.add_event(headers=[None] * NUM_LINKS)

    counts = {e.number: scenario.class_counts(e) for e in scenario.events}
    assert counts[bound.number] == [128, 120, 112, 100]
    assert counts[again.number] == [3, 2, 0, 0] and counts[empty.number] == [0] * NUM_LINKS
    halo = scenario.halo_of(mixed)
    link_objects = [o for o in mixed.objects if not o.vertex]
    outside = [o for o in link_objects if not locate(o.eta, o.phi, geo)[0]]
    in_side_halo = [o for o in link_objects if locate(o.eta, o.phi, geo)[0] and o.expected(geo, halo) is None]
    assert outside and in_side_halo
    assert sum(counts[mixed.number]) == len(link_objects) - len(outside) - len(in_side_halo) + len(mixed.xobjs)
    _, sources, losses = scenario.store_model()
    stored = sum(src is not None for src in sources[bound.number][TRK])
    assert stored == CAPACITY[TRK] and sum(sum(c) for c in losses.values()) > 0
    await run_scenario(dut, scenario)


@cocotb.test()
async def exchange_receivers(dut):
    """Class counts through both receive units: open runs of 48 cycles, beats before the rise and
    after the fall, in the core and outside the region, a crossing-number mismatch, a rise after
    the window, a short run and disabled sides."""
    rng = random.Random(81)
    geo = DEFAULT_GEOMETRY
    scenario = Scenario()
    scenario.receivers = True
    kept_positions = [(0, 100), (0, -120), (200, 0), (-230, 50), (100, 151), (-243, -152)]
    dropped_positions = [(0, 0), (171, 79), (0, 152), (244, 0), (1500, 300), (-245, 10)]
    counted = Counter()  # (event, link) -> beats that must count, by construction

    def beat(event, side, link, cycle, position, counts):
        obj = random_object(rng, link, 0, geo)
        obj.eta, obj.phi = position
        event.beats.append((side, link, cycle, obj))
        counted[(event.number, link)] += int(counts)

    def run(event, side, rise, fall, bx=None):
        event.runs.append((side, rise, fall, event.bx if bx is None else bx))

    def core_objects(event, counts):
        for link in range(NUM_LINKS):
            objects = [random_object(rng, link, 0, geo) for _ in range(counts[link])]
            for obj in objects:
                obj.eta, obj.phi = rng.randint(-150, 150), rng.randint(-70, 70)
            if link == MU:
                objects = [Obj(link=MU, cycle=0, z0=3, vertex=True)] + objects
            place(scenario, event, link, objects)
            counted[(event.number, link)] += counts[link]

    # Both sides open for 48 cycles with a beat on every lane in every cycle
    full = scenario.add_event(commit=True, headers=[0, 0, 0, 0])
    scenario.set_halo(full.start - 10, Halo(rx_minus=1, rx_plus=1))
    core_objects(full, CAPACITY)
    for side in range(NUM_SIDES):
        run(full, side, 0, PERIOD)
        for cycle in range(PERIOD):
            for link in range(NUM_LINKS):
                beat(full, side, link, cycle, kept_positions[(cycle + link) % len(kept_positions)], True)

    # Minus open in 2 to 41 with beats on both sides of the run, plus mismatched
    mixed = scenario.add_event(headers=[1, 1, 1, 1])
    core_objects(mixed, [5, 4, 3, 2])
    run(mixed, MINUS, 2, 42)
    for cycle in (0, 1, 42, 43, 46):
        beat(mixed, MINUS, cycle % NUM_LINKS, cycle, kept_positions[0], False)
    for cycle in range(2, 42):
        for link in range(NUM_LINKS):
            if (cycle + link) % 3:
                beat(mixed, MINUS, link, cycle, kept_positions[(cycle + link) % len(kept_positions)], True)
            else:
                beat(mixed, MINUS, link, cycle, dropped_positions[(cycle + link) % len(dropped_positions)], False)
    run(mixed, PLUS, 4, 44, bx=(mixed.bx + 1) % BX_PER_ORBIT)
    for cycle in range(4, 30):
        beat(mixed, PLUS, cycle % NUM_LINKS, cycle, kept_positions[1], False)

    # Minus rises at the last window cycle and falls early, plus rises one cycle too late
    edges = scenario.add_event(headers=[2, 2, 2, 2])
    core_objects(edges, [1, 1, 1, 1])
    run(edges, MINUS, RX_WINDOW_LAST, 20)
    for cycle in range(RX_WINDOW_LAST, 20):
        beat(edges, MINUS, cycle % NUM_LINKS, cycle, kept_positions[2], True)
    run(edges, PLUS, RX_WINDOW_LAST + 1, 45)
    for cycle in range(RX_WINDOW_LAST + 1, 45):
        beat(edges, PLUS, cycle % NUM_LINKS, cycle, kept_positions[3], False)

    # Both sides disabled by a commit
    disabled = scenario.add_event(commit=True, headers=[0, 0, 0, 0])
    scenario.set_halo(disabled.start - 10, NO_HALO)
    core_objects(disabled, [2, 2, 2, 2])
    for side in range(NUM_SIDES):
        run(disabled, side, 0, 40)
        for cycle in range(0, 40, 3):
            beat(disabled, side, cycle % NUM_LINKS, cycle, kept_positions[4], False)

    scenario.receive_model()
    for event in scenario.events:
        expected = [min(COUNT_MAX, counted[(event.number, link)]) for link in range(NUM_LINKS)]
        assert scenario.class_counts(event) == expected, f"event {event.number}: model and construction differ"
    assert scenario.class_counts(full) == [128, 120, 112, 100]
    await run_scenario(dut, scenario)


def band_objects(rng, geo, link):
    """Objects on both sides of the phi halo, core and send band edges, in the eta core and halo."""
    cph, hp = geo.core_phi_half, geo.halo_phi
    phis = {-cph - hp - 1, -cph - hp, -cph - 1, -cph, hp - cph - 1, hp - cph, cph - hp - 1, cph - hp, cph - 1, cph}
    phis |= {cph + hp - 1, cph + hp, 0}
    etas = [0, geo.core_eta_half, -geo.core_eta_half - geo.halo_eta]
    points = [(eta, phi) for phi in sorted(phis) for eta in etas]
    objects = global_objects(geo, points, link, rng)
    rng.shuffle(objects)
    return objects


def spread(scenario, event, link, objects, rng):
    """Objects at random cycles over the whole arrival range of the link, so some come late."""
    first, last = scenario.first_arrival(event, link), scenario.arrival_limit(event, link)
    cycles = sorted(rng.sample(range(first, last + 1), len(objects)))
    for obj, cycle in zip(objects, cycles):
        obj.link, obj.cycle = link, cycle
        event.objects.append(obj)


@cocotb.test()
async def send_tap(dut):
    """Send enable by token and commit_now, the active window, the send band, late objects, the
    link halo discard, and geometry and enables changing at the token."""
    rng = random.Random(61)
    scenario = Scenario()
    narrow = Geometry(center_eta=-200, center_phi=700, core_eta_half=100, core_phi_half=60, halo_eta=40, halo_phi=30)
    wide = Geometry(center_phi=-650, core_phi_half=40, halo_phi=90)  # send band covers the whole core
    plan = [
        # (commit, geometry, enables, headers)
        (False, None, None, [0, 0, 0, 0]),
        (True, narrow, Halo(send=1, rx_minus=1), [7, 3, 0, 6]),
        (False, None, None, [1, 7, 2, 0]),
        (True, wide, Halo(send=1, rx_plus=1), [7, 7, 7, 7]),
        (False, None, None, [0, 1, 2, 3]),
        (True, DEFAULT_GEOMETRY, Halo(rx_minus=1, rx_plus=1), [2, 2, 2, 2]),
        (False, None, None, [0, 5, 0, 5]),
    ]
    for commit, geo, halo, headers in plan:
        event = scenario.add_event(commit=commit, headers=headers, bx=rng.randint(0, BX_PER_ORBIT - 1))
        if geo is not None:
            scenario.set_shadow(event.start - 10, geo)
            scenario.set_halo(event.start - 9, halo)
    # send enable by commit_now in an idle gap, used by the next event without a token
    gap = scenario.next_start + READ_LAST
    scenario.set_shadow(gap - 6, narrow)
    scenario.set_halo(gap - 5, Halo(send=1, rx_plus=1))
    scenario.commit_now.append(gap)
    scenario.next_start = gap + 20
    scenario.add_event(headers=[0, 0, 0, 0])
    scenario.add_event(headers=[7, 7, 7, 7])

    for event in scenario.events:
        geo = scenario.geometry_of(event)
        for link in range(NUM_LINKS):
            objects = band_objects(rng, geo, link)[: CAPACITY[link]]
            if link == MU:
                objects = [Obj(link=MU, cycle=0, z0=event.number, vertex=True)] + objects
            spread(scenario, event, link, objects, rng)

    group, late = scenario.send_model()
    halos = [scenario.halo_of(e) for e in scenario.events]
    assert [h.send for h in halos] == [0, 1, 1, 1, 1, 0, 0, 1, 1]
    sent_events = {e.number for e in scenario.events for c in range(e.start, e.start + 42) if group.get(c, (0, {}))[1]}
    assert sent_events == {1, 2, 3, 4, 7, 8}
    assert sum(late.values()) > 0 and sum(len(lanes) for _, lanes in group.values()) > 20
    discarded = [
        o
        for e in scenario.events
        for o in e.objects
        if not o.vertex
        and locate(o.eta, o.phi, scenario.geometry_of(e))[0]
        and o.expected(scenario.geometry_of(e), halos[e.number]) is None
    ]
    assert len(discarded) > 10
    await run_scenario(dut, scenario)


def test_regionizer():
    unit = Path(__file__).parent
    run_cocotb(
        name="region",
        toplevel="tb_regionizer",
        test_module="test_regionizer",
        filelist=None,
        sources=[
            "rtl/gpf_pkg.sv",
            "rtl/gpf_ram_1r1w.sv",
            "rtl/gpf_reset_sync.sv",
            "rtl/gpf_store_slots.sv",
            "rtl/gpf_regionizer_locate.sv",
            "rtl/gpf_regionizer_send.sv",
            "rtl/gpf_regionizer.sv",
            "rtl/gpf_halo_rx.sv",
            "rtl/gpf_region_store.sv",
            unit / "tb_regionizer.sv",
        ],
    )


def test_regionizer_macro():
    """The same tests on the register-file macro models."""
    unit = Path(__file__).parent
    run_cocotb(
        name="region_macro",
        toplevel="tb_regionizer",
        test_module="test_regionizer",
        filelist=None,
        sources=[
            "rtl/gpf_pkg.sv",
            "dv/models/fakeregfile_64x64.sv",
            "dv/models/fakeregfile_128x64.sv",
            "rtl/gpf_ram_1r1w.sv",
            "rtl/gpf_reset_sync.sv",
            "rtl/gpf_store_slots.sv",
            "rtl/gpf_regionizer_locate.sv",
            "rtl/gpf_regionizer_send.sv",
            "rtl/gpf_regionizer.sv",
            "rtl/gpf_halo_rx.sv",
            "rtl/gpf_region_store.sv",
            unit / "tb_regionizer.sv",
        ],
        defines={"GPF_MACRO_RAM": 1},
    )
