import random
import sys
from collections import Counter
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, Timer

from common.fields import CFG, CLUSTER, DESC, HAD_LINK, SLOT, TRACK, cfg_default, pack_lanes
from common.runner import run_cocotb, start_clock, watchdog

MODEL_DIR = Path(__file__).resolve().parents[2] / "model"
if str(MODEL_DIR) not in sys.path:
    sys.path.insert(0, str(MODEL_DIR))

from gpf_model.linking import dr2_matrix, nearest  # noqa: E402

# Schedule in event cycles
CADENCE = 48
LINK_DELAY = 28  # track slot s enters in 66 + s, its link leaves in 94 + s
READ_BEFORE = 1  # read side held from one cycle before slot 0
READ_AFTER = 31  # to slot 31

NUM_TRACKS = 32
NUM_HAD = 24
LOCAL_MIN, LOCAL_MAX = -512, 511
DEFAULT_LIMIT = 2101
LIMIT_MAX = 0xFFFF

# Verilator sees a clock edge at time zero with random initial values, before
# reset is held. The state starts at all ones instead, which reset must clear.
TIME_ZERO_PLUSARGS = ["+verilator+rand+reset+1"]


def representations(value):
    """Every (a, b) with a * a + b * b == value, signs included."""
    points = []
    for a in range(-int(value**0.5) - 1, int(value**0.5) + 2):
        rest = value - a * a
        if rest < 0:
            continue
        b = int(round(rest**0.5))
        if b * b == rest:
            points += [(a, b)] if b == 0 else [(a, b), (a, -b)]
    return sorted(set(points))


def below(limit):
    """Largest dR2 under limit that two integer positions can have."""
    value = limit - 1
    while value > 0 and not representations(value):
        value -= 1
    return value


def above(limit):
    value = limit + 1
    while not representations(value):
        value += 1
    return value


# EVENTS

@dataclass
class Event:
    name: str
    tracks: list  # 32 entries, dict or None
    clusters: list  # 24 entries, dict or None
    commit: bool = False  # token in desc_i
    shadow_limit: int | None = None  # had_dr2_max in cfg_i at slot 0 of a token event
    gap: int = 1  # cadences since the previous event
    commit_now_limit: int | None = None  # commit_now_i in the idle gap before the event, with this shadow
    junk_empty: bool = True  # empty cluster entries carry random fields instead of zero
    limit: int = 0  # active limit, filled by plan()
    links: list = field(default_factory=list)  # expected cluster slot or None per track slot


class Stimulus:
    def __init__(self, seed):
        self.rng = random.Random(seed)

    def coordinate(self, value):
        return max(LOCAL_MIN, min(LOCAL_MAX, int(value)))

    def track(self, eta, phi, core=None):
        rng = self.rng
        return {
            "charge": rng.getrandbits(1),
            "quality": rng.getrandbits(4),
            "d0": rng.randrange(-128, 128),
            "z0": rng.randrange(-2048, 2048),
            "core": rng.getrandbits(1) if core is None else core,
            "phi": self.coordinate(phi),
            "eta": self.coordinate(eta),
            "pt": rng.getrandbits(16),
        }

    def cluster(self, eta, phi, core=None):
        rng = self.rng
        return {
            "quality": rng.getrandbits(4),
            "core": rng.getrandbits(1) if core is None else core,
            "phi": self.coordinate(phi),
            "eta": self.coordinate(eta),
            "pt": rng.getrandbits(16),
        }

    def junk_track(self):
        return self.track(self.rng.randrange(LOCAL_MIN, LOCAL_MAX + 1), self.rng.randrange(LOCAL_MIN, LOCAL_MAX + 1))

    def junk_cluster(self):
        return self.cluster(self.rng.randrange(LOCAL_MIN, LOCAL_MAX + 1), self.rng.randrange(LOCAL_MIN, LOCAL_MAX + 1))

    @staticmethod
    def fill(items, size):
        return list(items) + [None] * (size - len(items))

    def scatter(self, placed, size):
        """Put (wanted slot or None, item) pairs into a list of size, free items in random free slots."""
        slots = [None] * size
        free = list(range(size))
        for slot, item in placed:
            if slot is not None:
                slots[slot] = item
                free.remove(slot)
        self.rng.shuffle(free)
        for slot, item in placed:
            if slot is None:
                slots[free.pop()] = item
        return slots

    # directed cases

    def ties(self):
        """Each track has its nearest clusters at one dR2 in several slots, the lowest slot must win."""
        centers = [(eta, phi) for eta in (-400, -200, 0, 200, 400) for phi in (-400, 0, 400)]
        self.rng.shuffle(centers)
        tracks, placed = [], []
        for eta, phi in centers[:7]:
            radius = self.rng.choice([1, 25, 50, 65, 325, 1105])
            for d_eta, d_phi in self.rng.sample(representations(radius), 3):
                placed.append((None, self.cluster(eta + d_eta, phi + d_phi)))
            tracks.append(self.track(eta, phi))

        # Two tracks on one cluster, and a track halfway between two clusters
        tracks += [self.track(*centers[7]), self.track(*centers[7])]
        placed.append((None, self.cluster(*centers[7])))
        eta, phi = centers[8]
        tracks.append(self.track(eta, phi))
        placed += [(None, self.cluster(eta - 30, phi)), (None, self.cluster(eta + 30, phi))]
        return Event("ties", self.fill(tracks, NUM_TRACKS), self.scatter(placed, NUM_HAD))

    def limit_edge(self, limit, commit):
        """dR2 one step under, exactly at and just over the limit, each for its own track."""
        centers = [(eta, phi) for eta in (-420, -140, 140, 420) for phi in (-420, -140, 140, 420)]
        self.rng.shuffle(centers)
        tracks, placed = [], []
        cases = [below(limit), above(limit)]
        if representations(limit):
            cases += [limit, limit]
        for value, (eta, phi) in zip(cases, centers):
            d_eta, d_phi = self.rng.choice(representations(value))
            tracks.append(self.track(eta, phi))
            placed.append((None, self.cluster(eta + d_eta, phi + d_phi)))
        # at the limit and one under for the same track, in either slot order
        if representations(limit):
            eta, phi = centers[len(cases)]
            inner = self.cluster(*np.add((eta, phi), self.rng.choice(representations(below(limit)))))
            outer = self.cluster(*np.add((eta, phi), self.rng.choice(representations(limit))))
            tracks.append(self.track(eta, phi))
            placed += [(None, outer), (None, inner)]
        tracks = self.rng.sample(tracks, len(tracks))
        return Event(f"limit_edge_{limit}", self.fill(tracks, NUM_TRACKS), self.scatter(placed, NUM_HAD),
                     commit=commit, shadow_limit=limit if commit else None)

    def wide_distances(self):
        """dR2 past 16 bits must not wrap into range, up to opposite corners of the local range."""
        tracks, clusters = [], []
        pairs = [((-512, -512), (511, 511)), ((-512, 511), (511, -512)), ((0, 0), (256, 1)),
                 ((-300, 100), (-44, 99)), ((400, -512), (400, 511)), ((-512, 0), (511, 0))]
        for track_position, cluster_position in pairs:
            tracks.append(self.track(*track_position))
            clusters.append(self.cluster(*cluster_position))
        largest = below(LIMIT_MAX)
        d_eta, d_phi = representations(largest)[0]
        tracks.append(self.track(-200, -200))
        clusters.append(self.cluster(-200 + d_eta, -200 + d_phi))
        return Event("wide_distances", self.fill(tracks, NUM_TRACKS), self.fill(clusters, NUM_HAD), commit=True,
                     shadow_limit=LIMIT_MAX)

    def one_distance(self):
        """All 24 clusters on one circle around a track, or all on one spot."""
        points = self.rng.sample(representations(1105), NUM_HAD)
        clusters = [self.cluster(10 + d_eta, -20 + d_phi) for d_eta, d_phi in points]
        tracks = [self.track(10, -20), self.track(11, -20), self.track(10, -19), self.track(-23, -20)]
        return Event("one_distance", self.fill(tracks, NUM_TRACKS), clusters)

    def one_spot(self, holes):
        spot = (self.rng.randrange(-300, 300), self.rng.randrange(-300, 300))
        clusters = [self.cluster(*spot) for _ in range(NUM_HAD)]
        for slot in holes:
            clusters[slot] = None
        tracks = [self.track(spot[0] + self.rng.randrange(-40, 41), spot[1] + self.rng.randrange(-40, 41))
                  for _ in range(NUM_TRACKS)]
        return Event(f"one_spot_holes_{len(holes)}", tracks, clusters)

    def halo(self):
        """Halo tracks and clusters (core bit low) and objects at the ends of the local range."""
        positions = [(-244, 0), (243, 10), (0, -152), (5, 151), (-200, -120), (200, 120), (-512, -512),
                     (511, 511), (-512, 511), (511, -512)]
        tracks, clusters = [], []
        for eta, phi in positions:
            tracks.append(self.track(eta, phi, core=0))
            clusters.append(self.cluster(eta + self.rng.randrange(-20, 21), phi + self.rng.randrange(-20, 21),
                                         core=0))
        for eta, phi in positions[:6]:
            tracks.append(self.track(eta + self.rng.randrange(-30, 31), phi, core=1))
        return Event("halo", self.fill(tracks, NUM_TRACKS), self.fill(clusters, NUM_HAD))

    def empty_clusters(self, junk):
        tracks = [self.track(0, 0)] + [self.track(self.rng.randrange(-60, 61), self.rng.randrange(-60, 61))
                                       for _ in range(NUM_TRACKS - 1)]
        return Event("empty_clusters_" + ("junk" if junk else "zero"), tracks, [None] * NUM_HAD, junk_empty=junk)

    def empty_tracks(self):
        clusters = [self.cluster(self.rng.randrange(-60, 61), self.rng.randrange(-60, 61)) for _ in range(NUM_HAD)]
        return Event("empty_tracks", [None] * NUM_TRACKS, clusters)

    def shifted_sets(self, count):
        """The same tracks with a new cluster set in each event, back to back."""
        tracks = [self.track(self.rng.randrange(-300, 301), self.rng.randrange(-300, 301)) for _ in range(28)]
        events = []
        for number in range(count):
            clusters = []
            for track in self.rng.sample(tracks, NUM_HAD - 4 * number):
                clusters.append(self.cluster(track["eta"] + self.rng.randrange(-40, 41),
                                             track["phi"] + self.rng.randrange(-40, 41)))
            events.append(Event(f"shifted_set_{number}", self.fill(tracks, NUM_TRACKS),
                                self.fill(clusters, NUM_HAD), junk_empty=False))
        return events

    def limit_sensitive(self, name, **kwargs):
        """Pairs spread from dR2 0 to about 4,000, so that the link depends on the limit."""
        tracks, clusters = [], []
        for number in range(NUM_TRACKS):
            eta, phi = -480 + 30 * (number % 32), self.rng.choice([-400, 0, 400])
            tracks.append(self.track(eta, phi))
        for track in self.rng.sample(tracks, NUM_HAD):
            radius = self.rng.randrange(0, 64)
            angle = self.rng.uniform(0, 2 * np.pi)
            clusters.append(self.cluster(track["eta"] + radius * np.cos(angle),
                                         track["phi"] + 2 * radius * np.sin(angle)))
        return Event(name, tracks, clusters, **kwargs)

    # random events

    def random_event(self, number):
        rng = self.rng
        cluster_count = rng.choice([0, 1, rng.randrange(NUM_HAD + 1), NUM_HAD, NUM_HAD])
        track_count = rng.choice([0, 1, rng.randrange(NUM_TRACKS + 1), NUM_TRACKS, NUM_TRACKS])
        spread = rng.choice([8, 30, 60, 200])
        centers = [(rng.randrange(-450, 451), rng.randrange(-450, 451)) for _ in range(rng.randrange(1, 6))]
        clusters = []
        for _ in range(cluster_count):
            eta, phi = rng.choice(centers)
            clusters.append(self.cluster(rng.gauss(eta, spread), rng.gauss(phi, spread)))
        tracks = []
        for _ in range(track_count):
            if clusters and rng.random() < 0.7:
                base = rng.choice(clusters)
                tracks.append(self.track(rng.gauss(base["eta"], spread / 2), rng.gauss(base["phi"], spread / 2)))
            else:
                tracks.append(self.junk_track())
        if rng.random() < 0.2 and clusters:
            clusters = [item if rng.random() < 0.8 else None for item in clusters]
        event = Event(f"random_{number}", self.fill(tracks, NUM_TRACKS), self.fill(clusters, NUM_HAD),
                      junk_empty=rng.random() < 0.5)
        if rng.random() < 0.3:
            event.commit = True
            event.shadow_limit = rng.choice([0, 1, 2, 100, 525, 2101, 5000, LIMIT_MAX, rng.getrandbits(16)])
        event.gap = rng.choice([1, 1, 1, 1, 2, 3])
        if event.gap > 1 and rng.random() < 0.4:
            event.commit_now_limit = rng.choice([50, 900, 2101, 20000, rng.getrandbits(16)])
        return event


def directed_events(stimulus):
    events = [
        stimulus.ties(),
        stimulus.ties(),
        stimulus.limit_edge(DEFAULT_LIMIT, commit=False),
        stimulus.limit_edge(1105, commit=True),
        stimulus.limit_edge(1105, commit=False),
        stimulus.limit_edge(1, commit=True),
        stimulus.limit_edge(2125, commit=True),
        stimulus.wide_distances(),
        stimulus.limit_edge(DEFAULT_LIMIT, commit=True),
        stimulus.one_distance(),
        stimulus.one_spot([]),
        stimulus.one_spot([0, 1, 2, 5]),
        stimulus.halo(),
        stimulus.empty_clusters(junk=True),
        stimulus.empty_clusters(junk=False),
        stimulus.empty_tracks(),
    ]
    events += stimulus.shifted_sets(4)

    # Limit switched by the token on back-to-back events, so that two limits share the array
    events += [
        stimulus.limit_sensitive("token_before"),
        stimulus.limit_sensitive("token_400", commit=True, shadow_limit=400),
        stimulus.limit_sensitive("token_kept"),
        stimulus.limit_sensitive("token_3000", commit=True, shadow_limit=3000),
        stimulus.limit_sensitive("token_0", commit=True, shadow_limit=0),
        stimulus.limit_sensitive("token_back", commit=True, shadow_limit=DEFAULT_LIMIT),
    ]

    # Limit switched by commit_now_i in an idle gap
    events += [
        stimulus.limit_sensitive("commit_now_700", gap=2, commit_now_limit=700),
        stimulus.limit_sensitive("commit_now_kept"),
        stimulus.limit_sensitive("commit_now_4000", gap=3, commit_now_limit=4000),
        stimulus.limit_sensitive("commit_now_back", gap=2, commit_now_limit=DEFAULT_LIMIT),
    ]
    return events


# EXPECTED VALUES

def model_links(event):
    """Links from the reference model's linking functions, mapped back to the port slots."""
    track_slots = [slot for slot, track in enumerate(event.tracks) if track is not None]
    cluster_slots = [slot for slot, cluster in enumerate(event.clusters) if cluster is not None]
    rows = (np.array([event.tracks[s]["eta"] for s in track_slots], dtype=np.int64),
            np.array([event.tracks[s]["phi"] for s in track_slots], dtype=np.int64))
    columns = (np.array([event.clusters[s]["eta"] for s in cluster_slots], dtype=np.int64),
               np.array([event.clusters[s]["phi"] for s in cluster_slots], dtype=np.int64))
    choice, _ = nearest(dr2_matrix(rows, columns), event.limit)
    links = [None] * NUM_TRACKS
    for slot, column in zip(track_slots, choice):
        links[slot] = None if column is None else cluster_slots[column]
    return links


def own_links(event):
    """The rule written out again: smallest dR2 under the limit, then the lowest cluster slot."""
    links = []
    for track in event.tracks:
        best = None
        for slot, cluster in enumerate(event.clusters):
            if track is None or cluster is None:
                continue
            dr2 = (track["eta"] - cluster["eta"]) ** 2 + (track["phi"] - cluster["phi"]) ** 2
            if dr2 < event.limit and (best is None or dr2 < best[0]):
                best = (dr2, slot)
        links.append(None if best is None else best[1])
    return links


def random_cfg(rng, limit):
    cfg = {name: rng.getrandbits(width) for name, width, _ in CFG.fields}
    cfg["had_dr2_max"] = limit
    return cfg


def plan(events, rng):
    """Cycle-by-cycle inputs and expected outputs of a run of events."""
    first = 20
    starts, cycle = [], first
    for number, event in enumerate(events):
        if number:
            cycle += CADENCE * event.gap
        starts.append(cycle)
    end = starts[-1] + LINK_DELAY + NUM_TRACKS + 20

    # SHADOW
    # cfg_i changes at random, except around the cycles that load it, where it holds the value to load
    shadow = {}
    held = {}
    for event, start in zip(events, starts):
        if event.commit:
            for cycle in range(start - 2, start + 3):
                held[cycle] = event.shadow_limit
        if event.commit_now_limit is not None:
            pulse = start - 20
            for cycle in range(pulse - 2, pulse + 3):
                held[cycle] = event.commit_now_limit
    value = random_cfg(rng, rng.getrandbits(16))
    for cycle in range(end):
        if rng.random() < 0.15:
            value = random_cfg(rng, rng.getrandbits(16))
        if cycle in held:
            value = dict(value, had_dr2_max=held[cycle])
        shadow[cycle] = value
    for cycle in range(first - 5):
        shadow[cycle] = cfg_default()

    # ACTIVE LIMIT PER EVENT
    limit = DEFAULT_LIMIT
    commit_now = set()
    for event, start in zip(events, starts):
        if event.commit_now_limit is not None:
            commit_now.add(start - 20)
            limit = shadow[start - 20]["had_dr2_max"]
        if event.commit:
            limit = shadow[start]["had_dr2_max"]
        event.limit = limit
        event.links = model_links(event)
        own = own_links(event)
        if own != event.links:
            raise AssertionError(f"{event.name}: model links {event.links} differ from the rule {own}")

    # INPUTS AND EXPECTED LINKS
    stream, read_side, expected = {}, {}, {}
    for event, start in zip(events, starts):
        desc = {name: rng.getrandbits(width) for name, width, _ in DESC.fields}
        desc["commit"] = int(event.commit)
        for slot in range(NUM_TRACKS):
            track = event.tracks[slot]
            stream[start + slot] = {
                "slot": SLOT.pack({"active": 1, "first": int(slot == 0), "last": int(slot == NUM_TRACKS - 1),
                                   "slot": slot}),
                "valid": int(track is not None),
                "track": None if track is None else TRACK.pack(track),
                "desc": DESC.pack(desc) if slot == 0 else None,
            }
            link = event.links[slot]
            expected[start + LINK_DELAY + slot] = (event.name, slot, link)
        for cycle in range(start - READ_BEFORE, start + READ_AFTER + 1):
            read_side[cycle] = (event.clusters, event.junk_empty)
    return starts, end, shadow, commit_now, stream, read_side, expected


async def run_events(dut, events, seed):
    rng = random.Random(seed)
    starts, end, shadow, commit_now, stream, read_side, expected = plan(events, rng)

    assert len(dut.cfg_i) == CFG.width, "cfg_t layout differs from the package"
    assert len(dut.trk_i) == TRACK.width, "local_track_t layout differs from the package"
    assert len(dut.had_i) == NUM_HAD * CLUSTER.width, "local_cluster_t layout differs from the package"
    assert len(dut.res_o) == HAD_LINK.width, "had_link_t layout differs from the package"

    dut.rst_ni.value = 0
    dut.trk_slot_i.value = 0
    dut.trk_valid_i.value = 0
    dut.trk_i.value = 0
    dut.desc_i.value = 0
    dut.had_i.value = 0
    dut.had_valid_i.value = 0
    dut.cfg_i.value = CFG.pack(cfg_default())
    dut.commit_now_i.value = 0
    await Timer(1, "ns")
    start_clock(dut.clk_i)
    cocotb.start_soon(watchdog(dut.clk_i, end + 200, "hadronic linker events"))
    await FallingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1

    stimulus = Stimulus(rng.getrandbits(32))
    errors = []
    seen = Counter()
    for cycle in range(end):
        await FallingEdge(dut.clk_i)

        # OUTPUT CHECK
        slot_out = SLOT.unpack(dut.res_slot_o.value.to_unsigned())
        link_out = HAD_LINK.unpack(dut.res_o.value.to_unsigned())
        want = expected.get(cycle)
        if want is None:
            if slot_out["active"]:
                errors.append(f"cycle {cycle}: res_slot_o active outside an event ({slot_out})")
        else:
            name, slot, link = want
            shape = {"active": 1, "first": int(slot == 0), "last": int(slot == NUM_TRACKS - 1), "slot": slot}
            if slot_out != shape:
                errors.append(f"cycle {cycle}: {name} slot {slot}: res_slot_o {slot_out}, expected {shape}")
            elif link is None and link_out["linked"]:
                errors.append(f"{name} track {slot}: linked to cluster {link_out['cluster']}, expected unlinked")
            elif link is not None and (not link_out["linked"] or link_out["cluster"] != link):
                got = link_out["cluster"] if link_out["linked"] else "none"
                errors.append(f"{name} track {slot}: cluster {got}, expected {link}")
            else:
                seen["linked" if link is not None else "unlinked"] += 1

        # INPUT DRIVE
        step = stream.get(cycle)
        if step is None:
            dut.trk_slot_i.value = 0
            dut.trk_valid_i.value = 0
            dut.trk_i.value = TRACK.pack(stimulus.junk_track())
        else:
            dut.trk_slot_i.value = step["slot"]
            dut.trk_valid_i.value = step["valid"]
            dut.trk_i.value = step["track"] if step["track"] is not None else TRACK.pack(stimulus.junk_track())
            if step["desc"] is not None:
                dut.desc_i.value = step["desc"]
        side = read_side.get(cycle)
        if side is None:
            dut.had_i.value = pack_lanes([stimulus.junk_cluster() for _ in range(NUM_HAD)], CLUSTER)
            dut.had_valid_i.value = rng.getrandbits(NUM_HAD)
        else:
            clusters, junk_empty = side
            filled = [cluster if cluster is not None else (stimulus.junk_cluster() if junk_empty else {})
                      for cluster in clusters]
            dut.had_i.value = pack_lanes(filled, CLUSTER)
            dut.had_valid_i.value = sum(1 << slot for slot, cluster in enumerate(clusters) if cluster is not None)
        dut.cfg_i.value = CFG.pack(shadow[cycle])
        dut.commit_now_i.value = int(cycle in commit_now)

        if len(errors) > 30:
            break

    assert not errors, f"{len(errors)} mismatches, first ones:\n" + "\n".join(errors[:30])
    planned = sum(1 for _ in expected)
    assert seen["linked"] + seen["unlinked"] == planned, f"checked {dict(seen)} of {planned} link slots"
    assert seen["linked"] > 0 and seen["unlinked"] > 0, f"one-sided stimulus {dict(seen)}"
    dut._log.info("checked %d link slots over %d events: %s", planned, len(events), dict(seen))


@cocotb.test()
async def directed(dut):
    """Ties, the limit edge, wide distances, one distance, halo, empty sets, token and commit_now switches."""
    stimulus = Stimulus(31)
    await run_events(dut, directed_events(stimulus), seed=32)


@cocotb.test()
async def random_events(dut):
    stimulus = Stimulus(cocotb.RANDOM_SEED)
    await run_events(dut, [stimulus.random_event(number) for number in range(60)], seed=cocotb.RANDOM_SEED + 1)


def test_had_linker():
    run_cocotb(
        name="link/unit_had_linker",
        toplevel="gpf_had_linker",
        test_module="test_had_linker",
        filelist=None,
        sources=["rtl/gpf_pkg.sv", "rtl/gpf_had_linker_pe.sv", "rtl/gpf_had_linker.sv"],
        build_args=["-j", "2"],
        plusargs=TIME_ZERO_PLUSARGS,
    )
