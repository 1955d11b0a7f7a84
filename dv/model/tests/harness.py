from gpf_model import Model, Trace
from gpf_model.formats import Cluster, Muon, Track, Vertex
from gpf_model.generator import EventObjects, stream
from gpf_model.regs import RESET_CONFIG, config_writes

FIRST = 30


def track(pt, eta, phi, z0=0, charge=1, quality=0):
    return Track(pt=pt, eta=eta, phi=phi, z0=z0, charge=charge, quality=quality)


def cluster(pt, eta, phi, quality=0):
    return Cluster(pt=pt, eta=eta, phi=phi, quality=quality)


def muon(pt, eta, phi, charge=1):
    return Muon(pt=pt, eta=eta, phi=phi, charge=charge)


def run_event(tracks=(), hadronic=(), em=(), muons=(), vertex_z0=0, **settings):
    """Run one event after a locking empty event, with the reset configuration changed by settings."""
    event = EventObjects(bx=6, tracks=list(tracks), hadronic=list(hadronic), em=list(em), muons=list(muons),
                         vertex=Vertex(vertex_z0))
    apb = config_writes(dict(RESET_CONFIG, **settings), 1) if settings else []
    beats = stream([EventObjects(bx=0), event], FIRST)
    result = Model().run(Trace(ready_cycle=0, beats=beats, apb=apb, end_cycle=FIRST + 48 * 3 + 260))
    modelled = next(item for item in result.events if item.phase0 == FIRST + 48)
    for name, value in settings.items():
        assert modelled.config[name] == value, name
    return modelled


def pids(event):
    return {candidate.index: candidate.pid for candidate in event.candidates}
