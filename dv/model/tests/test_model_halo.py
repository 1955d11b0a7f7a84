from dataclasses import replace

import pytest

from gpf_model import HaloBeat, Model, Trace, exchange_hazards, ring_wiring, run_ring
from gpf_model.formats import (EM, HAD, MU, TRK, Cluster, LinkHeader, Muon, Track, pack_cluster,
                               pack_link_header, pack_muon, pack_track)
from gpf_model.generator import Burst, EventObjects, Generator, stream
from gpf_model.regs import RESET_CONFIG, config_writes

FIRST = 30
P = FIRST + 48              # phase 0 of the event under test, crossing number 6
END = FIRST + 48 * 3 + 300
# Headers at 30, 78 and 126 lock at 78. The misses at 174, 222 and 270 still start events, the fourth at 318
# loses the lock, so five events start and the first three are decided before END.
STARTS = [(P + 48 * index, 6 * (index + 1)) for index in range(5)]
HALO_CTRL = 0x08C
HALO_ADDRESSES = {"HALO_MINUS_FLAGGED": 0x340, "HALO_MINUS_STORED": 0x344, "HALO_MINUS_DISCARDED": 0x348,
                  "HALO_PLUS_FLAGGED": 0x34C, "HALO_PLUS_STORED": 0x350, "HALO_PLUS_DISCARDED": 0x354,
                  "HALO_SENT": 0x358, "HALO_LATE": 0x35C}
BOTH = dict(rx_minus_enable=1, rx_plus_enable=1)


def read(cycle, address):
    return (cycle, False, address, 0, 0)


def write(cycle, address, data):
    return (cycle, True, address, data, 0xF)


def trk(phi, eta=0, pt=40, z0=0):
    return Track(pt=pt, eta=eta, phi=phi, z0=z0)


def had(phi, eta=0, pt=40):
    return Cluster(pt=pt, eta=eta, phi=phi)


def mu(phi, eta=0, pt=40):
    return Muon(pt=pt, eta=eta, phi=phi)


def group(rise=2, length=40, bx=6, lanes=(), others=True):
    """One input group. The event under test rises at phase rise for length cycles with crossing number bx,
    lanes holds (phase, link, word). Every other started event gets a plain group rising at its phase 2."""
    cycles = {}
    for phase0, event_bx in STARTS:
        if phase0 == P:
            for offset in range(length):
                cycles[P + rise + offset] = [True, bx, [None] * 4]
        elif others:
            for offset in range(40):
                cycles[phase0 + 2 + offset] = [True, event_bx, [None] * 4]
    for phase, link, word in lanes:
        cycles.setdefault(P + phase, [False, 0, [None] * 4])[2][link] = word
    return [HaloBeat(cycle, active, beat_bx if active else 0, tuple(words))
            for cycle, (active, beat_bx, words) in sorted(cycles.items())]


def run(event=None, halo_in=None, bursts=None, apb=(), **settings):
    events = [EventObjects(bx=0), event or EventObjects(bx=6), EventObjects(bx=12)]
    beats = stream(events, FIRST, bursts={(1, link): placed for link, placed in (bursts or {}).items()})
    writes = config_writes(dict(RESET_CONFIG, **settings), 1) if settings else []
    return Model().run(Trace(ready_cycle=0, beats=beats, apb=writes + list(apb), end_cycle=END,
                             halo_in=halo_in or {}))


def under_test(result):
    return next(event for event in result.events if event.phase0 == P)


def layout(event, name):
    return [(item.slot, item.source, item.obj.phi) for item in event.objects[name]]


# SENDING
def test_send_band_and_timing():
    # Reset geometry: phi core [-80, 80), halo_phi 72, so the send band is [-80, -8) and [8, 80).
    # Track j is taken at P + 1 + j and leaves at P + 5 + j.
    tracks = [trk(-81), trk(-80), trk(-9), trk(-8), trk(7), trk(8), trk(79), trk(80), trk(79, eta=200),
              trk(79, eta=244)]
    event = EventObjects(bx=6, tracks=tracks, hadronic=[had(79)], em=[had(8)], muons=[mu(-80)])
    result = run(event, send_enable=1)

    expected = {}
    for index in (1, 2, 5, 6, 8):
        expected.setdefault(P + 5 + index, [None] * 4)[TRK] = pack_track(tracks[index])
    expected.setdefault(P + 5, [None] * 4)[HAD] = pack_cluster(had(79))
    expected[P + 5][EM] = pack_cluster(had(8))
    expected.setdefault(P + 6, [None] * 4)[MU] = pack_muon(mu(-80))   # the vertex word comes first

    window = [beat for beat in result.halo_out if P <= beat.cycle < P + 48]
    assert [beat.cycle for beat in window] == list(range(P + 4, P + 44))
    assert all(beat.active and beat.bx == 6 for beat in window)
    for beat in window:
        assert list(beat.lanes) == expected.get(beat.cycle, [None] * 4), beat.cycle

    # Every started event sends its 40 active cycles, the empty ones with no lane valid
    assert [beat.cycle for beat in result.halo_out] == [phase0 + 4 + offset for phase0, _bx in STARTS
                                                        for offset in range(40)]
    assert [beat.bx for beat in result.halo_out[40::40]] == [12, 18, 24, 30]
    assert result.counters["HALO_SENT"] == 8 and result.counters["HALO_LATE"] == 0


def test_send_disabled_sends_nothing():
    event = EventObjects(bx=6, tracks=[trk(79), trk(-80)])
    result = run(event, rx_minus_enable=0)
    assert result.halo_out == []
    assert result.counters["HALO_SENT"] == 0


def test_late_beats():
    # Objects at phases 38 to 42. Phases 38 and 39 leave at P + 42 and P + 43, the last active cycles.
    # Phases 40 and 41 are late, phase 42 is outside the send band and not late.
    tracks = [trk(79), trk(-80), trk(10), trk(-10), trk(0)]
    header = pack_link_header(LinkHeader(bx=6, count=5))
    placed = Burst.from_words(header, [pack_track(item) for item in tracks], gaps=[37, 0, 0, 0, 0])
    result = run(EventObjects(bx=6, tracks=tracks), bursts={TRK: placed}, send_enable=1)
    lanes = {beat.cycle: beat.lanes[TRK] for beat in result.halo_out if beat.lanes[TRK] is not None}
    assert lanes == {P + 42: pack_track(tracks[0]), P + 43: pack_track(tracks[1])}
    assert result.counters["HALO_SENT"] == 2 and result.counters["HALO_LATE"] == 2


def test_sender_ignores_own_store_and_receive_enables():
    # 32 link tracks fill the track store, all in the send band, and the receive enables are set
    tracks = [trk(70 - index) for index in range(32)]
    result = run(EventObjects(bx=6, tracks=tracks), send_enable=1, **BOTH)
    sent = [beat.lanes[TRK] for beat in result.halo_out if beat.lanes[TRK] is not None]
    assert sent == [pack_track(item) for item in tracks]


# RECEIVE WINDOW
HALO_TRACK = pack_track(trk(-100))  # inside the minus phi halo of the reset geometry

WINDOW_CASES = [
    # rise phase, cycles high, crossing number, lane phase, flagged, stored
    (0, 40, 6, 2, False, True),
    (8, 40, 6, 47, False, True),     # high P + 8 to P + 47, closes at P + 48 after 40 cycles
    (8, 41, 6, 47, False, True),     # still high at P + 48, closed there by the window
    (9, 40, 6, 12, True, False),     # no rise in phases 0 to 8
    (0, 40, 12, 2, True, False),     # crossing number differs
    (0, 39, 6, 2, True, True),       # fell after 39 cycles, the object before the fall is kept
    (0, 39, 6, 39, True, False),     # the lane beat of the close cycle is not open
    (-1, 40, 6, 2, True, False),     # rose before phase 0, so no rise in the window
]


@pytest.mark.parametrize("rise, length, bx, lane_phase, flagged, stored", WINDOW_CASES)
def test_receive_window(rise, length, bx, lane_phase, flagged, stored):
    halo_in = {"minus": group(rise, length, bx, lanes=[(lane_phase, TRK, HALO_TRACK)]), "plus": group()}
    result = run(halo_in=halo_in, **BOTH)
    event = under_test(result)
    assert event.halo_flags == {"minus": flagged, "plus": False}
    assert [item.source for item in event.objects["TRK"]] == (["minus"] if stored else [])
    counters = result.counters
    assert counters["HALO_MINUS_FLAGGED"] == int(flagged) and counters["HALO_PLUS_FLAGGED"] == 0
    assert (counters["HALO_MINUS_STORED"], counters["HALO_MINUS_DISCARDED"]) == (int(stored), int(not stored))
    for words in (event.words, event.pup_words):
        assert (words[0] >> 54) & 3 == int(flagged)


def test_first_rise_decides():
    # Phase 0 rises with a wrong crossing number for 2 cycles, phase 4 rises again with the right one
    beats = group(0, 2, 12) + group(4, 40, 6, lanes=[(6, TRK, HALO_TRACK)], others=False)
    beats = sorted({beat.cycle: beat for beat in beats}.values(), key=lambda beat: beat.cycle)
    result = run(halo_in={"minus": beats, "plus": group()}, **BOTH)
    event = under_test(result)
    assert event.halo_flags["minus"] and event.objects["TRK"] == []
    assert result.counters["HALO_MINUS_DISCARDED"] == 1


def test_second_rise_does_not_reopen():
    # Open at phase 1, low at phase 4 (3 cycles, flagged), high again from phase 5. The beat at phase 2 is
    # stored, the one at phase 6 is discarded.
    beats = group(1, 3, 6, lanes=[(2, TRK, HALO_TRACK)]) + group(5, 40, 6, lanes=[(6, TRK, HALO_TRACK)],
                                                                 others=False)
    beats = sorted({beat.cycle: beat for beat in beats}.values(), key=lambda beat: beat.cycle)
    beats = [replace(beat, lanes=(HALO_TRACK, None, None, None)) if beat.cycle in (P + 2, P + 6) else beat
             for beat in beats]
    result = run(halo_in={"minus": beats, "plus": group()}, **BOTH)
    event = under_test(result)
    assert event.halo_flags["minus"]
    assert [(item.cycle, item.source) for item in event.objects["TRK"]] == [(P + 2, "minus")]
    assert (result.counters["HALO_MINUS_STORED"], result.counters["HALO_MINUS_DISCARDED"]) == (1, 1)


def test_lane_beat_before_the_rise_is_discarded():
    halo_in = {"minus": group(4, 40, 6, lanes=[(2, TRK, HALO_TRACK), (6, TRK, HALO_TRACK)]), "plus": group()}
    result = run(halo_in=halo_in, **BOTH)
    assert [item.cycle for item in under_test(result).objects["TRK"]] == [P + 6]
    assert (result.counters["HALO_MINUS_STORED"], result.counters["HALO_MINUS_DISCARDED"]) == (1, 1)


def test_disabled_side_ignores_its_inputs():
    # Wrong crossing number, objects in the core and outside: with the side off nothing is flagged or counted
    lanes = [(2, TRK, pack_track(trk(0))), (3, TRK, pack_track(trk(-100))), (4, HAD, pack_cluster(had(300)))]
    halo_in = {"minus": group(0, 10, 99, lanes=lanes), "plus": group(9, 5, 1, lanes=lanes)}
    with_inputs = run(EventObjects(bx=6, tracks=[trk(10)]), halo_in=halo_in)
    without = run(EventObjects(bx=6, tracks=[trk(10)]))
    assert with_inputs.frames == without.frames and with_inputs.pup_frames == without.pup_frames
    assert with_inputs.counters == without.counters
    assert all(value == 0 for name, value in with_inputs.counters.items() if name.startswith("HALO_"))


def test_one_side_enabled():
    lanes = [(4, TRK, HALO_TRACK)]
    result = run(halo_in={"minus": group(lanes=lanes), "plus": group(lanes=[(4, TRK, pack_track(trk(100)))])},
                 rx_plus_enable=1)
    event = under_test(result)
    assert layout(event, "TRK") == [(31, "plus", 100)]
    assert result.counters["HALO_MINUS_STORED"] == 0 and result.counters["HALO_MINUS_DISCARDED"] == 0


# RECEIVER GEOMETRY
def test_receiver_geometry():
    # Receiver centred at phi 100: region phi [-52, 252), core [20, 180) in global units.
    # Local -81 stored, -80 core, -152 stored, -153 outside, local eta 200 at local phi 0 stored (eta halo),
    # local eta 244 outside.
    words = [pack_track(trk(100 + local)) for local in (-81, -80, -152, -153)]
    words += [pack_track(trk(100, eta=200)), pack_track(trk(100, eta=244))]
    lanes = [(2 + index, TRK, word) for index, word in enumerate(words)]
    result = run(halo_in={"minus": group(lanes=lanes), "plus": group()}, center_phi=100, **BOTH)
    event = under_test(result)
    assert [(item.slot, item.placement.local_eta, item.placement.local_phi) for item in event.objects["TRK"]] == [
        (29, 200, 0), (30, 0, -152), (31, 0, -81)]
    assert (result.counters["HALO_MINUS_STORED"], result.counters["HALO_MINUS_DISCARDED"]) == (3, 3)
    assert event.built == 0


# LINK OBJECTS IN AN ENABLED SIDE'S HALO
@pytest.mark.parametrize("minus, plus, kept", [
    (0, 0, [-81, -80, 79, 80, 0]),
    (1, 0, [-80, 79, 80, 0]),
    (0, 1, [-81, -80, 79, 0]),
    (1, 1, [-80, 79, 0]),
])
def test_link_halo_discard(minus, plus, kept):
    tracks = [trk(-81), trk(-80), trk(79), trk(80), trk(0, eta=200), trk(-153)]
    result = run(EventObjects(bx=6, tracks=tracks), rx_minus_enable=minus, rx_plus_enable=plus)
    event = under_test(result)
    assert [item.obj.phi for item in event.objects["TRK"]] == kept
    assert [item.slot for item in event.objects["TRK"]] == list(range(len(kept)))
    # Three events without link objects follow, only the event under test counts
    assert result.counters["TRK_ACCEPTED"] == len(kept)
    assert result.counters["TRK_OUTSIDE"] == 6 - len(kept)


# STORES
def test_slots_from_both_ends():
    # Muon store, C = 4. Link muons at P + 2 and P + 3 (the vertex at P + 1). Minus and plus at P + 4:
    # minus slot 3, plus slot 2. Minus at P + 5: L + X = 4, discarded.
    event = EventObjects(bx=6, muons=[mu(10), mu(20)])
    halo_in = {"minus": group(lanes=[(4, MU, pack_muon(mu(-90))), (5, MU, pack_muon(mu(-95)))]),
               "plus": group(lanes=[(4, MU, pack_muon(mu(90)))])}
    result = run(event, halo_in=halo_in, **BOTH)
    assert layout(under_test(result), "MU") == [(0, "link", 10), (1, "link", 20), (2, "plus", 90), (3, "minus", -90)]
    counters = result.counters
    assert (counters["HALO_MINUS_STORED"], counters["HALO_MINUS_DISCARDED"]) == (1, 1)
    assert (counters["HALO_PLUS_STORED"], counters["HALO_PLUS_DISCARDED"]) == (1, 0)


def test_link_objects_push_out_exchange_objects():
    # Minus at P + 1 takes slot 3. At P + 2 the link muon takes 0, minus 2, plus 1. At P + 3 the link muon
    # finds L + X = 4 and takes slot 1 from plus, then plus finds no slot. At P + 4 and P + 5 the link muons
    # take slots 2 and 3 from the two minus objects.
    event = EventObjects(bx=6, muons=[mu(10), mu(20), mu(30), mu(40)])
    minus = [(1, MU, pack_muon(mu(-90))), (2, MU, pack_muon(mu(-95)))]
    plus = [(2, MU, pack_muon(mu(90))), (3, MU, pack_muon(mu(95)))]
    result = run(event, halo_in={"minus": group(0, lanes=minus), "plus": group(0, lanes=plus)}, **BOTH)
    event = under_test(result)
    assert layout(event, "MU") == [(0, "link", 10), (1, "link", 20), (2, "link", 30), (3, "link", 40)]
    assert event.stores["MU"].lost == [(P + 3, "plus", 1), (P + 4, "minus", 2), (P + 5, "minus", 3)]
    assert event.stores["MU"].full == [(P + 3, "plus")]
    counters = result.counters
    assert (counters["HALO_MINUS_STORED"], counters["HALO_MINUS_DISCARDED"]) == (0, 2)
    assert (counters["HALO_PLUS_STORED"], counters["HALO_PLUS_DISCARDED"]) == (0, 2)
    assert counters["MU_ACCEPTED"] == 4
    assert exchange_hazards(event)[0]


def test_one_free_slot_goes_to_minus():
    event = EventObjects(bx=6, muons=[mu(10), mu(20), mu(30)])
    halo_in = {"minus": group(lanes=[(5, MU, pack_muon(mu(-90)))]), "plus": group(lanes=[(5, MU, pack_muon(mu(90)))])}
    result = run(event, halo_in=halo_in, **BOTH)
    assert layout(under_test(result), "MU")[-1] == (3, "minus", -90)
    assert result.counters["HALO_PLUS_DISCARDED"] == 1 and result.counters["HALO_PLUS_STORED"] == 0


def test_gap_reads_empty_and_linking_uses_slots():
    # One link track in slot 0 and a minus track in slot 31. The core EM cluster at local phi -79 is 4 in dR2
    # from the exchange track at -81 and 100 from the link track at -69, so it takes the exchange track.
    event = EventObjects(bx=6, tracks=[trk(-69, pt=60)], em=[Cluster(pt=60, eta=0, phi=-79, quality=15)])
    halo_in = {"minus": group(lanes=[(3, TRK, pack_track(trk(-81, pt=60)))]), "plus": group()}
    event = under_test(run(event, halo_in=halo_in, **BOTH))
    assert layout(event, "TRK") == [(0, "link", -69), (31, "minus", -81)]
    track = event.objects["TRK"][event.em_links[0]]
    assert (track.slot, track.source) == (31, "minus")
    # The electron track is the exchange track, which builds no candidate, and the link track stays a hadron
    assert event.electrons == [True]
    assert [(candidate.index, candidate.pid) for candidate in event.candidates] == [(0, 3)]


def test_tie_goes_to_the_lower_slot():
    # Track at local phi -79. Link cluster at -77 and minus cluster at -81 are both 4 in dR2: the link cluster
    # in slot 0 wins over the exchange cluster in slot 23.
    event = EventObjects(bx=6, tracks=[trk(-79)], hadronic=[had(-77)])
    halo_in = {"minus": group(lanes=[(2, HAD, pack_cluster(had(-81)))]), "plus": group()}
    event = under_test(run(event, halo_in=halo_in, **BOTH))
    chosen = event.objects["HAD"][event.links[0].had]
    assert (chosen.slot, chosen.source) == (0, "link")
    hazard, reasons = exchange_hazards(event)
    assert hazard and any("dR2 4" in reason for reason in reasons)


def test_tie_between_exchange_objects():
    # Two minus clusters 8 in dR2 from the track: the first arrival takes slot 23, the second slot 22, which wins
    event = EventObjects(bx=6, tracks=[trk(-79)])
    lanes = [(2, HAD, pack_cluster(had(-81, eta=-2))), (3, HAD, pack_cluster(had(-81, eta=2)))]
    event = under_test(run(event, halo_in={"minus": group(lanes=lanes), "plus": group()}, **BOTH))
    chosen = event.objects["HAD"][event.links[0].had]
    assert (chosen.slot, chosen.obj.eta) == (22, 2)


def test_exchange_track_in_puppi():
    # The worked case of the PUPPI stream tests with the lane moved to an exchange track: a PV track of pt 14
    # 2500 in dR2 from a core cluster of pt 400 gives S = 5132, alpha 1066, weight 18 and weighted pt 28.
    # Here the cluster sits at local phi -50 and the minus track at -100. The exchange track builds nothing.
    event = EventObjects(bx=6, hadronic=[had(-50, pt=400)])
    halo_in = {"minus": group(lanes=[(3, TRK, pack_track(trk(-100, pt=14)))]), "plus": group()}
    event = under_test(run(event, halo_in=halo_in, chs_enable=0, **BOTH))
    neutral = event.neutrals[0]
    assert (neutral["index"], neutral["sum"], neutral["alpha"], neutral["weight"]) == (32, 5132, 1066, 18)
    assert neutral["weighted_pt"] == 28 and neutral["lanes"] == (31,)
    assert event.pv == [True] and event.built == 1

    # Off the vertex the exchange track is no lane
    halo_in = {"minus": group(lanes=[(3, TRK, pack_track(trk(-100, pt=14, z0=100)))]), "plus": group()}
    event = under_test(run(EventObjects(bx=6, hadronic=[had(-50, pt=400)]), halo_in=halo_in, chs_enable=0, **BOTH))
    assert event.neutrals[0]["weight"] == 0 and event.neutrals[0]["lanes"] == ()


# COUNTERS AND REGISTERS
def test_counter_registers_and_bank_read():
    # Two stored minus tracks, one discarded plus beat. HALO_STORED counts in P + 66.
    halo_in = {"minus": group(lanes=[(2, TRK, HALO_TRACK), (3, TRK, HALO_TRACK)]),
               "plus": group(lanes=[(3, TRK, pack_track(trk(0)))])}
    apb = [read(P + 66, 0x344), read(P + 67, 0x344)]
    apb += [read(END - 20 + index, address) for index, address in enumerate(HALO_ADDRESSES.values())]
    result = run(EventObjects(bx=6, tracks=[trk(79)]), halo_in=halo_in, apb=apb, send_enable=1, **BOTH)
    values = [value for value, _error in result.apb_reads]
    assert values[:2] == [0, 2]
    assert values[2:] == [0, 2, 0, 0, 0, 1, 1, 0]
    assert {name: result.counters[name] for name in HALO_ADDRESSES} == dict(zip(HALO_ADDRESSES, values[2:]))
    assert not result.unsettled & set(HALO_ADDRESSES)


def test_halo_ctrl_register():
    apb = [write(1, HALO_CTRL, 0xFFFFFFFF), read(2, HALO_CTRL), write(3, 0x00C, 1)]
    result = run(apb=apb)
    assert result.apb_reads == [(7, 0)]
    assert under_test(result).config["send_enable"] == 1
    assert under_test(result).config["rx_minus_enable"] == 1 and under_test(result).config["rx_plus_enable"] == 1


def test_halo_ctrl_by_commit_token():
    # A commit in P + 10 waits for the token, which the event at P + 48 takes. Nothing is sent for the event
    # under test, and the next one is active from P + 52.
    apb = [write(P + 9, HALO_CTRL, 1), write(P + 10, 0x00C, 1)]
    result = run(EventObjects(bx=6, tracks=[trk(79)]), apb=apb)
    assert result.halo_out[0].cycle == P + 52 and result.halo_out[0].bx == 12
    assert len(result.halo_out) == 4 * 40 and result.counters["HALO_SENT"] == 0
    assert [event.config["send_enable"] for event in result.events] == [0, 1, 1]


# CONSISTENCY
def ring_traces(names, centers, settings, events=8, seed="mixed"):
    traces = {}
    for name, center in zip(names, centers):
        generator = Generator(seed, dict(center_eta=0, center_phi=center, core_eta_half=172, core_phi_half=80,
                                         halo_eta=72, halo_phi=72))
        beats = stream([EventObjects(bx=0)] + generator.mixed(6, events), FIRST)
        config = dict(RESET_CONFIG, center_phi=center, **settings)
        traces[name] = Trace(ready_cycle=0, beats=beats, apb=config_writes(config, 1),
                             end_cycle=FIRST + 48 * (events + 5) + 260)
    return traces


def lane_count(beats):
    return sum(1 for beat in beats for word in beat.lanes if word is not None)


def test_ring_conservation():
    names = ("west", "middle", "east")
    traces = ring_traces(names, (-160, 0, 160), dict(send_enable=1, **BOTH))
    wiring = {"west": {"minus": None, "plus": "middle"}, "middle": {"minus": "west", "plus": "east"},
              "east": {"minus": "middle", "plus": None}}
    results = run_ring(traces, wiring)
    sent = {name: Model().run(trace).halo_out for name, trace in traces.items()}
    for name in names:
        result = results[name]
        for side in ("minus", "plus"):
            neighbour = wiring[name][side]
            received = lane_count(sent[neighbour]) if neighbour else 0
            stored = result.counters[f"HALO_{side.upper()}_STORED"]
            discarded = result.counters[f"HALO_{side.upper()}_DISCARDED"]
            assert stored + discarded == received, (name, side)
            flagged = result.counters[f"HALO_{side.upper()}_FLAGGED"]
            assert flagged == (result.started if neighbour is None else 0), (name, side)
        assert result.halo_out == sent[name]
        assert result.counters["HALO_SENT"] == lane_count(sent[name])
    assert results["middle"].counters["HALO_MINUS_STORED"] > 0 and results["middle"].counters["HALO_PLUS_STORED"] > 0


def test_ring_carries_objects_to_the_neighbour():
    # West sends its track at local phi 75 (global -85), which the middle instance stores as local -85
    names = ("west", "middle", "east")
    traces = {}
    for name, center in zip(names, (-160, 0, 160)):
        event = EventObjects(bx=6, tracks=[trk(center + 75), trk(center)])
        beats = stream([EventObjects(bx=0), event, EventObjects(bx=12)], FIRST)
        config = dict(RESET_CONFIG, center_phi=center, send_enable=1, **BOTH)
        traces[name] = Trace(ready_cycle=0, beats=beats, apb=config_writes(config, 1), end_cycle=END)
    results = run_ring(traces, ring_wiring(names))
    middle = under_test(results["middle"])
    assert layout(middle, "TRK") == [(0, "link", 75), (1, "link", 0), (31, "minus", -85)]
    assert middle.halo_flags == {"minus": False, "plus": False}
    # The ring closes from east to west: east sends global 235, which west (centre -160) sees at local 395,
    # outside its region
    west = under_test(results["west"])
    assert layout(west, "TRK") == [(0, "link", -85), (1, "link", -160)]
    assert results["west"].counters["HALO_MINUS_DISCARDED"] == 1


def test_disabled_exchange_matches_no_inputs():
    names = ("west", "middle")
    traces = ring_traces(names, (-160, 0), {})
    sending = ring_traces(names, (-160, 0), dict(send_enable=1))
    halo_in = {"minus": Model().run(sending["west"]).halo_out, "plus": Model().run(sending["west"]).halo_out}
    assert lane_count(halo_in["minus"]) > 0
    plain = Model().run(traces["middle"])
    fed = Model().run(replace(traces["middle"], halo_in=halo_in))
    assert fed.frames == plain.frames and fed.pup_frames == plain.pup_frames
    assert fed.counters == plain.counters and fed.halo_out == plain.halo_out == []
    assert [event.objects for event in fed.events] == [event.objects for event in plain.events]


def test_hazard_free_event():
    event = EventObjects(bx=6, tracks=[trk(-79)], hadronic=[had(-77)])
    halo_in = {"minus": group(lanes=[(2, HAD, pack_cluster(had(-90)))]), "plus": group()}
    assert exchange_hazards(under_test(run(event, halo_in=halo_in, **BOTH))) == (False, [])


def test_halo_in_is_checked():
    with pytest.raises(ValueError):
        run(halo_in={"left": []})
    with pytest.raises(ValueError):
        run(halo_in={"minus": [HaloBeat(P, True, 6, (None,) * 4), HaloBeat(P, True, 6, (None,) * 4)]})
