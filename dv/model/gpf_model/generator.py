from dataclasses import dataclass, field, replace

import numpy as np

from .formats import (CAPACITY, EM, EVENT_CYCLES, HAD, MU, TRK, Cluster, LinkHeader, Muon, Track, Vertex, bx_advance,
                      pack_link_header, pack_object)
from .region import wrap_phi
from .regs import RESET_CONFIG

SEEDS = {
    "pileup": 1101,
    "jets": 2203,
    "leptons": 3307,
    "occupancy": 4409,
    "edges": 5501,
    "wrap": 6607,
    "overflow": 7703,
    "empty": 8807,
    "mixed": 9901,
    "errors": 10103,
    "lags": 11113,
    "physics": 12109,
    "saturated": 13007,
    "taus": 14009,
}

GEOMETRY_KEYS = ("center_eta", "center_phi", "core_eta_half", "core_phi_half", "halo_eta", "halo_phi")
DEFAULT_GEOMETRY = {key: RESET_CONFIG[key] for key in GEOMETRY_KEYS}

Z0_SIGMA = 400            # 50 mm in 0.125 mm units
JET_RADIUS = 46           # about 0.2 rad in pi/720 units

# Physics events, distances in pi/720 units
PION_RADIUS = 16          # charged pions around the jet axis
DEPOSIT_SPREAD = 3        # a deposit lies within this distance of its track in eta and in phi
PHOTON_RADIUS = (45, 60)  # photons and neutral hadrons sit outside the pions but inside the PUPPI cone
NEUTRAL_RADIUS = (50, 65)
ISOLATION = 90            # leptons stay this far from every jet axis
JET_SEPARATION = 140
PION_EM_SHARE = (0.05, 0.35)
PION_HAD_SPREAD = 0.15

# Hadronic taus
TAU_KINDS = ("one_prong", "one_prong_photons", "three_prongs")
TAU_KIND_WEIGHTS = (0.35, 0.4, 0.25)
TAU_PRONG_RADIUS = 10         # prongs around the axis, so every pair stays inside the reset signal cone
TAU_PHOTON_RADIUS = (4, 18)   # photons around the charged hadron, clear of its own EM deposit
TAU_CLEARANCE = 100           # nothing else this near an isolated tau, R = 0.4 is 92
TAU_JET_RADIUS = (26, 80)     # hadrons of a jet around a tau, outside the signal cone
TAU_HADRON_SHARE = (0.6, 0.95)


@dataclass
class EventObjects:
    bx: int = 0
    tracks: list = field(default_factory=list)
    hadronic: list = field(default_factory=list)
    em: list = field(default_factory=list)
    muons: list = field(default_factory=list)
    vertex: Vertex | None = field(default_factory=lambda: Vertex(0))

    def link_objects(self, link):
        return (self.tracks, self.hadronic, self.em, self.muons)[link]


# LINK WORDS
def link_words(event, link):
    """Header word and object words of one link in one event, as a well-formed event sends them."""
    objects = event.link_objects(link)
    header = pack_link_header(LinkHeader(bx=event.bx, count=len(objects)))
    words = [pack_object(obj) for obj in objects]
    if link == MU:
        words = [pack_object(event.vertex if event.vertex is not None else Vertex(0))] + words
    return header, words


@dataclass
class Burst:
    """Beats of one link in one event, offsets in cycles from the header."""
    beats: list           # (offset, data, last, user)

    @classmethod
    def from_words(cls, header, words, gaps=None):
        offsets = np.arange(len(words) + 1)
        if gaps is not None:
            offsets = offsets + np.concatenate([[0], np.cumsum(gaps)])
        data = [header] + list(words)
        beats = [(int(offset), word, False, index == 0) for index, (offset, word) in enumerate(zip(offsets, data))]
        last = beats[-1]
        beats[-1] = (last[0], last[1], True, last[3])
        return cls(beats)

    def span(self):
        return self.beats[-1][0] + 1 if self.beats else 0


def burst(event, link, gaps=None):
    header, words = link_words(event, link)
    return Burst.from_words(header, words, gaps)


# ERROR BURSTS
def truncated_burst(event, link, kept_objects):
    """tlast after kept_objects object beats while the header still announces all of them."""
    header, words = link_words(event, link)
    return Burst.from_words(header, words[:kept_objects])


def overlong_burst(event, link, extra_objects, rng=None):
    rng = rng or np.random.default_rng(SEEDS["errors"])
    header, words = link_words(event, link)
    extras = [int(value) for value in rng.integers(0, 1 << 63, size=extra_objects, dtype=np.int64)]
    return Burst.from_words(header, words + extras)


def second_header_burst(event, link, after_objects, bx=None):
    """A second header after after_objects object beats, then the rest of the event."""
    header, words = link_words(event, link)
    second = pack_link_header(LinkHeader(bx=event.bx if bx is None else bx, count=len(words)))
    beats = [(0, header, False, True)]
    beats += [(1 + index, word, False, False) for index, word in enumerate(words[:after_objects])]
    beats.append((1 + after_objects, second, False, True))
    beats += [(2 + after_objects + index, word, False, False) for index, word in enumerate(words[after_objects:])]
    offset, data, _last, user = beats[-1]
    beats[-1] = (offset, data, True, user)
    return Burst(beats)


def unterminated_burst(event, link):
    header, words = link_words(event, link)
    placed = Burst.from_words(header, words)
    offset, data, _last, user = placed.beats[-1]
    placed.beats[-1] = (offset, data, False, user)
    return placed


# ASSEMBLY
def assemble(schedule, links=4):
    """Turn (cycle, link, Burst) placements into per-link beat lists as a Trace takes them."""
    beats = [[] for _ in range(links)]
    for cycle, link, placed in schedule:
        beats[link] += [(cycle + offset, data, last, user) for offset, data, last, user in placed.beats]
    for link_beats in beats:
        link_beats.sort(key=lambda beat: beat[0])
        cycles = [beat[0] for beat in link_beats]
        if len(set(cycles)) != len(cycles):
            raise ValueError("two beats of one link in one cycle")
    return beats


def stream(events, first_phase0, lags=None, bursts=None, spacing=EVENT_CYCLES):
    """Send events on the 48-cycle grid. lags[e][link] in 0..7, bursts[(e, link)] replaces a link's burst
    (None removes it). The earliest header of an event falls on the grid."""
    schedule = []
    for index, event in enumerate(events):
        phase0 = first_phase0 + index * spacing
        event_lags = list(lags[index]) if lags is not None else [0] * 4
        for link in range(4):
            placed = burst(event, link)
            if bursts is not None and (index, link) in bursts:
                placed = bursts[(index, link)]
            if placed is not None:
                schedule.append((phase0 + event_lags[link], link, placed))
    return assemble(schedule)


def random_lags(rng, count):
    """Per-event lags with at least one link at lag 0, so the grid is kept."""
    lags = rng.integers(0, 8, size=(count, 4))
    lags[np.arange(count), rng.integers(0, 4, size=count)] = 0
    return lags.tolist()


def bx_sequence(first_bx, count):
    values = [first_bx]
    for _ in range(count - 1):
        values.append(bx_advance(values[-1]))
    return values


# PHYSICS EVENTS
@dataclass
class Deposit:
    eta: int              # region-local
    phi: int
    pt: int
    quality: int
    mergeable: bool = False


@dataclass
class LocalEvent:
    """Objects of one physics event in region-local coordinates, filled up to the link capacities."""
    vertex_z0: int
    tracks: list = field(default_factory=list)      # (eta, phi, pt, z0, d0, quality, charge)
    hadronic: list = field(default_factory=list)    # Deposit
    em: list = field(default_factory=list)          # Deposit
    muons: list = field(default_factory=list)       # (eta, phi, pt, charge, quality)

    def room(self, kind):
        capacity = {"tracks": CAPACITY[TRK], "hadronic": CAPACITY[HAD], "em": CAPACITY[EM], "muons": CAPACITY[MU]}
        return capacity[kind] - len(getattr(self, kind))


# EVENT CONTENT
class Generator:

    def __init__(self, seed_name, geometry=None):
        self.rng = np.random.default_rng(SEEDS[seed_name])
        self.geometry = dict(DEFAULT_GEOMETRY if geometry is None else geometry)

    # coordinates
    def global_position(self, local_eta, local_phi):
        eta = int(np.clip(local_eta + self.geometry["center_eta"], -2048, 2047))
        return eta, wrap_phi(int(local_phi) + self.geometry["center_phi"])

    def region_half(self):
        geometry = self.geometry
        return (min(geometry["core_eta_half"] + geometry["halo_eta"], 512),
                min(geometry["core_phi_half"] + geometry["halo_phi"], 512))

    def uniform_position(self, spread=1.2):
        eta_half, phi_half = self.region_half()
        local_eta = int(self.rng.integers(-int(eta_half * spread), int(eta_half * spread) + 1))
        local_phi = int(self.rng.integers(-int(phi_half * spread), int(phi_half * spread) + 1))
        return self.global_position(local_eta, local_phi)

    def pt(self, mean=16):
        return min(int(self.rng.exponential(mean)) + 1, 0xFFFF)

    def track(self, eta, phi, pt, z0):
        return Track(pt=int(pt), eta=eta, phi=phi, z0=int(np.clip(z0, -2048, 2047)),
                     d0=int(self.rng.integers(-128, 128)), quality=int(self.rng.integers(0, 16)),
                     charge=int(self.rng.integers(0, 2)))

    def cluster(self, eta, phi, pt):
        return Cluster(pt=int(pt), eta=eta, phi=phi, quality=int(self.rng.integers(0, 16)))

    def muon(self, eta, phi, pt):
        return Muon(pt=int(pt), eta=eta, phi=phi, charge=int(self.rng.integers(0, 2)),
                    quality=int(self.rng.integers(0, 16)))

    # scenarios
    def pileup(self, bx=0, pileup_tracks=20, pv_tracks=6):
        vertex_z0 = int(np.clip(self.rng.normal(0, Z0_SIGMA), -2000, 2000))
        event = EventObjects(bx=bx, vertex=Vertex(vertex_z0))
        for _ in range(pv_tracks):
            event.tracks.append(self.track(*self.uniform_position(), self.pt(24), vertex_z0 + self.rng.integers(-6, 7)))
        for _ in range(pileup_tracks):
            event.tracks.append(self.track(*self.uniform_position(), self.pt(12), self.rng.normal(0, Z0_SIGMA)))
        for _ in range(int(self.rng.integers(0, 10))):
            event.hadronic.append(self.cluster(*self.uniform_position(), self.pt(40)))
        for _ in range(int(self.rng.integers(0, 6))):
            event.em.append(self.cluster(*self.uniform_position(), self.pt(20)))
        return self.clip(event)

    def jets(self, bx=0, jet_count=2):
        vertex_z0 = int(np.clip(self.rng.normal(0, Z0_SIGMA), -2000, 2000))
        event = EventObjects(bx=bx, vertex=Vertex(vertex_z0))
        core_eta, core_phi = self.geometry["core_eta_half"], self.geometry["core_phi_half"]
        for _ in range(jet_count):
            axis_eta = int(self.rng.integers(-core_eta, core_eta))
            axis_phi = int(self.rng.integers(-core_phi, core_phi))

            def near():
                radius = self.rng.uniform(0, JET_RADIUS)
                angle = self.rng.uniform(0, 2 * np.pi)
                return self.global_position(int(axis_eta + radius * np.cos(angle)),
                                            int(axis_phi + radius * np.sin(angle)))

            for _ in range(int(self.rng.integers(3, 9))):
                event.tracks.append(self.track(*near(), self.pt(60), vertex_z0 + self.rng.integers(-4, 5)))
            for _ in range(int(self.rng.integers(1, 4))):
                event.hadronic.append(self.cluster(*near(), self.pt(120)))
            for _ in range(int(self.rng.integers(0, 3))):
                event.em.append(self.cluster(*near(), self.pt(40)))
        return self.clip(event)

    def leptons(self, bx=0):
        vertex_z0 = int(np.clip(self.rng.normal(0, Z0_SIGMA), -2000, 2000))
        event = EventObjects(bx=bx, vertex=Vertex(vertex_z0))
        core_eta, core_phi = self.geometry["core_eta_half"], self.geometry["core_phi_half"]
        for kind in ("electron", "muon"):
            eta, phi = self.global_position(int(self.rng.integers(-core_eta, core_eta)),
                                            int(self.rng.integers(-core_phi, core_phi)))
            pt = int(self.rng.integers(80, 400))
            event.tracks.append(self.track(eta, phi, pt, vertex_z0 + self.rng.integers(-2, 3)))
            if kind == "electron":
                event.em.append(Cluster(pt=pt + int(self.rng.integers(-8, 9)), eta=eta, phi=phi, quality=12))
            else:
                event.muons.append(Muon(pt=pt, eta=eta, phi=phi, charge=event.tracks[-1].charge, quality=12))
        return event

    def full_occupancy(self, bx=0):
        vertex_z0 = int(np.clip(self.rng.normal(0, Z0_SIGMA), -2000, 2000))
        event = EventObjects(bx=bx, vertex=Vertex(vertex_z0))
        event.tracks = [self.track(*self.uniform_position(0.9), self.pt(30), vertex_z0 + self.rng.integers(-3, 4))
                        for _ in range(CAPACITY[TRK])]
        event.hadronic = [self.cluster(*self.uniform_position(0.9), self.pt(40)) for _ in range(CAPACITY[HAD])]
        event.em = [self.cluster(*self.uniform_position(0.9), self.pt(20)) for _ in range(CAPACITY[EM])]
        event.muons = [self.muon(*self.uniform_position(0.9), self.pt(80)) for _ in range(CAPACITY[MU])]
        return event

    def edge_positions(self):
        """Local positions on and next to every core and halo edge, and the region corners."""
        core_eta, core_phi = self.geometry["core_eta_half"], self.geometry["core_phi_half"]
        eta_half = core_eta + self.geometry["halo_eta"]
        phi_half = core_phi + self.geometry["halo_phi"]
        etas = [-eta_half - 1, -eta_half, -core_eta - 1, -core_eta, 0, core_eta - 1, core_eta, eta_half - 1, eta_half]
        phis = [-phi_half - 1, -phi_half, -core_phi - 1, -core_phi, 0, core_phi - 1, core_phi, phi_half - 1, phi_half]
        positions = [(eta, 0) for eta in etas] + [(0, phi) for phi in phis]
        positions += [(eta, phi) for eta in (etas[1], etas[-2]) for phi in (phis[1], phis[-2])]
        return positions

    def edges(self, bx=0):
        """One event per group of 32 edge positions, as tracks, clusters and muons, all from the PV."""
        events = []
        positions = self.edge_positions()
        for first in range(0, len(positions), CAPACITY[TRK]):
            event = EventObjects(bx=bx, vertex=Vertex(0))
            for local_eta, local_phi in positions[first:first + CAPACITY[TRK]]:
                eta, phi = self.global_position(local_eta, local_phi)
                event.tracks.append(Track(pt=int(self.rng.integers(40, 400)), eta=eta, phi=phi, z0=0,
                                          charge=int(self.rng.integers(0, 2))))
            for local_eta, local_phi in positions[first:first + CAPACITY[HAD]]:
                event.hadronic.append(self.cluster(*self.global_position(local_eta, local_phi), 100))
            for local_eta, local_phi in positions[first:first + CAPACITY[EM]]:
                event.em.append(self.cluster(*self.global_position(local_eta, local_phi), 50))
            for local_eta, local_phi in positions[first:first + CAPACITY[MU]]:
                event.muons.append(self.muon(*self.global_position(local_eta, local_phi), 200))
            events.append(event)
            bx = bx_advance(bx)
        return events

    def across_wrap(self, bx=0):
        """Tracks on both sides of phi = +-720 around the region centre, which should sit near the wrap."""
        event = EventObjects(bx=bx, vertex=Vertex(0))
        center_phi = self.geometry["center_phi"]
        for local_phi in range(-120, 121, 8):
            eta, phi = self.global_position(0, local_phi)
            event.tracks.append(Track(pt=100, eta=eta, phi=phi, z0=0, charge=1))
        event.tracks = event.tracks[:CAPACITY[TRK]]
        if not any(abs(track.phi - center_phi) >= 720 for track in event.tracks):
            raise ValueError("the region centre is too far from the phi wrap for this event")
        return event

    def pt_overflow(self, bx=0):
        event = self.pileup(bx, pileup_tracks=4, pv_tracks=4)
        event.tracks = [replace(track, pt=0xFFFF) if index % 2 == 0 else track
                        for index, track in enumerate(event.tracks)]
        event.hadronic = [replace(cluster, pt=0xFFFF) for cluster in event.hadronic]
        return event

    def empty(self, bx=0):
        return EventObjects(bx=bx, vertex=Vertex(0))

    def mixed(self, first_bx, count):
        """A run of mixed events with consecutive crossing numbers."""
        makers = (self.pileup, self.jets, self.leptons, self.full_occupancy, self.empty, self.pt_overflow)
        weights = np.array([4, 3, 2, 1, 1, 1], dtype=float)
        choices = self.rng.choice(len(makers), size=count, p=weights / weights.sum())
        return [makers[choice](bx) for choice, bx in zip(choices, bx_sequence(first_bx, count))]

    # physics events: local geometry
    def inside(self, eta, phi):
        eta_half, phi_half = self.region_half()
        return -eta_half <= eta < eta_half and -phi_half <= phi < phi_half

    def in_core(self, eta, phi):
        core_eta, core_phi = self.geometry["core_eta_half"], self.geometry["core_phi_half"]
        return -core_eta <= eta < core_eta and -core_phi <= phi < core_phi

    def clamp_inside(self, eta, phi):
        eta_half, phi_half = self.region_half()
        return int(np.clip(eta, -eta_half, eta_half - 1)), int(np.clip(phi, -phi_half, phi_half - 1))

    def ring_point(self, center, low, high, core=True, tries=40):
        """A point at a distance in [low, high] from center, in the core when asked and possible."""
        for _ in range(tries):
            radius = self.rng.uniform(low, high)
            angle = self.rng.uniform(0, 2 * np.pi)
            eta = int(round(center[0] + radius * np.cos(angle)))
            phi = int(round(center[1] + radius * np.sin(angle)))
            if self.in_core(eta, phi) if core else self.inside(eta, phi):
                return eta, phi
        return self.clamp_inside(eta, phi)

    def core_point(self, margin=0):
        core_eta, core_phi = self.geometry["core_eta_half"], self.geometry["core_phi_half"]
        return (int(self.rng.integers(-core_eta + margin, core_eta - margin)),
                int(self.rng.integers(-core_phi + margin, core_phi - margin)))

    def region_point(self):
        eta_half, phi_half = self.region_half()
        return int(self.rng.integers(-eta_half, eta_half)), int(self.rng.integers(-phi_half, phi_half))

    def jet_axes(self, count):
        core_eta, core_phi = self.geometry["core_eta_half"], self.geometry["core_phi_half"]
        margin_eta, margin_phi = min(40, core_eta // 3), min(30, core_phi // 3)
        axes = []
        for _ in range(count):
            for _ in range(40):
                axis = (int(self.rng.integers(-core_eta + margin_eta, core_eta - margin_eta)),
                        int(self.rng.integers(-core_phi + margin_phi, core_phi - margin_phi)))
                if all(np.hypot(axis[0] - a[0], axis[1] - a[1]) >= JET_SEPARATION for a in axes):
                    break
            axes.append(axis)
        return axes

    def isolated_point(self, axes):
        for _ in range(60):
            point = self.core_point(margin=4)
            if all(np.hypot(point[0] - a[0], point[1] - a[1]) >= ISOLATION for a in axes):
                return point
        return point

    def near(self, point, spread=DEPOSIT_SPREAD):
        offset = self.rng.integers(-spread, spread + 1, size=2)
        return self.clamp_inside(point[0] + int(offset[0]), point[1] + int(offset[1]))

    # objects
    def add_track(self, event, point, pt, z0, charge=None):
        if event.room("tracks") <= 0:
            return False
        charge = int(self.rng.integers(0, 2)) if charge is None else charge
        event.tracks.append((point[0], point[1], int(np.clip(pt, 1, 0xFFFF)), int(np.clip(z0, -2048, 2047)),
                             int(self.rng.integers(-128, 128)), int(self.rng.integers(0, 16)), charge))
        return True

    def add_deposit(self, event, kind, point, pt, quality, mergeable=False):
        """Own slot when there is room, else merged into the nearest mergeable deposit, else lost."""
        deposits = getattr(event, kind)
        pt = int(np.clip(pt, 1, 0xFFFF))
        if event.room(kind) > 0:
            deposits.append(Deposit(point[0], point[1], pt, quality, mergeable))
            return
        targets = [deposit for deposit in deposits if deposit.mergeable]
        if targets:
            nearest = min(targets, key=lambda d: (d.eta - point[0]) ** 2 + (d.phi - point[1]) ** 2)
            nearest.pt = min(nearest.pt + pt, 0xFFFF)

    def charged_pion(self, event, axis, vertex_z0):
        point = self.ring_point(axis, 0, PION_RADIUS)
        pt = int(self.rng.exponential(40)) + 8
        if not self.add_track(event, point, pt, vertex_z0 + int(self.rng.integers(-4, 5))):
            return
        em_share = self.rng.uniform(*PION_EM_SHARE)
        had_share = float(np.clip(self.rng.normal(1 - em_share, PION_HAD_SPREAD), 0.2, 1.4))
        self.add_deposit(event, "em", self.near(point), round(pt * em_share), int(self.rng.integers(0, 8)), True)
        self.add_deposit(event, "hadronic", self.near(point), round(pt * had_share), int(self.rng.integers(0, 16)),
                         True)

    def electron(self, event, point, vertex_z0):
        pt = int(self.rng.integers(80, 600))
        if not self.add_track(event, point, pt, vertex_z0 + int(self.rng.integers(-2, 3))):
            return
        em_pt = round(pt * (1 + self.rng.normal(0, 0.05)))
        self.add_deposit(event, "em", self.near(point, 2), em_pt, int(self.rng.integers(10, 16)))

    def muon_pair(self, event, point, vertex_z0):
        pt = int(self.rng.integers(40, 800))
        charge = int(self.rng.integers(0, 2))
        if event.room("muons") <= 0 or not self.add_track(event, point, pt, vertex_z0 + int(self.rng.integers(-2, 3)),
                                                          charge):
            return
        self.add_muon(event, self.near(point), round(pt * (1 + self.rng.normal(0, 0.05))), charge)

    def add_muon(self, event, point, pt, charge=None):
        if event.room("muons") > 0:
            charge = int(self.rng.integers(0, 2)) if charge is None else charge
            event.muons.append((point[0], point[1], int(np.clip(pt, 1, 0xFFFF)), charge,
                                int(self.rng.integers(8, 16))))

    def photon(self, event, axis):
        self.add_deposit(event, "em", self.ring_point(axis, *PHOTON_RADIUS), int(self.rng.exponential(60)) + 16,
                         int(self.rng.integers(0, 16)))

    def neutral_hadron(self, event, axis):
        self.add_deposit(event, "hadronic", self.ring_point(axis, *NEUTRAL_RADIUS),
                         int(self.rng.exponential(150)) + 40, int(self.rng.integers(0, 16)))

    def pileup_vertices(self, count, vertex_z0):
        return [int(np.clip(self.rng.normal(0, Z0_SIGMA), -2000, 2000)) for _ in range(count)]

    def pileup_track(self, event, vertices):
        z0 = vertices[int(self.rng.integers(0, len(vertices)))] + int(self.rng.integers(-4, 5))
        self.add_track(event, self.region_point(), int(self.rng.exponential(12)) + 1, z0)

    def pileup_deposit(self, event, kind):
        self.add_deposit(event, kind, self.region_point(), int(self.rng.exponential(16)) + 1,
                         int(self.rng.integers(0, 16)))

    # events
    def physics(self, bx=0, full=False):
        """One physics event. full fills every slot of every link: 32 tracks, 24, 16 and 4 clusters and muons."""
        vertex_z0 = int(np.clip(self.rng.normal(0, Z0_SIGMA), -2000, 2000))
        event = LocalEvent(vertex_z0)
        vertices = self.pileup_vertices(int(self.rng.integers(2, 6)), vertex_z0)
        if full:
            axes = self.jet_axes(2)
            electrons, muons = int(self.rng.integers(1, 3)), int(self.rng.integers(1, 3))
            pileup = int(self.rng.integers(6, 10))
            photons, neutrals = int(self.rng.integers(3, 5)), int(self.rng.integers(3, 5))
            pions = CAPACITY[TRK] - electrons - muons - pileup
        else:
            axes = self.jet_axes(int(self.rng.integers(0, 4)))
            electrons, muons = int(self.rng.integers(0, 2)), int(self.rng.integers(0, 2))
            pileup = int(self.rng.integers(2, 16))
            photons = int(self.rng.integers(0, 2 * len(axes) + 1))
            neutrals = int(self.rng.integers(0, 2 * len(axes) + 1))
            pions = int(self.rng.integers(3, 10)) * len(axes)

        # leptons, photons and neutral hadrons take their own slots first
        for _ in range(electrons):
            self.electron(event, self.isolated_point(axes), vertex_z0)
        for _ in range(muons):
            self.muon_pair(event, self.isolated_point(axes), vertex_z0)
        for number in range(photons if axes else 0):
            self.photon(event, axes[number % len(axes)])
        for number in range(neutrals if axes else 0):
            self.neutral_hadron(event, axes[number % len(axes)])

        # jets
        for number in range(pions if axes else 0):
            self.charged_pion(event, axes[number % len(axes)], vertex_z0)

        # pile-up
        for _ in range(pileup):
            self.pileup_track(event, vertices)
        extra = (0, 0) if full else (int(self.rng.integers(0, 4)), int(self.rng.integers(0, 3)))
        for kind, count in zip(("hadronic", "em"), extra):
            for _ in range(count):
                self.pileup_deposit(event, kind)
        if full:
            while event.room("tracks") > 0:
                self.pileup_track(event, vertices)
            for kind in ("hadronic", "em"):
                while event.room(kind) > 0:
                    self.pileup_deposit(event, kind)
            while event.room("muons") > 0:
                self.add_muon(event, self.region_point(), int(self.rng.exponential(80)) + 8)
        return self.to_objects(event, bx)

    # hadronic taus
    def tau_hadron(self, event, point, pt, vertex_z0, charge):
        """A charged hadron from the PV with a small EM deposit and a hadronic deposit below its track pt."""
        if not self.add_track(event, point, pt, vertex_z0 + int(self.rng.integers(-3, 4)), charge):
            return
        em_pt = round(pt * self.rng.uniform(*PION_EM_SHARE))
        self.add_deposit(event, "em", self.near(point, 1), em_pt, int(self.rng.integers(0, 8)), True)
        had_pt = round(max(1, pt - em_pt) * self.rng.uniform(*TAU_HADRON_SHARE))
        self.add_deposit(event, "hadronic", self.near(point, 1), had_pt, int(self.rng.integers(0, 16)), True)

    def tau_decay(self, event, axis, kind, vertex_z0):
        """One hadronic tau decay of the given kind around axis, in region-local units."""
        if kind == "three_prongs":
            sign = int(self.rng.integers(0, 2))
            charges = [sign, sign, 1 - sign]
            for charge in charges:
                pt = int(self.rng.exponential(80)) + 48
                self.tau_hadron(event, self.ring_point(axis, 0, TAU_PRONG_RADIUS), pt, vertex_z0, charge)
            return

        point = self.ring_point(axis, 0, 3)
        pt = int(self.rng.exponential(160)) + 60
        self.tau_hadron(event, point, pt, vertex_z0, int(self.rng.integers(0, 2)))
        if kind == "one_prong_photons":
            for _ in range(int(self.rng.integers(1, 3))):
                photon_pt = round(pt * self.rng.uniform(0.3, 2.5))
                self.add_deposit(event, "em", self.ring_point(point, *TAU_PHOTON_RADIUS), photon_pt,
                                 int(self.rng.integers(0, 8)))

    def tau_surroundings(self, event, axis, vertex_z0):
        """Collimated hadrons of a jet around a tau, in its isolation cone."""
        for _ in range(int(self.rng.integers(2, 6))):
            pt = int(self.rng.exponential(50)) + 8
            self.tau_hadron(event, self.ring_point(axis, *TAU_JET_RADIUS), pt, vertex_z0,
                            int(self.rng.integers(0, 2)))
        for _ in range(int(self.rng.integers(0, 3))):
            self.neutral_hadron(event, axis)
        for _ in range(int(self.rng.integers(0, 3))):
            self.add_deposit(event, "em", self.ring_point(axis, *TAU_JET_RADIUS), int(self.rng.exponential(40)) + 8,
                             int(self.rng.integers(0, 8)))

    def tau_axes(self, isolated):
        """One axis in the core per tau, far enough apart for the isolated ones to stay clear."""
        core_eta, core_phi = self.geometry["core_eta_half"], self.geometry["core_phi_half"]
        margin_eta, margin_phi = min(24, core_eta // 4), min(24, core_phi // 4)
        axes = []
        for alone in isolated:
            reach = TAU_PRONG_RADIUS + TAU_PHOTON_RADIUS[1] if alone else TAU_JET_RADIUS[1]
            for _ in range(60):
                axis = (int(self.rng.integers(-core_eta + margin_eta, core_eta - margin_eta)),
                        int(self.rng.integers(-core_phi + margin_phi, core_phi - margin_phi)))
                if all(np.hypot(axis[0] - other[0], axis[1] - other[1]) >= TAU_CLEARANCE + max(reach, other_reach)
                       for other, other_reach in axes):
                    axes.append((axis, reach))
                    break
        return [axis for axis, _reach in axes]

    def away_from(self, axes, tries=40):
        """A region point at least TAU_CLEARANCE from every axis, or None."""
        for _ in range(tries):
            point = self.region_point()
            if all(np.hypot(point[0] - axis[0], point[1] - axis[1]) >= TAU_CLEARANCE for axis in axes):
                return point
        return None

    def taus(self, bx=0, count=None, kinds=None, isolated=None):
        """An event of hadronic tau decays with some pile-up.

        count taus (1 to 3 when None), each of a kind from TAU_KINDS, isolated
        or inside a jet. An isolated tau has no other object within
        TAU_CLEARANCE of its axis. Taus that do not fit in the core are left out.
        """
        vertex_z0 = int(np.clip(self.rng.normal(0, Z0_SIGMA), -2000, 2000))
        event = LocalEvent(vertex_z0)
        count = int(self.rng.integers(1, 4)) if count is None else count
        if kinds is None:
            kinds = [TAU_KINDS[int(self.rng.choice(len(TAU_KINDS), p=TAU_KIND_WEIGHTS))] for _ in range(count)]
        if isolated is None:
            isolated = [bool(self.rng.integers(0, 2)) for _ in range(count)]
        axes = self.tau_axes(isolated)
        quiet = [axis for axis, alone in zip(axes, isolated) if alone]

        # decays, then the jets around the taus that are not isolated
        for axis, kind in zip(axes, kinds):
            self.tau_decay(event, axis, kind, vertex_z0)
        for axis, alone in zip(axes, isolated):
            if not alone:
                self.tau_surroundings(event, axis, vertex_z0)

        # pile-up, clear of the isolated taus
        vertices = self.pileup_vertices(int(self.rng.integers(2, 6)), vertex_z0)
        for _ in range(int(self.rng.integers(2, 10))):
            point = self.away_from(quiet)
            if point is not None:
                z0 = vertices[int(self.rng.integers(0, len(vertices)))] + int(self.rng.integers(-4, 5))
                self.add_track(event, point, int(self.rng.exponential(12)) + 1, z0)
        for kind in ("hadronic", "em"):
            for _ in range(int(self.rng.integers(0, 3))):
                point = self.away_from(quiet)
                if point is not None:
                    self.add_deposit(event, kind, point, int(self.rng.exponential(16)) + 1,
                                     int(self.rng.integers(0, 16)))
        return self.to_objects(event, bx)

    def tau_run(self, first_bx, count):
        return [self.taus(bx) for bx in bx_sequence(first_bx, count)]

    def physics_full(self, bx=0):
        return self.physics(bx, full=True)

    def physics_run(self, first_bx, count, full=False):
        return [self.physics(bx, full) for bx in bx_sequence(first_bx, count)]

    def to_objects(self, event, bx):
        """Global link objects in a shuffled slot order, so that no class always sits in the same slots."""
        objects = EventObjects(bx=bx, vertex=Vertex(event.vertex_z0))
        for eta, phi, pt, z0, d0, quality, charge in event.tracks:
            objects.tracks.append(Track(pt=pt, z0=z0, d0=d0, quality=quality, charge=charge,
                                        **self.position(eta, phi)))
        for kind in ("hadronic", "em"):
            getattr(objects, kind).extend(
                Cluster(pt=deposit.pt, quality=deposit.quality, **self.position(deposit.eta, deposit.phi))
                for deposit in getattr(event, kind))
        for eta, phi, pt, charge, quality in event.muons:
            objects.muons.append(Muon(pt=pt, charge=charge, quality=quality, **self.position(eta, phi)))
        for kind in ("tracks", "hadronic", "em", "muons"):
            items = getattr(objects, kind)
            setattr(objects, kind, [items[index] for index in self.rng.permutation(len(items))])
        return objects

    def position(self, local_eta, local_phi):
        eta, phi = self.global_position(local_eta, local_phi)
        return {"eta": eta, "phi": phi}

    @staticmethod
    def clip(event):
        event.tracks = event.tracks[:CAPACITY[TRK]]
        event.hadronic = event.hadronic[:CAPACITY[HAD]]
        event.em = event.em[:CAPACITY[EM]]
        event.muons = event.muons[:CAPACITY[MU]]
        return event
