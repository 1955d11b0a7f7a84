import zlib

import numpy as np
import pytest

from gpf_model import Model, Trace
from gpf_model.formats import ID_HMINUS, ID_HPLUS, ID_NEUTRAL, unpack_candidate
from gpf_model.generator import Generator, random_lags, stream
from gpf_model.regs import RESET_CONFIG, config_writes
from harness import cluster, run_event, track
from reference import reference_event, reference_puppi, word_matches

FIRST = 30
LOCK = FIRST + 48           # phase 0 of the first processed event
PUP_THR_HADRON, PUP_SUPPRESS, COMMIT, CTRL = 0x0B4, 0x0B0, 0x00C, 0x008
PUP_FRAMES, PUP_FRAMES_DROPPED, APB_ERRORS = 0x328, 0x32C, 0x314


def frame_bytes(words):
    return b"".join(word.to_bytes(8, "little") for word in words[:47]) + (words[47] & 0xFFFFFFFF).to_bytes(4, "little")


def run_stream(events, settings=None, lags=None, apb=(), out=None, pup=None, extra=0):
    writes = config_writes(dict(RESET_CONFIG, **settings), 1) if settings else []
    beats = stream(events, FIRST, lags)
    end = FIRST + 48 * (len(events) + 4) + 260 + extra
    return Model().run(Trace(ready_cycle=0, beats=beats, apb=writes + list(apb), end_cycle=end,
                             out_transfers=out, pup_transfers=pup))


def read(cycle, address):
    return (cycle, False, address, 0, 0)


def write(cycle, address, data, strobes=0xF):
    return (cycle, True, address, data, strobes)


# FINDING P1
def test_streams_suppress_different_candidates():
    # Two core tracks at z0 100 are off the vertex at z0 0 and kept by the main lane because chs_enable is 0.
    # The halo track (pt 14, z0 0) is the only PV lane and builds no candidate. The core cluster of pt 400 is
    # 2500 from it in dR2, past had_dr2_max and inside r0_sq, so its remainder stays 400, above the cut of
    # 32 * had_res[6] = 2048 over 16.
    #
    # Cone term: e = 11, m = 625 - 512 = 113, RECIP[113] = round(2^20 / 1251) = 838, p = 196, pe = 7,
    # pm = 3136, T = (3136 * 838) >> 9 = 5132. Alpha: E = 12, q = 641 - 512 = 129, LN[129] = 14777,
    # alpha = (12 * 45426 + 14777 - 287060 + 128) >> 8 = 1066. Band 0, d = 42, inv = 65536,
    # i = (42 * 65536 + 2^17) >> 18 = 11, PROB[11] = round(17.53) = 18.
    #
    # Weight 18 lies between pup_weight_threshold (16) and weight_threshold (26). The weighted pt is
    # (400 * 18 + 128) >> 8 = 28, output pt 14.
    event = run_event(tracks=[track(80, -100, 40, z0=100), track(80, -100, -40, z0=100, charge=0),
                              track(14, 200, 0, z0=0)],
                      hadronic=[cluster(400, 150, 0)], chs_enable=0)
    neutral = event.neutrals[0]
    assert (neutral["index"], neutral["sum"], neutral["alpha"], neutral["weight"]) == (32, 5132, 1066, 18)
    assert neutral["weighted_pt"] == 28 and neutral["lanes"] == (2,)

    assert event.built == 3
    assert (event.emitted, event.truncated, event.suppressed) == (2, 0, 1)
    assert (event.pup_emitted, event.pup_truncated, event.pup_suppressed) == (1, 0, 2)
    assert [unpack_candidate(word).pid for word in event.emitted_words] == [ID_HMINUS, ID_HPLUS]
    (word,) = event.pup_emitted_words
    fields = unpack_candidate(word)
    assert (fields.pid, fields.pt, fields.eta, fields.phi, fields.weight) == (ID_NEUTRAL, 14, 150, 0, 18)

    header, trailer = event.pup_words[0], event.pup_words[47]
    assert (header >> 16) & 0x7F == 3 and (header >> 24) & 0x7F == 1 and header >> 56 == 0xC3
    assert trailer & 0xFF == 2 and (trailer >> 8) & 0xFF == 0 and (trailer >> 24) & 0xFF == 0x3C
    assert event.pup_words[1] == word and event.pup_words[2:47] == [0] * 45


def test_charged_off_vertex_never_in_stream():
    # With chs_enable 1 the main lane drops the off-vertex track too, the PUPPI stream does so in both cases
    for chs in (0, 1):
        event = run_event(tracks=[track(80, 0, 0, z0=3), track(80, 50, 0, z0=40)], chs_enable=chs)
        assert event.pup_emitted == 1 and event.pup_suppressed == 1
        assert unpack_candidate(event.pup_emitted_words[0]).pv == 1
        assert event.suppressed == chs


def test_stream_thresholds_at_their_limit():
    # Output pt 40 against a PUPPI hadron threshold of 40 (kept) and 41 (suppressed), main threshold apart
    for threshold, kept in ((40, 1), (41, 0)):
        event = run_event(tracks=[track(80, 0, 0)], pup_thr_hadron=threshold, thr_hadron=60)
        assert (event.emitted, event.pup_emitted) == (0, kept)


# SELECTION AGAINST THE REFERENCE
# Settings, and the generator seed that makes the events for them
SETTINGS = {
    "reset": {},
    "chs_off_low": dict(chs_enable=0, pup_weight_threshold=0, pup_thr_hadron=0, pup_thr_electron=0,
                        pup_thr_muon=0, pup_thr_neutral=0, pup_thr_photon=0),
    "strict": dict(pup_weight_threshold=200, pup_thr_hadron=12, pup_thr_electron=3, pup_thr_muon=30,
                   pup_thr_neutral=9, pup_thr_photon=2, weight_threshold=0),
    "weight_256": dict(pup_weight_threshold=256, chs_enable=0, thr_neutral=0, thr_photon=0),
    "weight_257": dict(pup_weight_threshold=257, weight_threshold=0),
}
SEED = {"reset": "mixed", "chs_off_low": "pileup", "strict": "jets", "weight_256": "leptons", "weight_257": "wrap"}


@pytest.mark.parametrize("name", list(SETTINGS))
def test_selection_against_reference(name):
    settings = SETTINGS[name]
    config = dict(RESET_CONFIG, **settings)
    generator = Generator(SEED[name])
    events = generator.mixed(0, 60)
    result = run_stream(events, settings, random_lags(np.random.default_rng(len(name)), len(events)))
    processed = result.events[:len(events) - 1]
    assert len(processed) == len(events) - 1

    differ = 0
    for source, event in zip(events[1:], processed):
        assert event.config == config
        rows, built, _suppressed, _kept = reference_event(source, config)
        expected, suppressed, truncated = reference_puppi(rows, config)
        assert event.built == built
        assert (event.pup_suppressed, event.pup_truncated, event.pup_emitted) == (suppressed, truncated,
                                                                                   len(expected))
        assert event.built == event.pup_emitted + event.pup_truncated + event.pup_suppressed
        words = event.pup_words[1:1 + event.pup_emitted]
        for word, row in zip(words, expected):
            assert word_matches(unpack_candidate(word), row), (hex(word), row)
        differ += event.pup_suppressed != event.suppressed
    if settings:
        assert differ, "no event where the two streams suppress different numbers"


def test_stream_truncates_at_46():
    # The region is all core, every cluster remainder builds a neutral, and every neutral with a PV lane in
    # its cone weighs 256
    settings = dict(SETTINGS["chs_off_low"], res_k=0, rmin_sq=0, r0_sq=65535, puppi_median=(-32768,) * 4,
                    puppi_rms=(0,) * 4, core_eta_half=244, core_phi_half=152, halo_eta=0, halo_phi=0,
                    pup_thr_photon=10)
    generator = Generator("occupancy")
    events = [generator.empty(0)] + [generator.full_occupancy(6 * n) for n in range(1, 12)]
    result = run_stream(events, settings)
    config = dict(RESET_CONFIG, **settings)
    truncating = [event for event in result.events if event.pup_truncated]
    assert truncating, "no event with more than 46 PUPPI candidates"
    for source, event in zip(events[1:], result.events):
        rows = reference_event(source, config)[0]
        expected, _suppressed, truncated = reference_puppi(rows, config)
        assert event.pup_truncated == truncated
        if truncated:
            assert event.pup_emitted == 46
            assert [unpack_candidate(word).pt for word in event.pup_emitted_words] == [row["out_pt"]
                                                                                        for row in expected]


# FRAME
def test_frame_layout_and_crc():
    generator = Generator("mixed")
    events = generator.mixed(0, 40)
    result = run_stream(events, SETTINGS["chs_off_low"])
    assert len(result.pup_frames) == len(result.frames) == len(result.events)
    for event, main, pup in zip(result.events, result.frames, result.pup_frames):
        assert pup is event.pup_words and main is event.words
        assert pup[47] >> 32 == zlib.crc32(frame_bytes(pup))
        assert main[47] >> 32 == zlib.crc32(frame_bytes(main))

        # Header: crossing, built, link flags and vertex missing shared, emitted, dropped and tag own
        shared = 0xFFF | 0x7F << 16 | 0xFFFFF << 32 | 1 << 52
        assert pup[0] & shared == main[0] & shared
        assert (pup[0] >> 24) & 0x7F == event.pup_emitted and (pup[0] >> 53) & 1 == 0
        assert pup[0] >> 56 == 0xC3 and main[0] >> 56 == 0xA5
        assert pup[0] & (0xF << 12 | 1 << 23 | 1 << 31 | 3 << 54) == 0

        # Trailer
        trailer = pup[47]
        assert (trailer & 0xFF, (trailer >> 8) & 0xFF) == (event.pup_suppressed, event.pup_truncated)
        assert (trailer >> 16) & 0xFF == 0 and (trailer >> 24) & 0xFF == 0x3C and (main[47] >> 24) & 0xFF == 0x5A

        # Slots
        assert pup[1:1 + event.pup_emitted] == event.pup_emitted_words
        assert all(word != 0 for word in event.pup_emitted_words)
        assert pup[1 + event.pup_emitted:47] == [0] * (46 - event.pup_emitted)


def test_candidate_word_is_the_main_word():
    # With chs_enable 1 and the same thresholds the two selections agree, so the slots are the same
    settings = dict(weight_threshold=16, thr_hadron=7, thr_electron=7, thr_muon=7, thr_neutral=7, thr_photon=7,
                    pup_thr_hadron=7, pup_thr_electron=7, pup_thr_muon=7, pup_thr_neutral=7, pup_thr_photon=7)
    events = Generator("jets").mixed(0, 30)
    result = run_stream(events, settings)
    assert any(event.emitted for event in result.events)
    for event in result.events:
        assert event.pup_emitted_words == event.emitted_words
        assert (event.pup_suppressed, event.pup_truncated) == (event.suppressed, event.truncated)
        assert event.pup_words[1:] == event.words[1:47] + [event.pup_words[47]]


# DROP RULE PER LANE
def lane_events(count=8):
    return [Generator("pileup").pileup(6 * index) for index in range(count)]


def stalled_transfers(count, first_header, sent_before):
    """Transfers with only sent_before words leaving before the third decision, then steady from there."""
    third = LOCK + 96 + 253
    transfers = list(range(first_header, first_header + sent_before))
    return transfers + list(range(third, third + 48 * count + 400))


@pytest.mark.parametrize("stalled", ["out", "pup"])
def test_drop_on_one_lane_only(stalled):
    events = lane_events()
    transfers = stalled_transfers(len(events), LOCK + 256, 47)
    lanes = {"out": None, "pup": None, stalled: transfers}
    result = run_stream(events, out=lanes["out"], pup=lanes["pup"])
    main = [event.dropped for event in result.events]
    pup = [event.pup_dropped for event in result.events]
    hit, free = (main, pup) if stalled == "out" else (pup, main)
    assert hit[:4] == [False, False, True, False] and not any(hit[4:])
    assert not any(free)

    third, fourth = result.events[2], result.events[3]
    hit_words = (lambda event: event.words) if stalled == "out" else (lambda event: event.pup_words)
    free_words = (lambda event: event.pup_words) if stalled == "out" else (lambda event: event.words)
    assert hit_words(third) is None and free_words(third) is not None
    assert (hit_words(fourth)[0] >> 53) & 1 == 1 and (free_words(fourth)[0] >> 53) & 1 == 0
    assert (hit_words(result.events[1])[0] >> 53) & 1 == 0

    counters = result.counters
    decided = len(result.events)
    dropped = ("FRAMES_DROPPED", "PUP_FRAMES_DROPPED")
    written = ("FRAMES", "PUP_FRAMES")
    index = 0 if stalled == "out" else 1
    assert counters[dropped[index]] == 1 and counters[written[index]] == decided - 1
    assert counters[dropped[1 - index]] == 0 and counters[written[1 - index]] == decided
    assert len(result.frames if stalled == "out" else result.pup_frames) == decided - 1


def test_pup_lane_limit_at_48_words():
    # 48 words gone before the third decision leave exactly 48 waiting, so the frame is written
    events = lane_events()
    written = run_stream(events, pup=stalled_transfers(len(events), LOCK + 256, 48))
    assert not any(event.pup_dropped for event in written.events)
    dropped = run_stream(events, pup=stalled_transfers(len(events), LOCK + 256, 47))
    assert [event.pup_dropped for event in dropped.events][:3] == [False, False, True]


def test_both_lanes_drop_each_their_own():
    events = lane_events()
    out = stalled_transfers(len(events), LOCK + 256, 47)
    pup = stalled_transfers(len(events), LOCK + 256, 10)
    result = run_stream(events, out=out, pup=pup)
    assert [event.dropped for event in result.events][:4] == [False, False, True, False]
    assert [event.pup_dropped for event in result.events][:4] == [False, False, True, False]
    assert result.counters["FRAMES_DROPPED"] == result.counters["PUP_FRAMES_DROPPED"] == 1


# REGISTERS AND COUNTERS
def test_pup_settings_follow_the_commit():
    events = Generator("mixed").mixed(0, 12)
    phase0 = LOCK + 48 * 3
    apb = [write(phase0 - 20, PUP_THR_HADRON, 25), write(phase0 - 19, PUP_SUPPRESS, 100 << 16),
           write(phase0, COMMIT, 1), write(phase0 + 1, PUP_THR_HADRON, 7), read(phase0 + 2, PUP_THR_HADRON),
           read(phase0 + 3, PUP_SUPPRESS), read(phase0 + 600, APB_ERRORS)]
    result = run_stream(events, apb=apb)
    assert result.apb_responses[3] == (0, 1)
    assert result.apb_responses[4] == (25, 0) and result.apb_responses[5] == (100 << 16, 0)
    assert result.apb_responses[6] == (1, 0)
    by_phase0 = {event.phase0: event.config for event in result.events}
    assert by_phase0[phase0 - 48]["pup_thr_hadron"] == 4 and by_phase0[phase0 - 48]["pup_weight_threshold"] == 16
    for later in (phase0, phase0 + 48, phase0 + 480):
        assert by_phase0[later]["pup_thr_hadron"] == 25 and by_phase0[later]["pup_weight_threshold"] == 100


def test_pup_counters_sum_the_events():
    events = Generator("leptons").mixed(0, 30)
    result = run_stream(events, SETTINGS["strict"])
    counters = result.counters
    assert counters["PUP_CAND_EMITTED"] == sum(event.pup_emitted for event in result.events)
    assert counters["PUP_CAND_TRUNCATED"] == sum(event.pup_truncated for event in result.events)
    assert counters["PUP_CAND_SUPPRESSED"] == sum(event.pup_suppressed for event in result.events)
    assert counters["PUP_FRAMES"] == len(result.events) and counters["PUP_FRAMES_DROPPED"] == 0
    assert counters["CAND_BUILT"] == (counters["PUP_CAND_EMITTED"] + counters["PUP_CAND_TRUNCATED"]
                                      + counters["PUP_CAND_SUPPRESSED"])
    assert counters["PUP_CAND_EMITTED"] != counters["CAND_EMITTED"]


def test_clear_keeps_the_pup_increment_of_its_cycle():
    events = Generator("mixed").mixed(0, 12)
    decision = LOCK + 48 * 4 + 253
    apb = [read(decision - 1, PUP_FRAMES), write(decision, CTRL, 1), read(decision + 1, PUP_FRAMES),
           read(decision + 2, PUP_FRAMES_DROPPED), read(decision + 1 + 48, PUP_FRAMES)]
    result = run_stream(events, apb=apb)
    assert result.apb_responses[0] == (4, 0)
    assert result.apb_responses[2] == (1, 0)
    assert result.apb_responses[3] == (0, 0)
    assert result.apb_responses[4] == (2, 0)
    assert result.counters["PUP_FRAMES"] == len(result.events) - 4
    assert result.counters["PUP_CAND_SUPPRESSED"] == sum(event.pup_suppressed for event in result.events[4:])
