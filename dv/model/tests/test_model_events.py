import numpy as np
import pytest

from gpf_model import Model, Trace
from gpf_model.formats import Track, unpack_candidate, unpack_frame_header
from gpf_model.generator import DEFAULT_GEOMETRY, Generator, random_lags, stream
from reference import SPEC_RESET, reference_event, word_matches

FIRST = 30


def run_stream(events, lags=None, apb=()):
    beats = stream(events, FIRST, lags)
    end = FIRST + 48 * (len(events) + 4) + 260
    return Model().run(Trace(ready_cycle=0, beats=beats, apb=list(apb), end_cycle=end))


@pytest.mark.parametrize("seed", ["mixed", "pileup", "jets"])
def test_conservation_and_reference(seed):
    generator = Generator(seed)
    events = generator.mixed(0, 120)
    lags = random_lags(np.random.default_rng(len(seed)), len(events))
    result = run_stream(events, lags)
    processed = result.events[:len(events) - 1]
    assert len(processed) == len(events) - 1
    for source, event in zip(events[1:], processed):
        assert event.built == event.emitted + event.truncated + event.suppressed
        _rows, built, suppressed, survivors = reference_event(source)
        assert (event.built, event.suppressed) == (built, suppressed)
        words = event.words[1:1 + event.emitted]
        assert len(words) == len(survivors)
        for word, expected in zip(words, survivors):
            assert word_matches(unpack_candidate(word), expected), (hex(word), expected)
        assert unpack_frame_header(event.words[0]).bx == source.bx
    counters = result.counters
    assert counters["CAND_BUILT"] == (counters["CAND_EMITTED"] + counters["CAND_TRUNCATED"]
                                      + counters["CAND_SUPPRESSED"])
    assert sum(event.built for event in result.events) == counters["CAND_BUILT"]


def test_full_occupancy_and_overflow_pt():
    generator = Generator("occupancy")
    events = [generator.empty(0)] + [generator.full_occupancy(6 * n) for n in range(1, 6)]
    overflow = generator.pt_overflow(36)
    overflow.tracks[0] = Track(pt=0xFFFF, eta=0, phi=0, z0=overflow.vertex.z0, charge=0)
    overflow.tracks[1] = Track(pt=0xFFFE, eta=1, phi=0, z0=overflow.vertex.z0, charge=1)
    result = run_stream(events + [overflow])
    for event in result.events[:5]:
        assert [len(event.objects[name]) for name in ("TRK", "HAD", "EM", "MU")] == [32, 24, 16, 4]
        assert not any(any(flags.values()) for flags in event.flags.values())
    event = result.events[5]
    first, second = (unpack_candidate(word) for word in event.words[1:3])
    assert (first.pt, first.pid, first.eta) == (16383, 2, 0)
    assert (second.pt, second.pid, second.eta) == (16383, 3, 1)


def test_geometry_from_commit():
    geometry = dict(DEFAULT_GEOMETRY, center_eta=-400, center_phi=650, core_eta_half=100, halo_eta=40,
                    core_phi_half=60, halo_phi=30)
    apb = [(2, True, 0x040, ((650 & 0x7FF) << 16) | (-400 & 0xFFF), 0xF),
           (3, True, 0x044, (60 << 16) | 100, 0xF),
           (4, True, 0x048, (30 << 16) | 40, 0xF),
           (5, True, 0x04C, 0, 0x1),
           (6, True, 0x050, 9, 0xF),
           (7, True, 0x00C, 1, 0x1)]
    config = dict(SPEC_RESET, **geometry, chs_enable=0, thr_hadron=9)
    generator = Generator("wrap", geometry)
    events = [generator.empty(0)] + [generator.pileup(6 * n, pileup_tracks=26, pv_tracks=6) for n in range(1, 30)]
    result = run_stream(events, apb=apb)
    assert result.events[0].config["center_phi"] == 650 and result.events[0].config["chs_enable"] == 0
    for source, event in zip(events[1:], result.events):
        _rows, built, suppressed, survivors = reference_event(source, config)
        assert (event.built, event.suppressed, event.emitted) == (built, suppressed, len(survivors))
        for word, expected in zip(event.words[1:1 + event.emitted], survivors):
            assert word_matches(unpack_candidate(word), expected), (hex(word), expected)
