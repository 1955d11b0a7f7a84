import json
import math
from pathlib import Path

from .formats import (CAPACITY, LINKS, MU, PT_OUT_MAX, TRK, Cluster, LinkHeader, Muon, Track, Vertex, bx_advance,
                      pack_cluster, pack_link_header, pack_muon, pack_track, pack_vertex)
from .generator import EventObjects
from .model import Trace
from .region import wrap_phi

WORDS = {
    "header": lambda fields: pack_link_header(LinkHeader(**fields)),
    "track": lambda fields: pack_track(Track(**fields)),
    "cluster": lambda fields: pack_cluster(Cluster(**fields)),
    "muon": lambda fields: pack_muon(Muon(**fields)),
    "vertex": lambda fields: pack_vertex(Vertex(**fields)),
    "raw": lambda fields: int(fields["data"], 0),
}


def grid_beats(grid):
    """Well-formed empty events on the 48-cycle grid, the vertex word included on the muon link."""
    skipped = {tuple(item) for item in grid.get("skip", [])}
    beats = [[] for _ in LINKS]
    bx = grid["first_bx"]
    for index in range(grid["count"]):
        cycle = grid["first_cycle"] + 48 * index
        for link in range(len(LINKS)):
            if (index, LINKS[link]) in skipped:
                continue
            header = pack_link_header(LinkHeader(bx=bx, count=0))
            if link == MU:
                beats[link] += [(cycle, header, False, True), (cycle + 1, pack_vertex(Vertex(0)), True, False)]
            else:
                beats[link].append((cycle, header, True, True))
        bx = bx_advance(bx)
    return beats


def load_case(path):
    """Return the Trace and the expectation block of a directed case file."""
    case = json.loads(Path(path).read_text())
    beats = grid_beats(case["grid"]) if "grid" in case else [[] for _ in LINKS]
    for name, entries in case.get("links", {}).items():
        link = LINKS.index(name)
        for cycle, kind, fields, last in entries:
            beats[link].append((cycle, WORDS[kind](fields), last, kind == "header"))
    beats = [sorted(link_beats) for link_beats in beats]
    apb = [(cycle, kind == "write", int(str(address), 0), int(str(data), 0), strobes)
           for cycle, kind, address, data, strobes in case.get("apb", [])]
    trace = Trace(ready_cycle=case["ready_cycle"], beats=beats, end_cycle=case["end_cycle"], apb=apb)
    return trace, case.get("expect", {})


# JET EVENTS
def core_track(config, local_eta, local_phi, output_pt, charge=1):
    """A PV track in the core whose charged candidate has the given output pt."""
    eta = max(-2048, min(2047, local_eta + config["center_eta"]))
    return Track(pt=min(0xFFFF, 2 * output_pt), eta=eta, phi=wrap_phi(local_phi + config["center_phi"]), z0=0,
                 charge=charge)


def seed_grid(config, count=17, bx=0, joiner=True):
    """Tracks that each seed a jet of their own, in falling pt on a grid wider than the cone.

    With joiner, a soft track next to the first seed comes last in the PUPPI
    stream, after any seed beyond the sixteenth.
    """
    spacing = math.isqrt(config["cone_dr2"]) + 1
    etas = range(-config["core_eta_half"], config["core_eta_half"], spacing)
    phis = range(-config["core_phi_half"], config["core_phi_half"], spacing)
    points = [(eta, phi) for phi in phis for eta in etas][:count]
    if len(points) < count or count + joiner > CAPACITY[TRK]:
        raise ValueError(f"the core holds {len(points)} seeds {spacing} apart, {count} asked")

    top = max(config["seed_threshold"], config["pup_thr_hadron"], 1) + count
    tracks = [core_track(config, eta, phi, top - index) for index, (eta, phi) in enumerate(points)]
    if joiner:
        eta, phi = points[0]
        tracks.append(core_track(config, eta + 1, phi, max(config["pup_thr_hadron"], 1)))
    return EventObjects(bx=bx, tracks=tracks, vertex=Vertex(0))


def saturated_jet(config, count=5, bx=0):
    """count tracks at full output pt within a few units of the core centre, one jet whose sum passes 65535."""
    tracks = [core_track(config, 0, index, PT_OUT_MAX) for index in range(count)]
    return EventObjects(bx=bx, tracks=tracks, vertex=Vertex(0))


# TAU EVENTS
def tau_seed_row(config, count=9, bx=0, blocked=True):
    """Charged hadrons that each seed a tau, in falling pt, farther apart than the signal cone.

    Charges alternate from h+. Seeds past the eighth are lost. With blocked, a
    hadron at the seed threshold next to the first seed comes last in the
    PUPPI stream and joins the first tau.
    """
    spacing = math.isqrt(config["signal_dr2"]) + 1
    etas = range(-config["core_eta_half"], config["core_eta_half"], spacing)
    phis = range(-config["core_phi_half"], config["core_phi_half"], spacing)
    points = [(eta, phi) for phi in phis for eta in etas][:count]
    if len(points) < count or count + blocked > CAPACITY[TRK]:
        raise ValueError(f"the core holds {len(points)} seeds {spacing} apart, {count} asked")

    lowest = max(config["tau_seed_threshold"], config["pup_thr_hadron"], 1)
    tracks = [core_track(config, eta, phi, lowest + count - index, charge=1 - index % 2)
              for index, (eta, phi) in enumerate(points)]
    if blocked:
        eta, phi = points[0]
        tracks.append(core_track(config, eta + 1, phi, lowest, charge=0))
    return EventObjects(bx=bx, tracks=tracks, vertex=Vertex(0))
