import pytest

from gpf_model import Model, Trace
from gpf_model.formats import Track, Vertex
from gpf_model.generator import DEFAULT_GEOMETRY, EventObjects, Generator, stream
from gpf_model.region import place, wrap_phi
from gpf_model.regs import RESET_CONFIG
from gpf_model.vertex import band, is_from_pv
from reference import reference_event

# Reset geometry: core halves 172 and 80, halo 72 and 72, so the region halves are 244 and 152
DEFAULT_CASES = [
    # local eta, local phi, inside, core
    (-245, 0, False, False), (-244, 0, True, False), (-173, 0, True, False), (-172, 0, True, True),
    (171, 0, True, True), (172, 0, True, False), (243, 0, True, False), (244, 0, False, False),
    (0, -153, False, False), (0, -152, True, False), (0, -81, True, False), (0, -80, True, True),
    (0, 79, True, True), (0, 80, True, False), (0, 151, True, False), (0, 152, False, False),
    (-172, -80, True, True), (171, 79, True, True), (172, 79, True, False), (171, 80, True, False),
    (-244, -152, True, False), (243, 151, True, False), (244, 151, False, False),
]


@pytest.mark.parametrize("local_eta, local_phi, inside, core", DEFAULT_CASES)
def test_default_geometry_edges(local_eta, local_phi, inside, core):
    placement = place(local_eta, local_phi, RESET_CONFIG)
    assert (placement.local_eta, placement.local_phi) == (local_eta, local_phi)
    assert (placement.inside, placement.core) == (inside, core)


def test_local_range_limit():
    config = dict(RESET_CONFIG, core_eta_half=400, halo_eta=300, core_phi_half=400, halo_phi=300)
    assert place(511, 0, config).inside and not place(512, 0, config).inside
    assert place(-512, 0, config).inside and not place(-513, 0, config).inside
    assert place(0, 511, config).inside and not place(0, 512, config).inside
    assert place(399, 0, config).core and not place(400, 0, config).core


def test_phi_wrap():
    assert wrap_phi(720) == -720 and wrap_phi(719) == 719
    assert wrap_phi(-720) == -720 and wrap_phi(-721) == 719
    config = dict(RESET_CONFIG, center_phi=700)
    assert place(0, -700, config).local_phi == 40
    assert place(0, 719, config).local_phi == 19
    config = dict(RESET_CONFIG, center_phi=-700)
    assert place(0, 700, config).local_phi == -40
    assert place(0, -720, config).local_phi == -20
    config = dict(RESET_CONFIG, center_eta=-300)
    placement = place(-300, 0, config)
    assert placement.local_eta == 0 and placement.core


def test_vertex_bands():
    config = RESET_CONFIG
    assert [band(eta, config) for eta in (0, 343, -343, 344, 572, 573, -687, 688, 2047)] == [0, 0, 0, 1, 1, 2, 2, 3, 3]
    assert is_from_pv(107, 100, 343, config) and not is_from_pv(108, 100, 343, config)
    assert is_from_pv(-11, 0, 344, config) and not is_from_pv(-12, 0, 344, config)
    assert is_from_pv(15, 0, -573, config) and not is_from_pv(16, 0, -573, config)
    assert is_from_pv(23, 0, 688, config) and not is_from_pv(24, 0, 688, config)


def run_events(events, apb=()):
    beats = stream(events, 20)
    return Model().run(Trace(ready_cycle=0, beats=beats, apb=list(apb), end_cycle=20 + 48 * len(events) + 260))


def test_edge_event_counts():
    # 22 edge positions: 18 inside, 6 of them in the core; the first 16 and first 4 hold 13 and 3 inside
    generator = Generator("edges", DEFAULT_GEOMETRY)
    edge_event = generator.edges(bx=6)[0]
    assert len(edge_event.tracks) == 22
    result = run_events([generator.empty(bx=0), edge_event])
    event = result.events[0]
    # Six core tracks give six charged candidates. The clusters on the same edges now give neutrals as well,
    # so the total is checked against the reference.
    assert sum(candidate.pid >= 2 for candidate in event.candidates) == 6
    assert event.built == reference_event(edge_event)[1]
    counters = result.counters
    assert (counters["TRK_ACCEPTED"], counters["TRK_OUTSIDE"]) == (18, 4)
    assert (counters["HAD_ACCEPTED"], counters["HAD_OUTSIDE"]) == (18, 4)
    assert (counters["EM_ACCEPTED"], counters["EM_OUTSIDE"]) == (13, 3)
    assert (counters["MU_ACCEPTED"], counters["MU_OUTSIDE"]) == (3, 1)
    assert [stored.slot for stored in event.objects["TRK"]] == list(range(18))


def test_edge_event_across_wrap():
    geometry = dict(DEFAULT_GEOMETRY, center_phi=-700)
    generator = Generator("wrap", geometry)
    wrap_event = generator.across_wrap(bx=6)
    center = (-700 & 0x7FF) << 16
    apb = [(5, True, 0x040, center, 0xF), (6, True, 0x00C, 1, 0xF)]
    result = run_events([generator.empty(bx=0), wrap_event], apb)
    event = result.events[0]
    assert event.config["center_phi"] == -700
    # local phi -120 to 120 in steps of 8: 31 tracks, the core holds -80 to 72
    assert event.built == 20
    for stored in event.objects["TRK"]:
        assert stored.placement.local_phi == wrap_phi(stored.obj.phi + 700)
    assert result.counters["TRK_OUTSIDE"] == 0


def test_pv_association_in_event():
    tracks = [Track(pt=100, eta=eta, phi=0, z0=z0, charge=1) for eta, z0 in ((0, 57), (0, 58), (170, 43), (-171, 42))]
    events = [EventObjects(bx=0), EventObjects(bx=6, tracks=tracks, vertex=Vertex(50))]
    result = run_events(events)
    event = result.events[0]
    assert [candidate.pv for candidate in event.candidates] == [True, False, True, False]
    assert event.built == 4 and event.suppressed == 2 and event.emitted == 2
