import bisect
from dataclasses import dataclass, field, replace

from .formats import CAPACITY, LINKS, SIDES, UNPACKERS
from .region import StoredObject, place

SEND_DELAY = 4            # a link beat of port cycle t leaves in t + 4
ACTIVE_FIRST = 4          # halo_active_o high in phases 4 to 43
ACTIVE_CYCLES = 40
SEND_LAST_PHASE = 39
OPEN_LAST_PHASE = 8       # a rise in phases 0 to 8 opens the side
CLOSE_PHASE = 48
WINDOW_CYCLES = 48        # phases 0 to 47 belong to the event
SHORT_CYCLES = 40         # a side closed by a low active bit sooner than this after its rise is flagged
BANK_READ_PHASE = 66
BX_MASK = 0xFFF
WORD_MASK = (1 << 64) - 1


@dataclass(frozen=True)
class HaloBeat:
    """One cycle of an exchange group as seen at the ports.

    lanes has four entries indexed by link number (0 tracks, 1 hadronic,
    2 electromagnetic, 3 muons), each the 64-bit word of a valid lane or None.
    A cycle that is not listed has every port of the group at 0.
    """

    cycle: int
    active: bool
    bx: int
    lanes: tuple


def check_halo_in(halo_in):
    for side, beats in halo_in.items():
        if side not in SIDES:
            raise ValueError(f"halo_in side {side!r} is neither minus nor plus")
        cycles = [beat.cycle for beat in beats]
        if any(later <= earlier for earlier, later in zip(cycles, cycles[1:])):
            raise ValueError(f"{side} halo beat cycles are not strictly increasing")
        for beat in beats:
            if len(beat.lanes) != len(LINKS):
                raise ValueError(f"{side} halo beat at {beat.cycle} has {len(beat.lanes)} lanes")
            if not 0 <= beat.bx <= BX_MASK:
                raise ValueError(f"{side} halo beat at {beat.cycle} has crossing number {beat.bx}")
            if any(word is not None and not 0 <= word <= WORD_MASK for word in beat.lanes):
                raise ValueError(f"{side} halo beat at {beat.cycle} has a lane word out of 64 bits")


# SEND RULE
def in_send_band(placement, config):
    core = config["core_phi_half"]
    halo = config["halo_phi"]
    local_phi = placement.local_phi
    return (placement.inside and -core <= local_phi < core
            and (local_phi < halo - core or local_phi >= core - halo))


@dataclass
class SendResult:
    beats: list = field(default_factory=list)     # HaloBeat of every cycle the group is not all zero
    sent: list = field(default_factory=list)      # (port cycle, send cycle) of every object sent
    late: list = field(default_factory=list)      # port cycles of late object beats


def send(starts, configs, link_results, end_cycle):
    """Output group of the instance from its own link objects and configuration."""
    result = SendResult()
    for index, (start, config) in enumerate(zip(starts, configs)):
        if not config["send_enable"]:
            continue
        phase0 = start.phase0
        lanes = {phase0 + ACTIVE_FIRST + offset: [None] * len(LINKS) for offset in range(ACTIVE_CYCLES)}
        for link, link_result in enumerate(link_results):
            for cycle, word in link_result.events[index].objects:
                obj = UNPACKERS[link](word)
                if not in_send_band(place(obj.eta, obj.phi, config), config):
                    continue
                if cycle - phase0 > SEND_LAST_PHASE:
                    result.late.append(cycle)
                    continue
                lanes[cycle + SEND_DELAY][link] = word
                result.sent.append((cycle, cycle + SEND_DELAY))
        for cycle in sorted(lanes):
            if cycle <= end_cycle:
                result.beats.append(HaloBeat(cycle, True, start.bx, tuple(lanes[cycle])))
    result.sent = [item for item in result.sent if item[1] <= end_cycle]
    return result


# RECEIVE WINDOW
@dataclass
class SideEvent:
    """One side of one event: window outcome and the lane beats it took."""

    side: str
    enabled: bool
    rise: int | None = None
    close: int | None = None
    opened: bool = False
    flagged: bool = False
    flag_cycle: int | None = None
    reason: str = ""
    objects: list = field(default_factory=list)   # (port cycle, link, word) of lane beats in open cycles
    idle: list = field(default_factory=list)      # port cycles of lane beats outside open cycles, one per lane


class Group:
    """An input group over time, zero in every cycle not listed."""

    def __init__(self, beats):
        self.by_cycle = {beat.cycle: beat for beat in beats}

    def active(self, cycle):
        beat = self.by_cycle.get(cycle)
        return bool(beat and beat.active)

    def bx(self, cycle):
        beat = self.by_cycle.get(cycle)
        return beat.bx if beat else 0

    def rise(self, cycle):
        return self.active(cycle) and not self.active(cycle - 1)


def lane_beats(beat):
    return [(link, word) for link, word in enumerate(beat.lanes) if word is not None]


def receive_side(side, beats, starts, configs, ready_cycle, end_cycle):
    """Window, flag and lane beats of one input group for every started event.

    Returns the SideEvent per start and the port cycles of lane beats that
    fall between event windows while the latest started event had the side
    enabled.
    """
    group = Group(beats)
    enable = f"rx_{side}_enable"
    events = []
    for start, config in zip(starts, configs):
        phase0 = start.phase0
        side_event = SideEvent(side, bool(config[enable]))
        events.append(side_event)
        if not side_event.enabled:
            continue

        # OPEN
        rise = next((cycle for cycle in range(phase0, phase0 + OPEN_LAST_PHASE + 1) if group.rise(cycle)), None)
        if rise is None:
            side_event.flagged, side_event.flag_cycle, side_event.reason = True, phase0 + OPEN_LAST_PHASE, "no rise"
            continue
        side_event.rise = rise
        if group.bx(rise) != start.bx:
            side_event.flagged, side_event.flag_cycle = True, rise
            side_event.reason = f"crossing number {group.bx(rise)} instead of {start.bx}"
            continue

        # CLOSE
        close = next((cycle for cycle in range(rise + 1, phase0 + CLOSE_PHASE) if not group.active(cycle)),
                     phase0 + CLOSE_PHASE)
        side_event.opened, side_event.close = True, close
        if close - rise < SHORT_CYCLES:
            side_event.flagged, side_event.flag_cycle = True, close
            side_event.reason = f"active for {close - rise} cycles"

    # LANE BEATS
    phase0s = [start.phase0 for start in starts]
    gaps = []
    for beat in beats:
        if beat.cycle < ready_cycle or beat.cycle > end_cycle:
            continue
        lanes = lane_beats(beat)
        if not lanes:
            continue
        index = latest_start(phase0s, beat.cycle)
        if index is None:
            continue
        side_event = events[index]
        if beat.cycle >= phase0s[index] + WINDOW_CYCLES:
            if side_event.enabled:
                gaps.extend(beat.cycle for _ in lanes)
            continue
        if not side_event.enabled:
            continue
        if side_event.opened and side_event.rise <= beat.cycle < side_event.close:
            side_event.objects.extend((beat.cycle, link, word) for link, word in lanes)
        else:
            side_event.idle.extend(beat.cycle for _ in lanes)
    return events, gaps


def latest_start(phase0s, cycle):
    index = bisect.bisect_right(phase0s, cycle) - 1
    return index if index >= 0 else None


# LINK HALO RULE
def link_halo_discard(placement, config):
    """A link object in the phi halo of an enabled side, discarded and counted in OUTSIDE."""
    core = config["core_phi_half"]
    return ((config["rx_minus_enable"] and placement.local_phi < -core)
            or (config["rx_plus_enable"] and placement.local_phi >= core))


# STORES
@dataclass
class StoreLog:
    """What the slot rule did in one class store of one event."""

    stored: list                                   # StoredObject in slot order
    full: list = field(default_factory=list)      # (port cycle, side) of exchange objects with no free slot
    lost: list = field(default_factory=list)      # (port cycle, side, slot) of exchange objects lost to a link object
    rejected: list = field(default_factory=list)  # (port cycle, side, reason) outside the region or in the core


def fill_store(capacity, link_items, side_items):
    """Apply the two-ended slot rule.

    link_items holds (port cycle, obj, placement) of stored link objects in
    arrival order, side_items (port cycle, side, obj, placement) of exchange
    objects to store. Link objects go first within a port cycle, then minus,
    then plus.
    """
    order = {"link": 0, "minus": 1, "plus": 2}
    writes = [(cycle, order["link"], "link", obj, placement) for cycle, obj, placement in link_items]
    writes += [(cycle, order[side], side, obj, placement) for cycle, side, obj, placement in side_items]
    writes.sort(key=lambda item: (item[0], item[1]))

    link_slots = []
    exchange = []         # exchange objects, the latest stored (lowest slot) last
    log = StoreLog([])
    for cycle, _rank, source, obj, placement in writes:
        if source == "link":
            if len(link_slots) >= capacity:
                raise ValueError("more link objects than the store holds")
            if len(link_slots) + len(exchange) == capacity:
                lost = exchange.pop()
                log.lost.append((cycle, lost.source, lost.slot))
            link_slots.append(StoredObject(len(link_slots), cycle, obj, placement))
            continue
        if len(link_slots) + len(exchange) < capacity:
            exchange.append(StoredObject(capacity - 1 - len(exchange), cycle, obj, placement, source))
        else:
            log.full.append((cycle, source))
    log.stored = link_slots + exchange[::-1]
    return log


def exchange_items(side_events, link, config):
    """Exchange objects of one class to store, and the rejected ones, from both sides of one event."""
    items, rejected = [], []
    for side_event in side_events:
        for cycle, lane, word in side_event.objects:
            if lane != link:
                continue
            obj = UNPACKERS[link](word)
            placement = place(obj.eta, obj.phi, config)
            if not placement.inside:
                rejected.append((cycle, side_event.side, "outside the region"))
            elif placement.core:
                rejected.append((cycle, side_event.side, "in the core"))
            else:
                items.append((cycle, side_event.side, obj, placement))
    return items, rejected


def store_event(link_events, side_events, config):
    """Stores of one event. Returns per class name the StoreLog, and per link the OUTSIDE cycles."""
    logs, outside = {}, []
    for link, link_event in enumerate(link_events):
        link_items, link_outside = [], []
        for cycle, word in link_event.objects:
            obj = UNPACKERS[link](word)
            placement = place(obj.eta, obj.phi, config)
            if placement.inside and not link_halo_discard(placement, config):
                link_items.append((cycle, obj, placement))
            else:
                link_outside.append(cycle)
        items, rejected = exchange_items(side_events, link, config)
        log = fill_store(CAPACITY[link], link_items, items)
        log.rejected = rejected
        logs[LINKS[link]] = log
        outside.append(link_outside)
    return logs, outside


# RING
def run_ring(traces, wiring, model=None):
    """Model results of instances joined by the exchange on one clock.

    traces maps an instance name to its Trace (without halo_in), and wiring
    maps it to {"minus": neighbour or None, "plus": neighbour or None}, the
    instance whose output group drives that input group. Every instance is
    run once for its halo_out, which does not depend on its inputs, and then
    again with the neighbours' beats applied as its halo_in in the same
    cycles. Returns the per-instance Results of the second run.
    """
    from .model import Model

    model = model or Model()
    sent = {name: model.run(trace).halo_out for name, trace in traces.items()}
    results = {}
    for name, trace in traces.items():
        halo_in = {side: list(sent[wiring[name][side]]) for side in SIDES
                   if wiring.get(name, {}).get(side) is not None}
        results[name] = model.run(replace(trace, halo_in=halo_in))
    return results


def ring_wiring(names):
    """Wiring of a closed ring with names in increasing phi, across phi = pi as well."""
    count = len(names)
    return {name: {"minus": names[(index - 1) % count], "plus": names[(index + 1) % count]}
            for index, name in enumerate(names)}


# HAZARDS
def capacity_hazards(event):
    reasons = []
    for name, log in event.stores.items():
        for cycle, side in log.full:
            reasons.append(f"{name} {side} object of cycle {cycle} found no free slot")
        for cycle, side, slot in log.lost:
            reasons.append(f"{name} {side} object in slot {slot} lost to a link object of cycle {cycle}")
    for name, count in event.capacity_drops.items():
        if count:
            reasons.append(f"{name} link dropped {count} object beats beyond the capacity")
    return reasons


def tied(distances, limit, exchanged, what):
    """Rows whose smallest dR2 below the limit is shared by two columns, one of them from the exchange."""
    reasons = []
    for row, values in enumerate(distances):
        meeting = [value for value in values if value < limit]
        if not meeting:
            continue
        best = min(meeting)
        columns = [column for column, value in enumerate(values) if value == best]
        if len(columns) > 1 and any(exchanged[column] for column in columns):
            reasons.append(f"{what} {row} ties at dR2 {int(best)} between positions {columns}")
    return reasons


def linking_hazards(event):
    from .linking import dr2_matrix, positions

    config = event.config
    tracks, hadronic, em, muons = (event.objects[name] for name in LINKS)
    track_position = positions(tracks)
    track_exchanged = [item.exchanged for item in tracks]
    reasons = tied(dr2_matrix(track_position, positions(hadronic)).tolist(), config["had_dr2_max"],
                   [item.exchanged for item in hadronic], "track")
    for name, objects, limit in (("EM cluster", em, "em_dr2_max"), ("muon", muons, "mu_dr2_max")):
        distances = dr2_matrix(positions(objects), track_position).tolist()
        reasons += tied(distances, config[limit], track_exchanged, name)

        # CLAIMS
        claims = {}
        for row, values in enumerate(distances):
            meeting = [(value, column) for column, value in enumerate(values) if value < config[limit]]
            if meeting:
                value, column = min(meeting)
                claims.setdefault(column, []).append((value, row))
        for track, claimants in claims.items():
            best = min(value for value, _row in claimants)
            rows = [row for value, row in claimants if value == best]
            if len(rows) > 1 and any(objects[row].exchanged for row in rows):
                reasons.append(f"{name}s {rows} tie at dR2 {int(best)} for track position {track}")
    return reasons


def depends_on_exchange(event, candidate):
    """Whether a built candidate took anything from an exchange object."""
    from .candidates import EM_INDEX, HAD_INDEX

    tracks, hadronic, em, muons = (event.objects[name] for name in LINKS)
    positions_of = {item.slot: position for position, item in enumerate(tracks)}
    if candidate.index < HAD_INDEX:
        link = event.links[positions_of[candidate.index]]
        return any(other is not None and objects[other].exchanged
                   for other, objects in ((link.had, hadronic), (link.em, em), (link.mu, muons)))
    record = next(item for item in event.neutrals if item["index"] == candidate.index)
    lanes = set(record["lanes"])
    if any(item.exchanged for item in tracks if item.slot in lanes):
        return True
    if candidate.index < EM_INDEX:
        position = next(index for index, item in enumerate(hadronic) if item.slot == candidate.index - HAD_INDEX)
        return any(link.had == position and tracks[track].exchanged for track, link in enumerate(event.links))
    position = next(index for index, item in enumerate(em) if item.slot == candidate.index - EM_INDEX)
    track = event.em_links[position]
    return track is not None and tracks[track].exchanged


def order_hazards(event):
    from .packer import output_fields

    reasons = []
    keys = {}
    for candidate in event.candidates:
        fields = output_fields(candidate, event.config)
        keys.setdefault((fields.pt, fields.pid), []).append(candidate)
    for (pt, pid), group in keys.items():
        if len(group) > 1 and any(depends_on_exchange(event, candidate) for candidate in group):
            reasons.append(f"candidates {[item.index for item in group]} tie at output pt {pt} with id {pid}")
    return reasons


def exchange_hazards(event):
    """Whether the exchange made this event depend on store capacity or on a tie, and why.

    Returns (hazard, reasons). A hazard is an exchange object discarded for
    want of a slot or lost to a link object, a link object beat dropped as
    beyond the capacity, a tie in dR squared in linking whose tied objects
    include one from the exchange, or two built candidates with the same
    output pt and id of which one took something from an exchange object.
    """
    reasons = capacity_hazards(event) + linking_hazards(event) + order_hazards(event)
    return bool(reasons), reasons
