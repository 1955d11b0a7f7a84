import copy
import zlib

import numpy as np
import pytest

from gpf_model import Model, Trace
from gpf_model.generator import Generator, stream as link_stream
from gpf_model.regs import RESET_CONFIG, config_writes
from gpf_model.tau_textbook import (FRAME_WORDS, HEADER_TAG, RESET_SETTINGS, TRAILER_TAG, check_tau_frame,
                                    check_taus_against_textbook, settings_of, tau_frame_crc, textbook_taus,
                                    textbook_taus_from_arrays)

NEUTRAL, PHOTON, H_MINUS, H_PLUS, E_MINUS, E_PLUS, MU_MINUS, MU_PLUS = range(8)

# Hand-picked settings so that the cone limits fall on round distances
SETTINGS = {"seed_threshold": 20, "signal_dr2": 100, "iso_dr2": 400, "rel_iso": 64}


def word(pt, eta, phi, pid):
    return pt | (eta & 0xFFF) << 14 | (phi & 0x7FF) << 26 | pid << 37


def stream(rows):
    """Slot words of (pt, eta, phi, id) rows in key order, and the slot of every row in the order given."""
    order = sorted(range(len(rows)), key=lambda index: (-rows[index][0], rows[index][3], index))
    slot_of = {index: slot for slot, index in enumerate(order)}
    return [word(*rows[index]) for index in order], [slot_of[index] for index in range(len(rows))]


def taus_of(rows, **changes):
    words, slots = stream(rows)
    result = textbook_taus(words, len(words), dict(SETTINGS, **changes))
    assert result.problems == []
    return result, slots


def fields(tau):
    return (tau.pt, tau.eta, tau.phi, tau.prongs, tau.charge, tau.strips, tau.mode, tau.iso, tau.isolated)


# SEEDS AND SIGNAL

def test_photon_above_the_seed_joins_its_signal():
    result, slots = taus_of([(30, 0, 0, H_PLUS), (80, 6, 8, PHOTON), (40, 300, 0, NEUTRAL)])
    assert [tau.seed for tau in result.taus] == [slots[0]]
    tau = result.taus[0]
    assert slots[1] < slots[0] and tau.members == tuple(sorted((slots[0], slots[1])))
    assert fields(tau) == (110, 0, 0, 1, 1, 1, 1, 0, True)


def test_blocked_hadron_joins_the_earlier_seed():
    result, slots = taus_of([(60, 0, 0, H_MINUS), (50, 8, 0, H_PLUS), (45, 0, 10, H_MINUS), (30, 30, 0, H_PLUS)])
    assert [tau.seed for tau in result.taus] == [slots[0], slots[3]]
    assert result.blocked == tuple(sorted((slots[1], slots[2]))) and result.lost_seeds == ()
    first, second = result.taus
    assert fields(first) == (155, 0, 0, 3, -1, 0, 2, 0, True)
    # (8, 0) is 484 from the second seed, so it stays out of its isolation, and (0, 10) is 1000 away
    assert fields(second) == (30, 30, 0, 1, 1, 0, 0, 0, True)


def test_slot_of_one_tau_counts_in_the_isolation_of_another():
    rows = [(100, 0, 0, H_PLUS), (90, 15, 0, H_MINUS), (40, 8, 0, PHOTON), (10, 5, 3, NEUTRAL)]
    result, slots = taus_of(rows)
    first, second = result.taus
    # The photon is 64 from the first seed and 49 from the second, so it joins the first
    assert first.members == tuple(sorted((slots[0], slots[2]))) and second.members == (slots[1],)
    assert set(second.isolation) == {slots[0], slots[2], slots[3]} and set(first.isolation) == {slots[1], slots[3]}
    assert (first.iso, second.iso) == (100, 150)
    assert (first.isolated, second.isolated) == (False, False)


def test_limits_exactly_and_one_unit_outside():
    rows = [(200, 0, 0, H_PLUS), (12, 6, 8, PHOTON), (11, 8, 6, PHOTON), (10, 10, 1, PHOTON), (9, 12, 16, H_MINUS),
            (8, 0, 20, MU_MINUS), (7, 20, 1, NEUTRAL)]
    result, slots = taus_of(rows)
    tau, = result.taus
    # 100 is in the signal cone, 101 is not, 400 is in the isolation cone, 401 is not
    assert tau.members == tuple(sorted(slots[:3]))
    assert set(tau.isolation) == {slots[3], slots[4], slots[5]}
    assert fields(tau) == (223, 0, 0, 1, 1, 2, 1, 27, True)


def test_ninth_seed_is_lost():
    places = [(40 * column, 30 * row) for row in range(3) for column in range(3)]
    rows = [(300 - 10 * index, eta, phi, H_PLUS if index % 2 else H_MINUS) for index, (eta, phi) in enumerate(places)]
    rows.append((15, 2, 2, H_PLUS))
    result, slots = taus_of(rows, iso_dr2=100)
    assert [tau.seed for tau in result.taus] == slots[:8]
    assert result.lost_seeds == (slots[8],) and result.blocked == ()
    assert all(slots[8] not in tau.members for tau in result.taus)
    assert result.taus[0].members == tuple(sorted((slots[0], slots[9])))


def test_no_charged_hadron_over_the_threshold():
    rows = [(19, 0, 0, H_PLUS), (60, 0, 0, PHOTON), (50, 3, 3, E_MINUS), (40, 5, 5, MU_PLUS), (30, 8, 8, NEUTRAL)]
    result, _ = taus_of(rows)
    assert result.taus == [] and result.lost_seeds == () and result.blocked == ()


def test_muon_and_neutral_hadron_count_in_isolation_only():
    rows = [(100, 0, 0, H_PLUS), (50, 1, 1, MU_MINUS), (40, 2, 2, NEUTRAL), (30, 3, 3, E_PLUS)]
    result, slots = taus_of(rows)
    tau, = result.taus
    assert tau.members == tuple(sorted((slots[0], slots[3])))
    assert fields(tau) == (130, 0, 0, 1, 1, 1, 1, 90, False)


def test_tau_across_phi_pi():
    rows = [(100, 0, 715, H_PLUS), (50, 3, -716, PHOTON), (40, 0, -717, H_MINUS), (30, 0, 700, NEUTRAL)]
    result, slots = taus_of(rows)
    tau, = result.taus
    assert (tau.eta, tau.phi) == (0, 715)
    # (0, -717) is 8 from the seed across the wrap, so it is blocked and joins the signal
    assert tau.members == tuple(sorted(slots[:3])) and result.blocked == (slots[2],)
    assert fields(tau) == (190, 0, 715, 2, 0, 1, 3, 30, True)


# SATURATION AND THE CUT

def test_saturated_fields():
    pt_rows = [(16383, 0, 0, H_PLUS)] + [(16383, 1, 0, PHOTON)] * 3 + [(16380, 0, 1, E_PLUS)]
    result, _ = taus_of(pt_rows)
    tau, = result.taus
    assert tau.pt == 65535 and tau.strips == 4 and tau.word() & 0xFFFF == 0xFFFF

    iso_rows = [(100, 0, 0, H_MINUS)] + [(16383, 0, 15, NEUTRAL)]
    tau, = taus_of(iso_rows)[0].taus
    assert tau.iso == 8191 and tau.word() >> 51 == 8191

    hadrons = [(100 - index, index % 3, index // 3, H_PLUS) for index in range(8)]
    photons = [(10, 2, 2 + index % 2, PHOTON) for index in range(8)]
    tau, = taus_of(hadrons + photons, seed_threshold=100)[0].taus
    word = tau.word()
    assert (tau.prongs, tau.charge, tau.strips, tau.mode) == (8, 8, 8, 3)
    assert ((word >> 39) & 7, (word >> 42) & 7, (word >> 45) & 7) == (7, 3, 7)

    negative = [(100 - index, index, 0, H_MINUS) for index in range(6)]
    tau, = taus_of(negative, seed_threshold=100)[0].taus
    assert tau.charge == -6 and (tau.word() >> 42) & 7 == 4


def test_isolation_exactly_at_the_cut():
    # 64 / 256 of 200 is 50, so an isolation sum of 50 passes and 51 fails
    at_cut, _ = taus_of([(200, 0, 0, H_PLUS), (50, 0, 15, NEUTRAL)])
    past_cut, _ = taus_of([(200, 0, 0, H_PLUS), (51, 0, 15, NEUTRAL)])
    assert (at_cut.taus[0].iso, at_cut.taus[0].isolated) == (50, True)
    assert (past_cut.taus[0].iso, past_cut.taus[0].isolated) == (51, False)


def test_three_prong_and_other_modes():
    three, _ = taus_of([(80, 0, 0, H_PLUS), (60, 5, 0, H_MINUS), (50, 0, 5, H_PLUS), (20, 4, 4, PHOTON)])
    two, _ = taus_of([(80, 0, 0, H_PLUS), (60, 5, 0, H_MINUS)])
    assert (three.taus[0].mode, three.taus[0].charge, three.taus[0].strips) == (2, 1, 1)
    assert (two.taus[0].mode, two.taus[0].charge) == (3, 0)


def test_arrays_and_words_agree():
    rng = np.random.default_rng(5)
    rows = [(int(rng.integers(1, 300)), int(rng.integers(-40, 40)), int(rng.integers(-40, 40)),
             int(rng.integers(0, 8))) for _ in range(46)]
    words, _ = stream(rows)
    from_words = textbook_taus(words, 46, RESET_SETTINGS)
    pt, eta, phi, pid = zip(*sorted(rows, key=lambda row: (-row[0], row[3])))
    from_arrays = textbook_taus_from_arrays(pt, eta, phi, pid, RESET_SETTINGS)
    assert from_words.taus == from_arrays.taus and from_words.taus
    assert textbook_taus(words, 0, RESET_SETTINGS).taus == []


def test_unsorted_stream_is_flagged():
    words = [word(10, 0, 0, H_PLUS), word(50, 100, 0, H_PLUS)]
    assert textbook_taus(words, 2, SETTINGS).problems


# FRAME CHECK

def reseal(words):
    data = b"".join(item.to_bytes(8, "little") for item in words[:9]) + (words[9] & 0xFFFFFFFF).to_bytes(4, "little")
    return words[:9] + [(words[9] & 0xFFFFFFFF) | zlib.crc32(data) << 32]


def frame(result, emitted, bx=17):
    header = bx | len(result.taus) << 12 | result.isolated << 16 | int(bool(result.lost_seeds)) << 23
    header |= emitted << 24 | HEADER_TAG << 56
    words = [header] + [tau.word() for tau in result.taus] + [0] * (8 - len(result.taus))
    words.append(len(result.lost_seeds) | TRAILER_TAG << 24)
    return reseal(words)


def test_frame_check_catches_a_wrong_frame():
    rows = [(100, 0, 0, H_PLUS), (90, 15, 0, H_MINUS), (40, 8, 0, PHOTON), (10, 5, 3, NEUTRAL)]
    words, _ = stream(rows)
    result = textbook_taus(words, len(words), SETTINGS)
    good = frame(result, len(words))
    assert len(good) == FRAME_WORDS and tau_frame_crc(good) == good[9] >> 32
    assert check_tau_frame(good, words, len(words), SETTINGS) == []

    # Each field change is resealed with a good CRC, so that the field itself must be caught
    for index, change in ((1, 1), (2, 1 << 50), (0, 1 << 12), (0, 1 << 16), (0, 1 << 23), (9, 1), (3, 1)):
        bad = list(good)
        bad[index] ^= change
        assert check_tau_frame(reseal(bad), words, len(words), SETTINGS), (index, change)
    bad = list(good)
    bad[9] ^= 1 << 32
    assert check_tau_frame(bad, words, len(words), SETTINGS)
    assert check_tau_frame(good[:9], words, len(words), SETTINGS)
    assert check_tau_frame(good, words, len(words), dict(SETTINGS, signal_dr2=48))


@pytest.mark.parametrize("seed", range(4))
def test_every_seed_joins_its_own_tau(seed):
    rng = np.random.default_rng(seed)
    rows = [(int(rng.integers(1, 200)), int(rng.integers(-30, 30)), int(rng.integers(-30, 30)),
             int(rng.integers(0, 8))) for _ in range(46)]
    words, _ = stream(rows)
    result = textbook_taus(words, 46, dict(SETTINGS, seed_threshold=10))
    assert result.problems == [] and result.taus
    members = [slot for tau in result.taus for slot in tau.members]
    assert len(members) == len(set(members))
    assert all(tau.seed in tau.members and 1 <= tau.prongs for tau in result.taus)


# AGAINST THE MODEL
MODEL_SETTINGS = {
    "reset": {},
    "crowded": dict(tau_seed_threshold=2, signal_dr2=200, iso_dr2=3000, rel_iso=200),
    "wide": dict(tau_seed_threshold=8, signal_dr2=40000, iso_dr2=65535, rel_iso=255),
    "strict": dict(tau_seed_threshold=60, signal_dr2=100, iso_dr2=20000, rel_iso=0),
}


def model_run(settings):
    events = Generator("physics").physics_run(0, 60)
    events += Generator("occupancy").mixed((events[-1].bx + 6) % 3564, 40)
    writes = config_writes(dict(RESET_CONFIG, **settings), 1) if settings else []
    end = 30 + 48 * (len(events) + 4) + 500
    result = Model().run(Trace(ready_cycle=0, beats=link_stream(events, 30), apb=writes, end_cycle=end))
    assert len(result.events) >= len(events) - 1
    return result


def test_reset_settings_match_the_registers():
    assert settings_of(RESET_CONFIG) == RESET_SETTINGS


@pytest.mark.parametrize("name", list(MODEL_SETTINGS))
def test_model_events_against_textbook(name):
    result = model_run(MODEL_SETTINGS[name])
    for event in result.events:
        assert event.config == dict(RESET_CONFIG, **MODEL_SETTINGS[name])
        assert check_taus_against_textbook(event) == [], event.bx
    taus = [tau for event in result.events for tau in event.tau.taus]
    assert len(taus) >= 50 and any(event.tau.blocked for event in result.events)
    if name == "crowded":
        assert any(event.tau.lost_seeds for event in result.events), "no lost seed"
        assert {tau.mode for tau in taus} == {0, 1, 2, 3}
    if name == "strict":
        assert not any(tau.isolated and tau.iso for tau in taus)


def test_textbook_catches_a_wrong_model_outcome():
    result = model_run({})
    event = next(event for event in result.events if len(event.tau.taus) >= 2 and event.tau_words)
    assert check_taus_against_textbook(event) == []

    swapped = copy.deepcopy(event)
    swapped.tau.taus[0], swapped.tau.taus[1] = swapped.tau.taus[1], swapped.tau.taus[0]
    assert check_taus_against_textbook(swapped)

    blocked = copy.deepcopy(event)
    blocked.tau.blocked = list(blocked.tau.blocked) + [max(tau.seed for tau in event.tau.taus)]
    assert check_taus_against_textbook(blocked)

    words = copy.deepcopy(event)
    words.tau_words[1] ^= 1 << 50
    assert check_taus_against_textbook(words)
