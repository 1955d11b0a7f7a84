import copy
import math
import zlib

import numpy as np
import pytest

from gpf_model import Model, Trace
from gpf_model.accuracy import mht_accuracy
from gpf_model.cases import saturated_jet, seed_grid
from gpf_model.formats import OutputCandidate, pack_candidate
from gpf_model.generator import EventObjects, Generator, stream
from gpf_model.jets import (CORDIC_ANGLES, CORDIC_GAIN, QUARTER_WAVE, build_jet_frame, cordic, cos_sin, delta_r2,
                            jet_frame_crc, quadrant_fold, run_jets, unpack_jet_header, unpack_jet_sums,
                            unpack_jet_trailer, unpack_jet_word)
from gpf_model.regs import RESET_CONFIG, config_writes
from gpf_model.textbook import check_jet_frame, check_jets_against_textbook, textbook_jets
from reference import SPEC_RESET

FIRST = 30
LOCK = FIRST + 48           # phase 0 of the first processed event
JET_SEED, JET_CONE, JET_HT, COMMIT, CTRL, VERSION = 0x0C8, 0x0CC, 0x0D0, 0x00C, 0x008, 0x004
JET_FRAMES, JET_FRAMES_DROPPED, JET_JETS, JET_UNCLUSTERED, JET_LOST_SEEDS = 0x360, 0x364, 0x368, 0x36C, 0x370
NO_FLAGS = {link: {name: False for name in ("bx_mismatch", "truncated", "overlong", "missing", "framing")}
            for link in range(4)}


def candidate(pt, eta, phi, pid=3):
    return pack_candidate(OutputCandidate(pt=pt, eta=eta, phi=phi, pid=pid, pv=1))


def jets_of(rows, **settings):
    """run_jets over candidates given as (pt, eta, phi), in the order given."""
    words = [candidate(*row) for row in rows]
    return run_jets(words, len(words), dict(RESET_CONFIG, **settings))


def members(outcome):
    return [jet.constituents for jet in outcome.jets]


def read(cycle, address):
    return (cycle, False, address, 0, 0)


def write(cycle, address, data, strobes=0xF):
    return (cycle, True, address, data, strobes)


def run_stream(events, settings=None, apb=(), jet=None, pup=None, end=None):
    writes = config_writes(dict(RESET_CONFIG, **settings), 1) if settings else []
    end = FIRST + 48 * (len(events) + 4) + 400 if end is None else end
    return Model().run(Trace(ready_cycle=0, beats=stream(events, FIRST), apb=writes + list(apb), end_cycle=end,
                             pup_transfers=pup, jet_transfers=jet))


def crc32_bitwise(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0xEDB88320 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


# TABLE AND ANGLES
def test_quarter_wave_table():
    assert len(QUARTER_WAVE) == 361
    assert (QUARTER_WAVE[0], QUARTER_WAVE[360], QUARTER_WAVE[240]) == (16384, 0, 8192)
    assert QUARTER_WAVE[180] == 11585          # 16384 / sqrt(2) = 11585.24
    assert QUARTER_WAVE[120] == 14189          # 16384 * sqrt(3) / 2 = 14188.96
    assert all(later <= earlier for earlier, later in zip(QUARTER_WAVE, QUARTER_WAVE[1:]))

    # No entry lies near a rounding tie, so float64 cos gives the table the hardware holds
    fractions = [16384 * math.cos(n * math.pi / 720) % 1 for n in range(361)]
    assert all(abs(fraction - 0.5) > 1e-6 for fraction in fractions)


def test_cos_sin_by_quadrant():
    q180 = QUARTER_WAVE[180]
    expected = {0: (16384, 0), 360: (0, 16384), -360: (0, -16384), -720: (-16384, 0), 540: (-q180, q180),
                -540: (-q180, -q180), 180: (q180, q180), -180: (q180, -q180),
                719: (-QUARTER_WAVE[1], QUARTER_WAVE[359])}
    for phi, pair in expected.items():
        assert cos_sin(phi) == pair, phi


def test_cordic_constants():
    assert CORDIC_ANGLES == tuple(round(math.atan(2.0 ** -i) * 720 * 64 / math.pi) for i in range(12))
    gain = math.prod(math.sqrt(1 + 4.0 ** -i) for i in range(12))
    assert abs(gain - 1.6467602) < 1e-7 and CORDIC_GAIN == round(65536 / gain)
    assert sum(CORDIC_ANGLES) == 25563


def test_quadrant_fold():
    assert quadrant_fold(5, -3) == (5, -3, 0)
    assert quadrant_fold(0, -7) == (0, -7, 0)
    assert quadrant_fold(-5, 3) == (3, 5, 23040)
    assert quadrant_fold(-5, 0) == (0, 5, 23040)
    assert quadrant_fold(-5, -3) == (3, -5, -23040)


def numpy_cordic(mhx, mhy):
    """The vectoring CORDIC over arrays, written again from the rule with a sign per step."""
    mhx, mhy = np.asarray(mhx, dtype=np.int64), np.asarray(mhy, dtype=np.int64)
    left = mhx < 0
    x = np.where(left, np.where(mhy >= 0, mhy, -mhy), mhx)
    y = np.where(left, np.where(mhy >= 0, -mhx, mhx), mhy)
    z = np.where(left, np.where(mhy >= 0, 23040, -23040), 0)
    for step, angle in enumerate((11520, 6801, 3593, 1824, 916, 458, 229, 115, 57, 29, 14, 7)):
        sign = np.where(y >= 0, 1, -1)
        x, y, z = x + sign * (y >> step), y - sign * (x >> step), z + sign * angle
    magnitude = np.minimum(1048575, (x * 39797 + (1 << 23)) >> 24)
    phi = (z + 32) >> 6
    phi = np.where(phi >= 720, phi - 1440, np.where(phi < -720, phi + 1440, phi))
    return magnitude, phi


def test_cordic_against_numpy_transcription():
    rng = np.random.default_rng(4091)
    limit = 16 * 65535 * 256
    values = rng.integers(-limit, limit + 1, size=(3000, 2))
    values[:1000] >>= rng.integers(0, 28, size=(1000, 1))
    edges = np.array([[0, 0], [1, 0], [-1, 0], [0, 1], [0, -1], [-1, -1], [limit, -limit], [-limit, limit],
                      [-limit, -limit], [-limit, 0], [0, -limit]])
    values = np.concatenate([values, edges])
    magnitude, phi = numpy_cordic(values[:, 0], values[:, 1])
    for (mhx, mhy), want_magnitude, want_phi in zip(values.tolist(), magnitude.tolist(), phi.tolist()):
        assert cordic(mhx, mhy)[:2] == (want_magnitude, want_phi), (mhx, mhy)


def test_mht_saturates():
    assert cordic(1 << 30, 0)[0] == 1048575
    assert cordic(-(1 << 30), -(1 << 30))[0] == 1048575


# CONE
def test_cone_limit_is_inclusive():
    # 2500 = 50^2 = 30^2 + 40^2, so both points sit exactly on the limit
    outcome = jets_of([(100, 0, 0), (10, 30, 40), (9, 50, 0), (8, 0, -50), (7, 30, 41), (6, -50, 1)],
                      cone_dr2=2500)
    assert delta_r2(30, 41, 0, 0) == 2581 and delta_r2(-50, 1, 0, 0) == 2501
    assert members(outcome) == [[0, 1, 2, 3]]
    assert outcome.unclustered == [4, 5] and outcome.lost_seeds == []
    assert outcome.jets[0].pt == 100 + 10 + 9 + 8


def test_default_cone_around_its_limit():
    # 8404 is no sum of two squares, 8402 = 91^2 + 11^2 is the largest below it
    outcome = jets_of([(100, 0, 0), (10, 91, 11), (9, -91, -11), (8, 91, 12), (7, 0, 92)])
    assert members(outcome) == [[0, 1, 2]]
    assert outcome.unclustered == [3, 4]


def test_overlapping_cones_join_the_first_seed():
    # Slot 2 is nearer the second seed and slot 3 is in both cones, both join the first
    outcome = jets_of([(100, 0, 0), (90, 100, 0), (15, 60, 0), (12, 50, 0), (11, 150, 0)])
    assert members(outcome) == [[0, 2, 3], [1, 4]]
    assert [(jet.eta, jet.phi) for jet in outcome.jets] == [(0, 0), (100, 0)]


def test_phi_wraps_across_pi():
    outcome = jets_of([(100, 0, 715), (50, 0, -715), (40, 5, -720), (30, 0, -5)])
    assert members(outcome) == [[0, 1, 2], [3]]
    outcome = jets_of([(100, 0, -720), (50, 0, 719), (40, 0, 630), (30, 0, -630)])
    assert members(outcome) == [[0, 1, 2, 3]]

    # A difference of exactly 720 wraps to -720 and is clamped, so it is outside every cone
    outcome = jets_of([(100, 0, -360), (50, 0, 360)], cone_dr2=65535)
    assert delta_r2(0, 360, 0, -360) == 65536
    assert members(outcome) == [[0], [1]]


def test_clamp_with_the_widest_cone():
    outcome = jets_of([(100, 0, 0), (10, 255, 0), (9, 181, 181), (8, 256, 0), (7, 0, 256), (6, -2000, 0),
                       (5, 0, 700)], cone_dr2=65535, seed_threshold=20)
    assert delta_r2(181, 181, 0, 0) == 65522 and delta_r2(-2000, 0, 0, 0) == 65536
    assert members(outcome) == [[0, 1, 2]]
    assert outcome.unclustered == [3, 4, 5, 6]


# SEEDS
def test_seventeen_seeds():
    # Seeds 250 apart in eta, then a seed-sized candidate in the cone of seed 3, then a soft stray
    rows = [(200 - index, -2000 + 250 * index, 0) for index in range(17)]
    rows += [(30, -2000 + 250 * 3, 40), (5, 0, 500)]
    outcome = jets_of(rows)
    assert len(outcome.jets) == 16
    assert outcome.lost_seeds == [16] and outcome.unclustered == [16, 18]
    assert members(outcome)[3] == [3, 17]
    assert all(members(outcome)[index] == [index] for index in range(16) if index != 3)

    words = build_jet_frame(6, outcome, len(rows), NO_FLAGS, False, False)
    header, trailer = unpack_jet_header(words[0]), unpack_jet_trailer(words[19])
    assert (header.jets, header.lost_seed, header.emitted) == (16, 1, 19)
    assert (trailer.unclustered, trailer.lost_seeds) == (2, 1)


def test_seed_threshold_and_nothing_above_it():
    outcome = jets_of([(19, 0, 0), (19, 300, 0), (4, 0, 1)])
    assert outcome.jets == [] and outcome.unclustered == [0, 1, 2] and outcome.lost_seeds == []
    assert (outcome.ht, outcome.mhx, outcome.mhy, outcome.mht, outcome.mht_phi, outcome.ht_jets) == (0, 0, 0, 0, 399, 0)

    outcome = jets_of([(20, 0, 0), (19, 300, 0), (4, 0, 1)])
    assert members(outcome) == [[0, 2]] and outcome.unclustered == [1]


def test_empty_event():
    outcome = run_jets([], 0, RESET_CONFIG)
    assert (outcome.ht, outcome.mhx, outcome.mhy, outcome.mht, outcome.mht_phi) == (0, 0, 0, 0, 399)
    words = build_jet_frame(12, outcome, 0, NO_FLAGS, False, False)
    assert words[1:17] == [0] * 16 and words[18] == 0
    assert unpack_jet_sums(words[17], words[18]) == unpack_jet_sums(399 << 40, 0)


# JET PT AND HT
def test_pt_saturation():
    exact = jets_of([(16383, 0, 0)] * 4 + [(3, 0, 1)])
    over = jets_of([(16383, 0, 0)] * 4 + [(4, 0, 1)])
    assert (exact.jets[0].pt, exact.jets[0].saturated, exact.jets[0].count) == (65535, False, 5)
    assert (over.jets[0].pt, over.jets[0].saturated, over.jets[0].count) == (65535, True, 5)
    assert over.jets[0].total == 65536

    word = unpack_jet_word(build_jet_frame(0, over, 5, NO_FLAGS, False, False)[1])
    assert (word.pt, word.count, word.saturated, word.ht) == (65535, 5, 1, 1)


def test_ht_jet_selection():
    rows = [(300, -551, -600), (200, -550, -300), (200, 551, 600), (120, 550, 0), (119, -550, 300)]
    outcome = jets_of(rows, cone_dr2=100)
    assert [jet.ht for jet in outcome.jets] == [False, True, False, True, False]
    assert [jet.pt for jet in outcome.jets] == [300, 200, 200, 120, 119]
    assert outcome.ht == 320 and outcome.ht_jets == 2

    outcome = jets_of(rows, cone_dr2=100, ht_threshold=0, ht_eta=2047)
    assert outcome.ht == 939 and outcome.ht_jets == 5


def test_mht_components_round_down():
    # C = Q(1) = 16384 and S = Q(359) = 71, so SX = 49152 and SY = 213
    outcome = jets_of([(3, 0, 1)], seed_threshold=1, ht_threshold=0)
    assert QUARTER_WAVE[1] == 16384 and QUARTER_WAVE[359] == 71
    assert (outcome.sx, outcome.sy) == (49152, 213)
    assert (outcome.mhx, outcome.mhy) == (-768, -4)


@pytest.mark.parametrize("jet_phi, mht_phi", [(0, -720), (360, -360), (-360, 360), (-720, 0), (180, -540),
                                             (-180, 540), (540, -180), (-540, 180)])
def test_mht_along_axes_and_diagonals(jet_phi, mht_phi):
    outcome = jets_of([(400, 0, jet_phi)])
    assert outcome.mht_phi == mht_phi
    assert abs(outcome.mht - 400) <= 1
    assert outcome.ht == 400 and outcome.ht_jets == 1


def test_opposite_jets_cancel():
    outcome = jets_of([(400, 0, 100), (400, 0, -620)])
    assert (outcome.mhx, outcome.mhy, outcome.mht) == (0, 0, 0) and outcome.mht_phi == 399


# FRAME
def test_frame_layout_and_crc():
    rng = np.random.default_rng(2718)
    for trial in range(30):
        count = int(rng.integers(0, 30))
        rows = sorted(((int(rng.integers(1, 16384)), int(rng.integers(-1200, 1200)), int(rng.integers(-720, 720)))
                       for _ in range(count)), key=lambda row: -row[0])
        outcome = jets_of(rows, cone_dr2=int(rng.integers(0, 20000)), seed_threshold=int(rng.integers(0, 400)),
                          ht_threshold=int(rng.integers(0, 2000)))
        flags = {link: {name: bool(rng.integers(0, 2)) for name in NO_FLAGS[0]} for link in range(4)}
        halo = {"minus": bool(trial % 2), "plus": bool(trial % 3 == 0)}
        bx = int(rng.integers(0, 3564))
        words = build_jet_frame(bx, outcome, count, flags, trial % 4 == 0, trial % 5 == 0, halo)
        assert len(words) == 20

        header = unpack_jet_header(words[0])
        assert (header.bx, header.jets, header.emitted, header.tag) == (bx, len(outcome.jets), count, 0x96)
        assert header.lost_seed == int(bool(outcome.lost_seeds))
        assert (header.vtx_missing, header.dropped) == (int(trial % 4 == 0), int(trial % 5 == 0))
        assert (header.halo_minus, header.halo_plus) == (int(halo["minus"]), int(halo["plus"]))
        for link in range(4):
            assert header.flags[link] == tuple(int(flags[link][name]) for name in NO_FLAGS[0])
        assert words[0] & (0xF << 12 | 0x3 << 21 | 1 << 31) == 0

        for jet, word in zip(outcome.jets, words[1:17]):
            fields = unpack_jet_word(word)
            assert (fields.pt, fields.eta, fields.phi, fields.count) == (jet.pt, jet.eta, jet.phi, jet.count)
            assert (fields.saturated, fields.ht) == (int(jet.saturated), int(jet.ht))
            assert word >> 47 == 0 and word != 0
        assert words[1 + len(outcome.jets):17] == [0] * (16 - len(outcome.jets))

        sums = unpack_jet_sums(words[17], words[18])
        assert (sums.ht, sums.mht, sums.mht_phi, sums.ht_jets) == (outcome.ht, outcome.mht, outcome.mht_phi,
                                                                    outcome.ht_jets)
        assert (sums.mhx, sums.mhy) == (outcome.mhx, outcome.mhy) and words[17] >> 56 == 0

        trailer = unpack_jet_trailer(words[19])
        assert (trailer.unclustered, trailer.lost_seeds, trailer.tag) == (len(outcome.unclustered),
                                                                           len(outcome.lost_seeds), 0x69)
        assert (words[19] >> 16) & 0xFF == 0
        data = b"".join(word.to_bytes(8, "little") for word in words[:19]) + (words[19] & 0xFFFFFFFF).to_bytes(
            4, "little")
        assert len(data) == 156 and trailer.crc == zlib.crc32(data) == jet_frame_crc(words)
        if trial < 3:
            assert trailer.crc == crc32_bitwise(data)


# TEXTBOOK AND ACCURACY
SETTINGS = {
    "reset": {},
    "crowded": dict(seed_threshold=2, cone_dr2=30, ht_threshold=10),
    "wide": dict(seed_threshold=8, cone_dr2=40000, ht_threshold=0, ht_eta=2047),
    "strict": dict(seed_threshold=60, cone_dr2=2000, ht_threshold=200, ht_eta=300),
}


def random_events():
    events = Generator("physics").physics_run(0, 60)
    return events + Generator("occupancy").mixed((events[-1].bx + 6) % 3564, 40)


@pytest.mark.parametrize("name", list(SETTINGS))
def test_random_events_against_textbook(name):
    events = random_events()
    result = run_stream(events, SETTINGS[name])
    decided = [event for event in result.events if event.jet_decided]
    assert len(decided) >= len(events) - 1
    for event in decided:
        assert event.config == dict(RESET_CONFIG, **SETTINGS[name])
        assert check_jets_against_textbook(event) == [], event.bx
        total = sum(jet.count for jet in event.jet.jets) + len(event.jet.unclustered)
        assert total == event.pup_emitted

    jets = [jet for event in decided for jet in event.jet.jets]
    assert jets, "no jets"
    if name == "crowded":
        assert any(event.jet.lost_seeds for event in decided), "no lost seed"
    if name == "wide":
        assert any(jet.count > 3 for jet in jets)
    if name == "strict":
        assert any(event.jet.unclustered for event in decided)


def test_textbook_catches_a_wrong_outcome():
    events = Generator("physics").physics_run(0, 12)
    result = run_stream(events)
    event = next(event for event in result.events if len(event.jet.jets) >= 2 and event.jet_words)
    assert check_jets_against_textbook(event) == []

    swapped = copy.deepcopy(event)
    swapped.jet.jets[0], swapped.jet.jets[1] = swapped.jet.jets[1], swapped.jet.jets[0]
    assert check_jets_against_textbook(swapped)

    words = list(event.jet_words)
    words[1] += 1
    assert check_jet_frame(words, event.pup_emitted_words, event.pup_emitted, event.config)


def test_textbook_flags_an_unsorted_stream():
    words = [candidate(10, 0, 0), candidate(50, 500, 0)]
    assert textbook_jets(words, 2, RESET_CONFIG).problems


def test_accuracy_over_random_events():
    events = Generator("physics").physics_run(0, 300)
    result = run_stream(events, dict(ht_threshold=40))
    frames = result.jet_frames
    report = mht_accuracy(frames)
    assert report.ht_misses == 0, report.text()
    assert report.hits + report.misses >= 200, report.text()
    assert report.fraction >= 0.99, report.text()


def test_accuracy_counts_a_miss():
    events = Generator("physics").physics_run(0, 30)
    frames = [list(words) for words in run_stream(events).jet_frames]
    report = mht_accuracy(frames)
    counted = report.hits
    assert counted and report.misses == 0

    def shifted(word):
        mht = (word >> 20) & 0xFFFFF
        return word & ~(0xFFFFF << 20) | (mht + 10 + mht // 20) << 20

    report = mht_accuracy([words[:17] + [shifted(words[17])] + words[18:] for words in frames])
    assert report.misses == counted and len(report.miss_lines) == counted


# MODEL: FRAMES AND TIMING
def test_one_jet_frame_per_event():
    events = Generator("physics").physics_run(0, 30)
    result = run_stream(events)
    assert len(result.jet_frames) == len(result.events)
    assert [event.jet_words for event in result.events] == result.jet_frames
    for event in result.events:
        assert event.jet_decided and not event.jet_dropped
        assert event.jet_decision_cycle == event.phase0 + 361 and event.jet_header_cycle == event.phase0 + 364
        header, pup = event.jet_words[0], event.pup_words[0]
        shared = 0xFFF | 0xFFFFF << 32 | 1 << 52 | 0x3 << 54
        assert header & shared == pup & shared
        assert (header >> 24) & 0x7F == (pup >> 24) & 0x7F == event.pup_emitted
        assert (header >> 53) & 1 == 0 and header >> 56 == 0x96
        assert event.jet_emitted == len(event.jet.jets) == (header >> 16) & 0x1F


def test_jet_decision_after_the_trace():
    events = Generator("physics").physics_run(0, 6)
    last = LOCK + 48 * 4
    result = run_stream(events, end=last + 300)
    event = next(event for event in result.events if event.phase0 == last)
    assert event.words is not None and not event.jet_decided and event.jet_words is None
    assert len(result.jet_frames) == sum(event.jet_decided for event in result.events)
    assert result.counters["JET_FRAMES"] == len(result.jet_frames)
    assert result.counters["FRAMES"] == len(result.events)


def stalled_jet_lane(sent_before, events):
    """t words leave before the third jet decision, the backlog right after it, later frames on time."""
    third = LOCK + 96 + 361
    transfers = list(range(LOCK + 364, LOCK + 364 + sent_before))
    backlog = 40 - sent_before + (20 if sent_before >= 20 else 0)
    transfers += list(range(third, third + backlog))
    for index in range(3, events):
        header = LOCK + 48 * index + 364
        transfers += list(range(header, header + 20))
    return transfers


@pytest.mark.parametrize("sent_before, written", [(20, True), (19, False)])
def test_jet_buffer_limit_at_20_words(sent_before, written):
    events = Generator("pileup").mixed(0, 8)
    reference = run_stream(events)
    result = run_stream(events, jet=stalled_jet_lane(sent_before, len(reference.events)))
    dropped = [event.jet_dropped for event in result.events]
    assert dropped[:3] == [False, False, not written] and not any(dropped[3:])
    assert all(event.jet_decided for event in result.events)
    assert result.frames == reference.frames and result.pup_frames == reference.pup_frames

    third, fourth = result.events[2], result.events[3]
    assert (third.jet_words is None) is not written
    assert (fourth.jet_words[0] >> 53) & 1 == int(not written)
    assert fourth.jet_words[1:] == reference.events[3].jet_words[1:19] + [fourth.jet_words[19]]
    assert result.counters["JET_FRAMES_DROPPED"] == int(not written)
    assert result.counters["JET_FRAMES"] == len(result.events) - int(not written)
    assert result.counters["JET_JETS"] == reference.counters["JET_JETS"]


def test_puppi_drop_keeps_the_jet_frame():
    events = Generator("physics").physics_run(0, 8)
    reference = run_stream(events)
    third = LOCK + 96 + 253
    pup = list(range(LOCK + 256, LOCK + 256 + 47)) + list(range(third, third + 48 * len(events) + 400))
    result = run_stream(events, pup=pup)
    event = result.events[2]
    assert event.pup_dropped and event.pup_words is None
    assert event.jet_words == reference.events[2].jet_words and event.jet.jets
    assert result.jet_frames == reference.jet_frames
    assert result.counters["PUP_FRAMES_DROPPED"] == 1 and result.counters["JET_FRAMES_DROPPED"] == 0


# MODEL: SETTINGS, REGISTERS AND COUNTERS
def test_jet_settings_follow_the_commit():
    events = Generator("physics").physics_run(0, 12)
    phase0 = LOCK + 48 * 3
    apb = [write(phase0 - 20, JET_SEED, 70), write(phase0 - 19, JET_CONE, 3000),
           write(phase0 - 18, JET_HT, (400 << 16) | 90), write(phase0, COMMIT, 1),
           write(phase0 + 1, JET_SEED, 5), read(phase0 + 2, JET_SEED), read(phase0 + 3, JET_HT),
           write(phase0 + 255, JET_SEED, 9), read(phase0 + 256, JET_SEED)]
    result = run_stream(events, apb=apb)
    assert result.apb_responses[4] == (0, 1)
    assert result.apb_responses[5] == (70, 0) and result.apb_responses[6] == ((400 << 16) | 90, 0)
    assert result.apb_responses[7] == (0, 0) and result.apb_responses[8] == (9, 0)

    by_phase0 = {event.phase0: event for event in result.events}
    before = by_phase0[phase0 - 48].config
    assert (before["seed_threshold"], before["cone_dr2"], before["ht_threshold"], before["ht_eta"]) == (20, 8404, 120,
                                                                                                        550)
    for later in (phase0, phase0 + 48, phase0 + 480):
        config = by_phase0[later].config
        assert (config["seed_threshold"], config["cone_dr2"], config["ht_threshold"], config["ht_eta"]) == (
            70, 3000, 90, 400)
        assert check_jets_against_textbook(by_phase0[later]) == []


def test_register_map_and_version():
    apb = [read(1, VERSION), read(2, JET_SEED), read(3, JET_CONE), read(4, JET_HT), read(5, 0x0E0), read(6, 0x3A0),
           write(7, JET_HT, 0xFFFFFFFF), read(8, JET_HT), write(9, JET_SEED, 0xFFFFFFFF, 0x1), read(10, JET_SEED),
           write(11, JET_FRAMES, 1), read(12, 0x314)]
    result = run_stream([EventObjects(bx=0)], apb=apb)
    assert result.apb_responses[:5] == [(0x00010600, 0), (20, 0), (8404, 0), ((550 << 16) | 120, 0), (0, 1)]
    assert result.apb_responses[5] == (0, 1)
    assert result.apb_responses[7] == (0x07FFFFFF, 0) and result.apb_responses[9] == (0xFF, 0)
    assert result.apb_responses[10] == (0, 1) and result.apb_responses[11] == (3, 0)


def test_reset_config_carries_the_jet_settings():
    assert RESET_CONFIG == SPEC_RESET


def test_jet_counters_sum_the_events():
    events = [EventObjects(bx=0), seed_grid(dict(RESET_CONFIG, core_eta_half=500, halo_eta=0), bx=6)]
    events += Generator("physics").physics_run(12, 20)
    result = run_stream(events, dict(core_eta_half=500, halo_eta=0))
    decided = [event for event in result.events if event.jet_decided]
    counters = result.counters
    assert counters["JET_FRAMES"] == len(decided) and counters["JET_FRAMES_DROPPED"] == 0
    assert counters["JET_JETS"] == sum(len(event.jet.jets) for event in decided)
    assert counters["JET_UNCLUSTERED"] == sum(len(event.jet.unclustered) for event in decided)
    assert counters["JET_LOST_SEEDS"] == sum(len(event.jet.lost_seeds) for event in decided) >= 1


def test_jet_counters_count_at_the_decision_and_survive_a_clear():
    events = Generator("physics").physics_run(0, 12)
    reference = run_stream(events)
    decision = LOCK + 48 * 4 + 361
    counted = [event for event in reference.events if event.jet_decision_cycle < decision]
    fifth = reference.events[4]
    assert fifth.jet_decision_cycle == decision and len(counted) == 4
    apb = [read(decision - 1, JET_FRAMES), write(decision, CTRL, 1), read(decision + 1, JET_FRAMES),
           read(decision + 2, JET_JETS), read(decision + 3, JET_UNCLUSTERED), read(decision + 4, JET_LOST_SEEDS),
           read(decision + 5, JET_FRAMES_DROPPED), read(decision + 49, JET_FRAMES)]
    result = run_stream(events, apb=apb)
    assert result.apb_responses[0] == (4, 0)
    assert result.apb_responses[2] == (1, 0)
    assert result.apb_responses[3] == (len(fifth.jet.jets), 0)
    assert result.apb_responses[4] == (len(fifth.jet.unclustered), 0)
    assert result.apb_responses[5] == (len(fifth.jet.lost_seeds), 0)
    assert result.apb_responses[6] == (0, 0) and result.apb_responses[7] == (2, 0)
    assert result.counters["JET_JETS"] == sum(len(event.jet.jets) for event in result.events[4:])


def test_clear_at_a_main_decision_spares_later_jet_decisions():
    # Only the first two events have made their jet decision by the fifth event's main decision
    events = Generator("physics").physics_run(0, 12)
    clear = LOCK + 48 * 4 + 253
    result = run_stream(events, apb=[read(clear, JET_FRAMES), write(clear + 1, CTRL, 1), read(clear + 2, JET_FRAMES)])
    assert result.apb_responses[0] == (2, 0) and result.apb_responses[2] == (0, 0)
    assert result.counters["JET_FRAMES"] == len(result.events) - 2
    assert result.counters["FRAMES"] == len(result.events) - 5


# CASES
def test_case_builders():
    config = dict(RESET_CONFIG, core_eta_half=500, halo_eta=0)
    result = run_stream([EventObjects(bx=0), seed_grid(config, bx=6), saturated_jet(config, bx=12)],
                        dict(core_eta_half=500, halo_eta=0))
    grid, saturated = result.events[:2]
    assert len(grid.jet.jets) == 16 and grid.jet.lost_seeds == [16] and grid.jet.unclustered == [16]
    assert grid.jet.jets[0].constituents == [0, 17]
    assert [(jet.pt, jet.count, jet.saturated) for jet in saturated.jet.jets] == [(65535, 5, True)]
    assert saturated.jet.mht_phi == -720
    with pytest.raises(ValueError):
        seed_grid(RESET_CONFIG)
