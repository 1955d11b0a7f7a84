from gpf_model import Model, Trace
from gpf_model.formats import (Cluster, LinkHeader, Muon, Track, Vertex, pack_cluster, pack_link_header, pack_muon,
                               pack_track, pack_vertex)

READY = 0
START = 20                  # candidate event, lock at START + 48
TEST = START + 48 * 3       # phase 0 of the event under test, crossing 18
TEST_BX = 18
EVENTS = 6

TRACK = pack_track(Track(pt=100, eta=0, phi=0, z0=0, charge=1))
CLUSTER = pack_cluster(Cluster(pt=100, eta=0, phi=0))
MUON = pack_muon(Muon(pt=100, eta=0, phi=0))
VERTEX = pack_vertex(Vertex(0))


def header(cycle, count, bx=TEST_BX, last=False):
    return (cycle, pack_link_header(LinkHeader(bx=bx, count=count)), last, True)


def objects(first_cycle, words, last=True):
    beats = [(first_cycle + index, word, False, False) for index, word in enumerate(words)]
    if beats and last:
        beats[-1] = beats[-1][:2] + (True, False)
    return beats


def well_formed(link, cycle, bx):
    if link == 3:
        return [header(cycle, 0, bx)] + objects(cycle + 1, [VERTEX])
    return [header(cycle, 0, bx, last=True)]


def simulate(test_beats, quiet_after=()):
    """Empty events on the grid with test_beats[link] in place of that link's beats for the test event.
    Links in quiet_after send nothing after the test event."""
    beats = [[] for _ in range(4)]
    for index in range(EVENTS):
        cycle = START + 48 * index
        for link in range(4):
            if cycle == TEST and link in test_beats:
                beats[link] += test_beats[link]
            elif not (cycle > TEST and link in quiet_after):
                beats[link] += well_formed(link, cycle, 6 * index)
    beats = [sorted(link_beats) for link_beats in beats]
    # Four missed phase 0s follow the last event, so the run lasts until their frames are decided
    return Model().run(Trace(ready_cycle=READY, beats=beats, end_cycle=START + 48 * (EVENTS + 4) + 260))


def run_with(test_beats, quiet_after=()):
    """Run with test_beats and return the counters as differences from the clean run."""
    baseline = simulate({}, quiet_after).counters
    result = simulate(test_beats, quiet_after)
    event = next(event for event in result.events if event.phase0 == TEST)
    result.counters = {name: value - baseline[name] for name, value in result.counters.items()}
    return result, event


def raised(event, link):
    return {name for name, value in event.flags[link].items() if value}


def test_clean_run_has_no_flags():
    result = simulate({})
    tested = [event for event in result.events if event.phase0 <= START + 48 * (EVENTS - 1)]
    assert len(tested) == EVENTS - 1
    assert all(not raised(event, link) for event in tested for link in range(4))
    counters = result.counters
    assert counters["TRK_DISCARDED"] == 1 and counters["MU_DISCARDED"] == 2
    assert counters["EVENTS"] == counters["FRAMES"] == EVENTS - 1 + 3
    assert counters["TRK_MISSING"] == counters["VERTEX_MISSING"] == 3
    assert counters["LOCK_LOST"] == 1


def test_truncated_by_tlast():
    result, event = run_with({0: [header(TEST, 5)] + objects(TEST + 1, [TRACK] * 3)})
    assert raised(event, 0) == {"truncated"}
    assert event.built == 3 and event.emitted == 3
    assert result.counters["TRK_TRUNCATED"] == 1 and result.counters["TRK_ACCEPTED"] == 3


def test_header_with_tlast_and_objects_announced():
    _result, event = run_with({1: [header(TEST, 2, last=True)]})
    assert raised(event, 1) == {"truncated"}


def test_overlong_by_count_and_capacity():
    result, event = run_with({0: [header(TEST, 2)] + objects(TEST + 1, [TRACK] * 4),
                              2: [header(TEST, 20)] + objects(TEST + 1, [CLUSTER] * 20)})
    assert raised(event, 0) == {"overlong"} and raised(event, 2) == {"overlong"}
    # All 16 EM clusters sit on both tracks at dR2 0 and claim track 0, and cluster 0 keeps it. Its quality 0
    # makes it no electron, and it keeps 100 - min(100, 100) = 0. The other 15 keep their full 100, and
    # 100 * 16 > res_k * em_res[100 >> 6] = 32 * 12, so each gives a photon besides the 2 charged hadrons.
    # Both lanes are at dR2 0, below rmin_sq, so every photon has weight 0 and is suppressed.
    assert event.built == 2 + 15 and event.suppressed == 15
    assert [candidate.pid for candidate in event.candidates] == [3, 3] + [1] * 15
    assert len(event.objects["EM"]) == 16
    counters = result.counters
    assert (counters["TRK_OVERLONG"], counters["TRK_OVERFLOW"], counters["TRK_ACCEPTED"]) == (1, 2, 2)
    assert (counters["EM_OVERLONG"], counters["EM_OVERFLOW"], counters["EM_ACCEPTED"]) == (1, 4, 16)


def test_truncated_and_overlong_together():
    # 40 announced, 35 arrive: slots 32 to 34 are beyond the capacity and the event ends early
    result, event = run_with({0: [header(TEST, 40)] + objects(TEST + 1, [TRACK] * 35)})
    assert raised(event, 0) == {"truncated", "overlong"}
    assert event.built == 32
    assert result.counters["TRK_OVERFLOW"] == 3
    assert result.counters["TRK_TRUNCATED"] == 1 and result.counters["TRK_OVERLONG"] == 1


def test_muon_link_vertex_and_capacity():
    vertex = pack_vertex(Vertex(-40))
    result, event = run_with({3: [header(TEST, 6)] + objects(TEST + 1, [vertex] + [MUON] * 6)})
    assert raised(event, 3) == {"overlong"}
    assert event.vertex_z0 == -40 and not event.vtx_missing
    assert len(event.objects["MU"]) == 4
    assert result.counters["MU_OVERFLOW"] == 2 and result.counters["MU_ACCEPTED"] == 4


def test_muon_header_alone_misses_the_vertex():
    result, event = run_with({3: [header(TEST, 0, last=True)]})
    assert event.vtx_missing and raised(event, 3) == {"truncated"}
    assert result.counters["VERTEX_MISSING"] == 1


def test_muon_link_missing():
    result, event = run_with({3: []})
    assert event.vtx_missing and raised(event, 3) == {"missing"}
    assert result.counters["MU_MISSING"] == 1 and result.counters["VERTEX_MISSING"] == 1


def test_second_header_in_window():
    beats = [header(TEST, 5)] + objects(TEST + 1, [TRACK] * 2, last=False)
    beats += [header(TEST + 3, 5)] + objects(TEST + 4, [TRACK] * 5)
    result, event = run_with({0: beats})
    assert raised(event, 0) == {"truncated", "framing"}
    assert event.built == 2
    assert result.counters["TRK_DISCARDED"] == 6
    assert result.counters["TRK_FRAMING"] == 1


def test_late_header_sets_missing_and_framing():
    beats = [header(TEST + 8, 2)] + objects(TEST + 9, [TRACK] * 2)
    result, event = run_with({0: beats})
    assert raised(event, 0) == {"missing", "framing"}
    assert event.built == 0
    assert result.counters["TRK_DISCARDED"] == 3


def test_header_in_last_window_cycle_is_taken():
    _result, event = run_with({0: [header(TEST + 7, 1)] + objects(TEST + 8, [TRACK])})
    assert not raised(event, 0) and event.built == 1


def test_two_late_headers_count_once():
    beats = [header(TEST, 0, last=True), header(TEST + 20, 0, last=True), header(TEST + 47, 0, last=True)]
    result, event = run_with({0: beats})
    assert raised(event, 0) == {"framing"}
    assert result.counters["TRK_FRAMING"] == 1


def test_crossing_mismatch_keeps_objects():
    result, event = run_with({0: [header(TEST, 1, bx=TEST_BX + 1)] + objects(TEST + 1, [TRACK])})
    assert raised(event, 0) == {"bx_mismatch"} and event.built == 1
    assert result.counters["TRK_BX_MISMATCH"] == 1


def test_open_event_closes_at_phase_60():
    beats = [header(TEST, 3)] + objects(TEST + 1, [TRACK] * 2, last=False) + objects(TEST + 60, [TRACK])
    result, event = run_with({0: beats}, quiet_after={0})
    assert raised(event, 0) == {"truncated"} and event.built == 2
    assert result.counters["TRK_DISCARDED"] == 1

    beats = [header(TEST, 3)] + objects(TEST + 1, [TRACK] * 2, last=False) + objects(TEST + 59, [TRACK])
    result, event = run_with({0: beats}, quiet_after={0})
    assert not raised(event, 0) and event.built == 3
    assert result.counters["TRK_DISCARDED"] == 0


def test_next_header_closes_open_event():
    # No tlast at all: the next event's header closes this one with truncated
    beats = [header(TEST, 2)] + objects(TEST + 1, [TRACK] * 2, last=False)
    result, event = run_with({0: beats})
    assert raised(event, 0) == {"truncated"} and event.built == 2
    following = next(item for item in result.events if item.phase0 == TEST + 48)
    assert not raised(following, 0)


def test_beats_outside_events_are_discarded():
    stray = objects(TEST + 20, [TRACK] * 3)
    result, event = run_with({0: [header(TEST, 0, last=True)] + stray})
    assert not raised(event, 0)
    assert result.counters["TRK_DISCARDED"] == 3
