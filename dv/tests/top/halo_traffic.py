from dataclasses import dataclass, field

from gpf_model.halo import HaloBeat

from . import stimulus as st

SIDES = ("minus", "plus")
ACTIVE_FIRST = 4  # the sender's active bit rises at its phase 4
ACTIVE_CYCLES = 40
SEND_DELAY = 4  # a link beat of the sender's phase d leaves at d + 4
FIRST_SEND = 1 + SEND_DELAY  # a header at phase 0, the first object at phase 1
LAST_SEND = 39 + SEND_DELAY
MISS_EVENTS = 3  # events started on misses after the traffic ends, before the lock drops


@dataclass
class Send:
    """One event of a neighbour's output group, placed in our cycles.

    phase0 is the neighbour's phase 0, so its active bit rises at phase0 + 4.
    lanes holds the words of each class and offsets their cycles after
    phase0, by default spread over the sender's phases 5 to 43. length cuts
    the active bit short, and the objects after the cut are never sent.
    """

    phase0: int
    bx: int
    lanes: list = field(default_factory=lambda: [[] for _ in st.LINKS])
    offsets: list | None = None
    length: int = ACTIVE_CYCLES

    @property
    def rise(self):
        return self.phase0 + ACTIVE_FIRST


def spread_offsets(rng, lanes, first=FIRST_SEND, last=LAST_SEND):
    """Send cycles after the sender's phase 0 for every lane, in increasing order."""
    offsets = []
    for words in lanes:
        room = list(range(first, last + 1))
        if len(words) > len(room):
            raise ValueError(f"{len(words)} objects do not fit one lane of one event")
        offsets.append(sorted(int(value) for value in rng.choice(room, size=len(words), replace=False)))
    return offsets


def group_beats(sends, rng=None):
    """HaloBeat list of one input group from the neighbour's events, in cycle order."""
    beats = {}
    for send in sends:
        offsets = send.offsets
        if offsets is None:
            offsets = spread_offsets(rng, send.lanes) if rng is not None else [
                list(range(FIRST_SEND, FIRST_SEND + len(words))) for words in send.lanes]
        cycles = range(send.rise, send.rise + send.length)
        for cycle in cycles:
            if cycle in beats:
                raise ValueError(f"two neighbour events share cycle {cycle}")
            beats[cycle] = [None] * len(st.LINKS)
        for lane, (words, times) in enumerate(zip(send.lanes, offsets)):
            for word, offset in zip(words, times):
                if send.phase0 + offset in beats:
                    beats[send.phase0 + offset][lane] = word
    return [HaloBeat(cycle, True, sends_bx(sends, cycle), tuple(lanes)) for cycle, lanes in sorted(beats.items())]


def sends_bx(sends, cycle):
    return next(send.bx for send in sends if send.rise <= cycle < send.rise + send.length)


# OBJECT PLACES

def halo_band(region, side):
    """Local phi range [low, high) of our phi halo on one side."""
    if side == "minus":
        return -region.core_phi_half - region.halo_phi, -region.core_phi_half
    return region.core_phi_half, region.core_phi_half + region.halo_phi


def local_place(rng, region, side, where):
    """Local (eta, phi) of a neighbour object: in our halo on that side, in our core, or outside our region."""
    eta_half = region.core_eta_half + region.halo_eta
    low, high = halo_band(region, side)
    if where == "halo":
        return int(rng.integers(-eta_half, eta_half)), int(rng.integers(low, high))
    if where == "core":
        edge = -region.core_phi_half if side == "minus" else region.core_phi_half - 8
        return int(rng.integers(-region.core_eta_half, region.core_eta_half)), int(rng.integers(edge, edge + 8))
    if where == "outside":
        eta = int(rng.integers(eta_half, eta_half + 40))
        return (eta if rng.random() < 0.5 else -eta - 1), int(rng.integers(low, high))
    raise ValueError(where)


def object_word(rng, link, eta, phi, pt=None):
    pt = int(rng.integers(1, 400)) if pt is None else pt
    if link == st.TRK:
        return st.track_word(pt, eta, phi, int(rng.integers(-60, 61)), int(rng.integers(-128, 128)),
                             int(rng.integers(0, 16)), int(rng.integers(0, 2)))
    if link == st.MU:
        return st.muon_word(pt, eta, phi, int(rng.integers(0, 2)), int(rng.integers(0, 16)),
                            int(rng.integers(0, 1 << 63)))
    return st.cluster_word(pt, eta, phi, int(rng.integers(0, 16)), int(rng.integers(0, 1 << 63)))


def neighbour_lanes(rng, region, side, counts, where="halo"):
    """Words of one neighbour event per lane, placed by where ("halo", "core", "outside" or a list per object)."""
    lanes = []
    for link, count in enumerate(counts):
        words = []
        for index in range(count):
            place = where[index % len(where)] if isinstance(where, list) else where
            eta, phi = local_place(rng, region, side, place)
            words.append(object_word(rng, link, region.global_eta(eta), region.global_phi(phi)))
        lanes.append(words)
    return lanes


# NEIGHBOURS OF A RUN

def phase0s_of(first_phase0, count):
    """Phase 0 of every started event of a run of count events (the first only becomes the lock candidate)
    and of the events started on misses after it."""
    return [first_phase0 + index * st.PERIOD for index in range(1, count + MISS_EVENTS)]


def neighbour_run(rng, region, side, first_phase0, count, first_bx, shift=0, counts=(6, 4, 3, 1), where="halo",
                  rises=None, lengths=None, skip=(), bxs=None):
    """Sends of a neighbour on the same crossings, its phase 0 shift cycles after ours.

    rises maps an event number to the receiver phase of its rise (overriding
    shift for that event), lengths to a shorter active bit, skip lists events
    the neighbour does not send and bxs maps an event number to another
    crossing number. The events started on misses are sent without objects.
    """
    sends = []
    for number, phase0 in enumerate(phase0s_of(first_phase0, count), start=1):
        if number in skip:
            continue
        offset = shift if rises is None or number not in rises else rises[number] - ACTIVE_FIRST
        bx = st.bx_advance(first_bx, number)
        if bxs and number in bxs:
            bx = bxs[number]
        lanes = neighbour_lanes(rng, region, side, counts, where) if number < count else [[] for _ in st.LINKS]
        length = (lengths or {}).get(number, ACTIVE_CYCLES)
        send = Send(phase0 + offset, bx, lanes, length=length)
        send.offsets = spread_offsets(rng, lanes)
        sends.append(send)
    return sends
