import copy
import dataclasses
import math
import zlib

import numpy as np
import pytest

import gpf_model

from . import checks
from . import stimulus as st
from .env import FRAME_WORDS, Segment
from .registers import HIST_BINS, HIST_RESET_WIDTHS, HIST_SWAP, HIST_WINDOW, HISTOGRAMS, REG, hist_window


def model_run(segment, end_cycle):
    trace = gpf_model.Trace(ready_cycle=segment.ready_cycle, beats=segment.beats, apb=[], out_transfers=None,
                            end_cycle=end_cycle)
    return gpf_model.Model().run(trace)


def ideal_segment(events, ready_cycle=10):
    """What a design that meets the spec would show for these events with the lane always ready."""
    segment = Segment(ready_cycle=ready_cycle)
    beats = st.schedule(events, ready_cycle + 16)
    segment.beats = beats
    end = beats[0][-1][0] + 600
    result = model_run(segment, end)
    for event in result.events:
        for lane in checks.LANES:
            words = lane.words(event)
            if words is not None:
                lane.transfers(segment).extend((lane.header_cycle(event) + index, word, index == lane.frame_words - 1)
                                               for index, word in enumerate(words))
    return segment, result


def collect(segment, result):
    errors = []
    checks.check_lanes(segment, result, final=True, out_ready=True, pup_ready=True, errors=errors.append)
    return errors


def copy_segment(segment):
    return Segment(ready_cycle=segment.ready_cycle, beats=segment.beats, out=list(segment.out),
                   pup=list(segment.pup), jet=list(segment.jet), tau=list(segment.tau))


@pytest.fixture(scope="module")
def traffic():
    rng = np.random.default_rng(zlib.crc32(b"bench checks"))
    region = st.Region()
    events = [st.random_event(rng, st.bx_advance(100, k), region, gaps=True) for k in range(12)]
    return ideal_segment(events)


def test_model_frames_pass(traffic):
    segment, result = traffic
    assert len(result.frames) >= 10 and len(result.pup_frames) == len(result.frames)
    assert len(result.jet_frames) == len(result.frames)
    assert len(result.tau_frames) == len(result.frames)
    assert collect(segment, result) == []


def test_copy_keeps_every_lane(traffic):
    segment, result = traffic
    copied = copy_segment(segment)
    for lane in checks.LANES:
        assert lane.transfers(copied) == lane.transfers(segment) and lane.transfers(segment), lane.label
    assert collect(copied, result) == []


@pytest.mark.parametrize("word", [0, 1, 20, 47])
def test_corrupt_pup_word_caught(traffic, word):
    segment, result = traffic
    corrupt = copy_segment(segment)
    cycle, data, last = corrupt.pup[FRAME_WORDS * 3 + word]
    corrupt.pup[FRAME_WORDS * 3 + word] = (cycle, data ^ (1 << 5), last)
    errors = collect(corrupt, result)
    assert any(error.startswith("PUPPI frame 3 differs from the model") for error in errors)
    assert any("CRC" in error for error in errors)


def test_late_pup_frame_caught(traffic):
    segment, result = traffic
    late = copy_segment(segment)
    late.pup = [(cycle + 1, data, last) for cycle, data, last in segment.pup]
    errors = collect(late, result)
    assert any("PUPPI frame" in error and "expected" in error for error in errors)
    assert not any(error.startswith("frame") for error in errors)


def test_pup_frame_with_main_tags_caught(traffic):
    segment, result = traffic
    swapped = copy_segment(segment)
    swapped.pup = list(segment.out)
    errors = collect(swapped, result)
    assert any("header tag 0xa5" in error for error in errors)
    assert any("trailer tag 0x5a" in error for error in errors)


def test_pup_selection_rule_independent_of_model():
    config = dict(pup_thr_hadron=4, pup_thr_electron=4, pup_thr_muon=4, pup_thr_neutral=4, pup_thr_photon=4,
                  pup_weight_threshold=16)
    charged = 10 | 3 << 37
    assert checks.pup_word_problems(charged | 1 << 62, config) == []
    assert checks.pup_word_problems(charged, config) == ["charged candidate not from the PV"]
    assert checks.pup_word_problems(3 | 3 << 37 | 1 << 62, config)
    neutral = 10 | 0 << 37
    assert checks.pup_word_problems(neutral | 16 << 40, config) == []
    assert checks.pup_word_problems(neutral | 15 << 40, config)
    assert checks.pup_word_problems(neutral | 255 << 40, dict(config, pup_weight_threshold=256)) == []
    assert checks.pup_word_problems(neutral | 255 << 40, dict(config, pup_weight_threshold=257))


def test_pup_header_must_share_the_main_fields(traffic):
    segment, result = traffic
    changed = copy_segment(segment)
    cycle, data, last = changed.pup[0]
    changed.pup[0] = (cycle, data ^ 1, last)
    assert any("differ in crossing" in error for error in collect(changed, result))


@pytest.mark.parametrize("word", [0, 1, 20, 47])
def test_corrupt_word_caught(traffic, word):
    segment, result = traffic
    corrupt = copy_segment(segment)
    cycle, data, last = corrupt.out[FRAME_WORDS * 3 + word]
    corrupt.out[FRAME_WORDS * 3 + word] = (cycle, data ^ (1 << 5), last)
    errors = collect(corrupt, result)
    assert any("differs from the model" in error for error in errors)
    assert any("CRC" in error for error in errors)


def test_late_frame_caught(traffic):
    segment, result = traffic
    late = copy_segment(segment)
    late.out = [(cycle + 1, data, last) for cycle, data, last in segment.out]
    errors = collect(late, result)
    assert any(error.startswith("frame") and "expected" in error for error in errors)
    assert not any("PUPPI" in error for error in errors)


def test_order_rule_independent_of_model():
    words = [0] * FRAME_WORDS
    words[1] = 10 | 2 << 37
    words[2] = 12 | 2 << 37
    words[0] = 0xA5 << 56 | 2 << 16 | 2 << 24
    words[47] = 0x5A << 24
    words[47] |= checks.frame_crc(words) << 32
    assert any("order" in problem for problem in checks.frame_problems(words))
    words[1], words[2] = words[2], words[1]
    words[47] = 0x5A << 24
    words[47] |= checks.frame_crc(words) << 32
    assert checks.frame_problems(words) == []


def test_tie_order_check_catches_a_swap(traffic):
    _, result = traffic
    for event in result.events:
        if event.words is None:
            continue
        slots = event.words[1:1 + event.emitted]
        for index in range(len(slots) - 1):
            first, second = checks.word_signature(slots[index]), checks.word_signature(slots[index + 1])
            if first[:2] == second[:2] and first != second:
                swapped = copy.copy(event)
                swapped.words = list(event.words)
                swapped.words[1 + index], swapped.words[2 + index] = slots[index + 1], slots[index]
                assert checks.model_index_problems(event) == []
                assert checks.model_index_problems(swapped)
                return
    raise AssertionError("no event with two emitted candidates of equal pt and id, so the tie rule is not exercised")


# JET LANE

JET_WORDS = checks.JET_FRAME_WORDS


def jet_frame_with_jets(traffic, minimum=2):
    """Index of the first jet frame with at least minimum jets and an HT jet."""
    segment, _ = traffic
    for number in range(len(segment.jet) // JET_WORDS):
        words = jet_words_of(segment, number)
        if checks.jet_header_fields(words[0])["jets"] >= minimum and checks.jet_sums_fields(words[17], words[18])["ht_jets"]:
            return number
    raise AssertionError(f"no jet frame with {minimum} jets and an HT jet in the traffic")


def replace_jet_frame(segment, number, words):
    changed = copy_segment(segment)
    base = number * JET_WORDS
    for index, word in enumerate(words):
        cycle, _, last = changed.jet[base + index]
        changed.jet[base + index] = (cycle, word, last)
    return changed


def jet_words_of(segment, number):
    return [data for _, data, _ in segment.jet[number * JET_WORDS:(number + 1) * JET_WORDS]]


def with_crc(words):
    words = list(words)
    words[-1] &= 0xFFFF_FFFF
    words[-1] |= checks.jet_frame_crc(words) << 32
    return words


@pytest.mark.parametrize("word", [0, 1, 17, 18, 19])
def test_corrupt_jet_word_caught(traffic, word):
    segment, result = traffic
    number = jet_frame_with_jets(traffic)
    words = jet_words_of(segment, number)
    words[word] ^= 1 << 3
    errors = collect(replace_jet_frame(segment, number, words), result)
    assert any(error.startswith(f"jet frame {number} differs from the model") for error in errors)
    assert any("CRC" in error for error in errors)


def test_late_jet_frame_caught(traffic):
    segment, result = traffic
    late = copy_segment(segment)
    late.jet = [(cycle + 1, data, last) for cycle, data, last in segment.jet]
    errors = collect(late, result)
    assert any(error.startswith("jet frame") and "expected" in error for error in errors)
    assert not any(error.startswith(("frame", "PUPPI")) for error in errors)


def test_jet_tlast_on_word_19_only(traffic):
    segment, result = traffic
    early = copy_segment(segment)
    cycle, data, _ = early.jet[JET_WORDS + 5]
    early.jet[JET_WORDS + 5] = (cycle, data, True)
    assert any("tlast on word 5" in error for error in collect(early, result))


def test_jet_conservation_caught_with_a_good_crc(traffic):
    """A jet that loses one constituent breaks the conservation and the textbook loop, whatever the CRC says."""
    segment, result = traffic
    number = jet_frame_with_jets(traffic)
    words = jet_words_of(segment, number)
    words[1] -= 1 << 39
    errors = collect(replace_jet_frame(segment, number, with_crc(words)), result)
    assert any("+ unclustered" in error and "PUPPI emitted" in error for error in errors)
    assert any("textbook" in error for error in errors)
    assert not any("CRC" in error for error in errors)


def test_jet_header_must_share_the_pup_fields(traffic):
    segment, result = traffic
    number = jet_frame_with_jets(traffic)
    words = jet_words_of(segment, number)
    words[0] ^= 1 << 40
    errors = collect(replace_jet_frame(segment, number, with_crc(words)), result)
    assert any("differ in crossing, PUPPI emitted count or flags" in error for error in errors)


def test_jet_sums_caught_with_a_good_crc(traffic):
    segment, result = traffic
    number = jet_frame_with_jets(traffic)
    for word, bit in ((17, 0), (17, 25), (17, 45), (18, 4), (18, 40)):
        words = jet_words_of(segment, number)
        words[word] ^= 1 << bit
        errors = collect(replace_jet_frame(segment, number, with_crc(words)), result)
        independent = [error for error in errors if "differs from the model" not in error]
        assert independent, f"sums word {word} bit {bit} flipped, only the model comparison fails"


def test_jet_rules_independent_of_model():
    """Two jets by hand: HT, MHX and MHY from the spec's table, then the CORDIC outputs against atan2."""
    jets = [(400, 10, 0, 3), (100, 20, 360, 1)]
    words = [0] * JET_WORDS
    words[0] = 0x96 << 56 | 2 << 16 | 5 << 24
    for index, (pt, eta, phi, count) in enumerate(jets):
        words[1 + index] = pt | (eta & 0xFFF) << 16 | (phi & 0x7FF) << 28 | count << 39 | 1 << 46
    words[19] = 1 | 0x69 << 24

    # Jet 0 along +x and jet 1 along +y, so MHX = -400 * 16384 / 64 and MHY = -100 * 16384 / 64
    mhx, mhy = -400 * 256, -100 * 256
    mht = round(math.hypot(mhx, mhy) / 256)
    phi = round(math.atan2(mhy, mhx) * 720 / math.pi)
    words[17] = 500 | mht << 20 | (phi & 0x7FF) << 40 | 2 << 51
    words[18] = (mhx & 0xFFFF_FFFF) | (mhy & 0xFFFF_FFFF) << 32
    assert checks.jet_frame_problems(with_crc(words)) == []

    for index, value, text in ((18, words[18] + 1, "MHX"), (17, words[17] + 1, "HT"),
                               (17, words[17] + (8 << 20), "MHT"), (17, words[17] + (4 << 40), "MHT phi"),
                               (0, words[0] + (1 << 24), "PUPPI emitted"), (19, words[19] + (1 << 8), "lost seeds")):
        broken = list(words)
        broken[index] = value
        problems = checks.jet_frame_problems(with_crc(broken))
        assert any(text in problem for problem in problems), (text, problems)


def test_empty_jet_sums_rule():
    words = [0] * JET_WORDS
    words[0] = 0x96 << 56
    words[17] = checks.EMPTY_MHT_PHI << 40
    words[19] = 0x69 << 24
    assert checks.jet_frame_problems(with_crc(words)) == []
    words[17] = 0
    assert checks.jet_frame_problems(with_crc(words))


def test_textbook_runs_on_every_event(traffic):
    segment, result = traffic
    report = checks.check_lanes(segment, result, final=True, out_ready=True, pup_ready=True, errors=list().append)
    assert report["textbook_events"] == len(result.events)


# TAU LANE

TAU_WORDS = checks.TAU_FRAME_WORDS


def tau_words_of(segment, number):
    return [data for _, data, _ in segment.tau[number * TAU_WORDS:(number + 1) * TAU_WORDS]]


def tau_frame_with_taus(traffic, minimum=2):
    """Index of the first tau frame with at least minimum taus."""
    segment, _ = traffic
    for number in range(len(segment.tau) // TAU_WORDS):
        if checks.tau_header_fields(tau_words_of(segment, number)[0])["taus"] >= minimum:
            return number
    raise AssertionError(f"no tau frame with {minimum} taus in the traffic")


def replace_tau_frame(segment, number, words):
    changed = copy_segment(segment)
    base = number * TAU_WORDS
    for index, word in enumerate(words):
        cycle, _, last = changed.tau[base + index]
        changed.tau[base + index] = (cycle, word, last)
    return changed


def with_tau_crc(words):
    words = list(words)
    words[-1] &= 0xFFFF_FFFF
    words[-1] |= checks.tau_frame_crc(words) << 32
    return words


@pytest.mark.parametrize("word", [0, 1, 2, 8, 9])
def test_corrupt_tau_word_caught(traffic, word):
    segment, result = traffic
    number = tau_frame_with_taus(traffic)
    words = tau_words_of(segment, number)
    words[word] ^= 1 << 3
    errors = collect(replace_tau_frame(segment, number, words), result)
    assert any(error.startswith(f"tau frame {number} differs from the model") for error in errors)
    assert any("CRC" in error for error in errors)


def test_late_tau_frame_caught(traffic):
    segment, result = traffic
    late = copy_segment(segment)
    late.tau = [(cycle + 1, data, last) for cycle, data, last in segment.tau]
    errors = collect(late, result)
    assert any(error.startswith("tau frame") and "expected" in error for error in errors)
    assert not any(error.startswith(("frame", "PUPPI", "jet frame")) for error in errors)


def test_missing_tau_frame_caught(traffic):
    segment, result = traffic
    short = copy_segment(segment)
    short.tau = short.tau[:-TAU_WORDS]
    assert any("tau frames observed" in error for error in collect(short, result))


def test_tau_tlast_on_word_9_only(traffic):
    segment, result = traffic
    early = copy_segment(segment)
    cycle, data, _ = early.tau[TAU_WORDS + 5]
    early.tau[TAU_WORDS + 5] = (cycle, data, True)
    assert any("tlast on word 5" in error for error in collect(early, result))


def test_tau_header_must_share_the_pup_fields(traffic):
    segment, result = traffic
    number = tau_frame_with_taus(traffic)
    words = tau_words_of(segment, number)
    words[0] ^= 1 << 40
    errors = collect(replace_tau_frame(segment, number, with_tau_crc(words)), result)
    assert any(error.startswith("tau header") and "differ in crossing, PUPPI emitted count or flags" in error
               for error in errors)


def test_tau_caught_with_a_good_crc(traffic):
    """A tau word changed and the CRC made good again is still caught apart from the model comparison."""
    segment, result = traffic
    number = tau_frame_with_taus(traffic)
    for field, bit in (("pt", 0), ("eta", 17), ("prongs", 40), ("strips", 45), ("iso", 52)):
        words = tau_words_of(segment, number)
        words[2] ^= 1 << bit
        errors = collect(replace_tau_frame(segment, number, with_tau_crc(words)), result)
        assert any(error.startswith(f"tau frame {number} differs from the model") for error in errors), field
        independent = [error for error in errors if "differs from the model" not in error]
        assert any("textbook" in error for error in independent), f"{field} changed, only the model comparison fails"


def test_tau_isolated_bit_caught_with_a_good_crc(traffic):
    segment, result = traffic
    number = tau_frame_with_taus(traffic)
    words = tau_words_of(segment, number)
    isolated = (words[1] >> 50) & 1
    words[1] ^= 1 << 50
    words[0] += (1 << 16) if not isolated else -(1 << 16)
    errors = collect(replace_tau_frame(segment, number, with_tau_crc(words)), result)
    assert any("has isolated bit" in error for error in errors)
    assert any("textbook" in error for error in errors)


def tau_frame_by_hand():
    """Two taus by hand: a one-prong tau with a strip and a three-prong tau, seeds far apart."""
    taus = [
        # pt, eta, phi, prongs, charge, strips, mode, isolated, iso
        (400, 10, 0, 1, 1, 1, 1, 1, 100),
        (300, -200, 700, 3, -1, 0, 2, 0, 100),
    ]
    words = [0] * TAU_WORDS
    words[0] = 0xE1 << 56 | 2 << 12 | 1 << 16 | 5 << 24 | 7
    for index, (pt, eta, phi, prongs, charge, strips, mode, isolated, iso) in enumerate(taus):
        words[1 + index] = (pt | (eta & 0xFFF) << 16 | (phi & 0x7FF) << 28 | prongs << 39 | (charge & 7) << 42
                            | strips << 45 | mode << 48 | isolated << 50 | iso << 51)
    words[9] = 0x1E << 24
    return with_tau_crc(words)


def test_tau_rules_independent_of_model():
    words = tau_frame_by_hand()
    assert checks.tau_frame_problems(words) == []
    cases = (
        (1, words[1] ^ 1 << 48, "mode"),                          # one prong with a strip as mode 0
        (2, words[2] ^ 3 << 48, "mode"),                          # three prongs as mode 1
        (0, words[0] ^ 1 << 16, "isolated count"),
        (0, words[0] | 1 << 23, "lost-seed flag"),
        (9, words[9] | 1, "lost seeds with only 2 taus"),
        (3, 1 << 39, "idle tau slot 3"),
        (1, words[1] & ~(7 << 39), "no prong"),
        (2, words[2] & ~(7 << 42) | (2 & 7) << 42, "charge 2 from 3 prongs"),
        (0, words[0] | 1 << 20, "reserved"),
        (9, words[9] | 1 << 8, "reserved"),
        (0, words[0] & ~(0x7F << 24) | 3 << 24, "PUPPI emitted 3"),
        (0, words[0] | 0x7F << 24, "PUPPI emitted 127 > 46"),
        (2, words[2] & ~(0xFFF << 16 | 0x7FF << 28) | (10 & 0xFFF) << 16, "share a seed position"),
        (0, words[0] ^ 1 << 56, "header tag"),
        (9, words[9] ^ 1 << 24, "trailer tag"),
    )
    for index, value, text in cases:
        broken = list(words)
        broken[index] = value
        problems = checks.tau_frame_problems(with_tau_crc(broken))
        assert any(text in problem for problem in problems), (text, problems)
    broken = list(words)
    broken[9] ^= 1 << 40
    assert any("CRC" in problem for problem in checks.tau_frame_problems(broken))


def test_tau_setting_rules_independent_of_model():
    """Seed threshold, seed spacing and the isolation cut, with iso * 256 exactly pt * rel_iso."""
    words = tau_frame_by_hand()
    config = dict(tau_seed_threshold=300, signal_dr2=525, rel_iso=64)
    assert checks.tau_config_problems(words, config) == []
    assert any("below the seed threshold" in problem
               for problem in checks.tau_config_problems(words, dict(config, tau_seed_threshold=301)))
    assert any("signal cone of tau slot 1" in problem
               for problem in checks.tau_config_problems(words, dict(config, signal_dr2=65536 * 2)))

    # Tau 1: 100 * 256 is exactly 400 * 64, so it is isolated; tau 2: 100 * 256 > 300 * 64
    assert any("tau slot 1" in problem for problem in checks.tau_config_problems(words, dict(config, rel_iso=63)))
    assert any("tau slot 2" in problem for problem in checks.tau_config_problems(words, dict(config, rel_iso=86)))
    assert not any("tau slot 2" in problem for problem in checks.tau_config_problems(words, dict(config, rel_iso=85)))


def test_tau_textbook_runs_on_every_event(traffic):
    segment, result = traffic
    report = checks.check_lanes(segment, result, final=True, out_ready=True, pup_ready=True, errors=list().append)
    assert report["tau_textbook_events"] == len(result.events)
    assert sum(checks.tau_header_fields(words[0])["taus"] for words in result.tau_frames) > 0


# HISTOGRAMS

SWAP = (True, REG["HIST_CTRL"], HIST_SWAP)
STATUS_READ = (False, REG["HIST_STATUS"], 0)
READOUT = ([STATUS_READ, (False, REG["HIST_EVENTS"], 0)]
           + [(False, hist_window(histogram, bin_index), 0) for histogram in range(HISTOGRAMS)
              for bin_index in range(HIST_BINS)])
UPDATE_FIRST = 222  # the record of the event at phase 0 P is in flight in P + 222 to P + 230
UPDATE_LAST = 230
WINDOW_WAITS = 2


def is_window_read(write, address):
    return not write and HIST_WINDOW <= address & 0xFFC < HIST_WINDOW + 128 * HISTOGRAMS


def apb_segment(segment, accesses, first_cycle):
    """The segment's beats with back-to-back accesses from first_cycle, each answered and timed as the model says."""
    log, cycle = [], first_cycle
    for write, address, data in accesses:
        log.append((cycle, write, address, data, 0xF))
        cycle += 2 + (WINDOW_WAITS if is_window_read(write, address) else 0)
    trace = gpf_model.Trace(ready_cycle=segment.ready_cycle, beats=segment.beats, apb=log, end_cycle=cycle + 20)
    result = gpf_model.Model().run(trace)

    observed = Segment(ready_cycle=segment.ready_cycle, beats=segment.beats)
    for (cycle, write, address, data, strobes), answer in zip(log, result.apb_responses):
        assert answer is not None, f"the model cannot answer the access of 0x{address:03x} at cycle {cycle}"
        observed.apb.append((cycle, write, address, data, strobes, 0 if write else answer[0], bool(answer[1])))
    observed.apb_waits = list(result.apb_waits)
    return observed, result


def last_update(result):
    return max(phase0 for phase0, _ in result.records) + UPDATE_LAST


def readout_start(segment):
    """Index in the APB log of the last HIST_STATUS read that is followed by a HIST_EVENTS read."""
    starts = [index for index, access in enumerate(segment.apb[:-1])
              if access[2] == REG["HIST_STATUS"] and segment.apb[index + 1][2] == REG["HIST_EVENTS"]]
    return starts[-1]


def read_index(segment, address):
    """Index of the read of address in the last readout."""
    start = readout_start(segment)
    return next(index for index in range(start, len(segment.apb)) if segment.apb[index][2] == address)


def copy_log(segment):
    return dataclasses.replace(segment, apb=list(segment.apb), apb_waits=list(segment.apb_waits))


def with_read(segment, index, value):
    changed = copy_log(segment)
    cycle, write, address, data, strobes, _, pslverr = changed.apb[index]
    changed.apb[index] = (cycle, write, address, data, strobes, value, pslverr)
    return changed


def hist_errors(segment, result, readout_from=None):
    errors = []
    report = checks.check_histograms(segment, result, errors.append, readout_from=readout_from)
    return errors, report


def read_mismatches(errors):
    return [error for error in errors if " read at cycle " in error]


@pytest.fixture(scope="module")
def closing(traffic):
    """A SWAP after the last update, one HIST_STATUS read, then the full readout of the frozen bank."""
    segment, result = traffic
    observed, hist_result = apb_segment(segment, [SWAP, STATUS_READ] + READOUT, last_update(result) + 10)
    return observed, hist_result, observed.apb[2][0]


def spec_bins(records, widths_word=HIST_RESET_WIDTHS):
    """Bins of every histogram by the bin rule min(v >> w, 31), apart from the model's bank code."""
    bins = [[0] * HIST_BINS for _ in range(HISTOGRAMS)]
    for _, values in records:
        for histogram, value in enumerate(values):
            width = (widths_word >> (2 * histogram)) & 0x3
            bins[histogram][min(value >> width, HIST_BINS - 1)] += 1
    return bins


def test_hist_readout_equal_to_model_passes(closing):
    segment, result, readout_from = closing
    errors, report = hist_errors(segment, result, readout_from)
    checks.check_apb(segment, result, errors.append)
    checks.check_wait_states(segment, result, errors.append)
    assert errors == []
    assert report == {"reads": 1 + len(READOUT), "readouts": 1, "straddled": 0}

    readouts = checks.find_readouts(segment)
    assert len(readouts) == 1 and readouts[0].cycles[0] == readout_from
    readout = readouts[0]
    assert readout.status == HIST_RESET_WIDTHS << 16
    assert readout.events == len(result.records) >= 10
    assert readout.bins == spec_bins(result.records)
    assert segment.apb_waits == [WINDOW_WAITS if is_window_read(access[1], access[2]) else 0
                                 for access in segment.apb]
    assert checks.every_event_frozen(readout, result.counters["EVENTS"], at_least=10) == []


@pytest.mark.parametrize("position", ["first", "busiest", "last"])
def test_hist_bin_off_by_one_caught(closing, position):
    segment, result, readout_from = closing
    readout = checks.find_readouts(segment)[0]
    histogram, bin_index = {"first": (0, 0), "last": (HISTOGRAMS - 1, HIST_BINS - 1),
                            "busiest": (4, int(np.argmax(readout.bins[4])))}[position]
    index = read_index(segment, hist_window(histogram, bin_index))
    errors, _ = hist_errors(with_read(segment, index, segment.apb[index][5] + 1), result, readout_from)
    assert any(error.startswith(f"HIST_WINDOW histogram {histogram} ") and f" bin {bin_index} read at cycle" in error
               for error in errors), errors
    assert any(f"histogram {histogram} " in error and f"bins sum to {readout.events + 1}" in error
               for error in errors), errors


def test_hist_missing_readout_caught(traffic):
    segment, result = traffic
    observed, hist_result = apb_segment(segment, [SWAP, STATUS_READ], last_update(result) + 10)
    readout_from = observed.apb[-1][0] + 2
    errors, report = hist_errors(observed, hist_result, readout_from)
    assert report["readouts"] == 0
    assert any(error.startswith(f"no full readout of the frozen bank from cycle {readout_from}") for error in errors)
    assert checks.every_event_frozen(None, hist_result.counters["EVENTS"]) == ["no closing readout of the frozen bank"]


@pytest.mark.parametrize("gap", ["skipped bin", "read between", "write between", "bins out of order"])
def test_hist_gap_in_readout_caught(traffic, gap):
    segment, result = traffic
    readout = list(READOUT)
    middle = 2 + 3 * HIST_BINS + 5
    if gap == "skipped bin":
        del readout[middle]
    elif gap == "read between":
        readout.insert(middle, (False, REG["ID"], 0))
    elif gap == "write between":
        readout.insert(middle, (True, REG["HIST_WIDTHS"], HIST_RESET_WIDTHS))
    else:
        readout[middle], readout[middle + 1] = readout[middle + 1], readout[middle]
    observed, hist_result = apb_segment(segment, [SWAP, STATUS_READ] + readout, last_update(result) + 10)
    readout_from = observed.apb[2][0]
    errors, report = hist_errors(observed, hist_result, readout_from)
    assert read_mismatches(errors) == []
    assert report["readouts"] == 0
    assert any(error.startswith("no full readout of the frozen bank") for error in errors), errors


@pytest.fixture(scope="module")
def straddled(traffic):
    """A SWAP while the last record is in flight and the readout straight after, so the swap falls inside it."""
    segment, result = traffic
    last = max(phase0 for phase0, _ in result.records)
    observed, hist_result = apb_segment(segment, [SWAP] + READOUT, last + UPDATE_FIRST + 1)
    return observed, hist_result, observed.apb[1][0]


def test_hist_readout_across_swap_caught(straddled):
    segment, result, readout_from = straddled
    swap_cycle = result.histograms.swaps[0].cycle
    readout = checks.find_readouts(segment)[0]
    assert readout.cycles[0] < swap_cycle < readout.cycles[-1]

    errors, report = hist_errors(segment, result, readout_from)
    assert read_mismatches(errors) == []
    assert report["straddled"] == 1
    assert any("the closing readout spans a swap" in error for error in errors), errors
    assert any("PENDING set" in problem for problem in checks.every_event_frozen(readout, result.counters["EVENTS"]))

    # Only the closing readout must lie within one bank, and an earlier one is counted instead
    errors, report = hist_errors(segment, result)
    assert errors == [] and report["straddled"] == 1


def test_hist_bad_bin_sum_caught_where_the_model_agrees(closing):
    """A frozen bank whose bins do not add up fails even when the model holds the same bank."""
    segment, result, readout_from = closing
    index = read_index(segment, hist_window(2, 1))
    cycle, value = segment.apb[index][0], segment.apb[index][5]
    broken = copy.copy(result)
    broken.histograms = copy.deepcopy(result.histograms)
    broken.histograms.bank_at(cycle).bins[2][1] += 1
    errors, _ = hist_errors(with_read(segment, index, value + 1), broken, readout_from)
    assert read_mismatches(errors) == []
    assert [error for error in errors if "bins sum to" in error] == [
        f"readout from cycle {readout_from}: histogram 2 (EM clusters) bins sum to "
        f"{len(result.records) + 1}, HIST_EVENTS reads {len(result.records)}"]


def test_bin_sum_rule_independent_of_model():
    rows = [[0] * HIST_BINS for _ in range(HISTOGRAMS)]
    for histogram, row in enumerate(rows):
        row[histogram] = 3
        row[HIST_BINS - 1] = 2
    readout = checks.HistogramReadout(0, 5, rows, [])
    assert checks.readout_problems(readout) == []

    short = copy.deepcopy(readout)
    short.bins[6][6] = 2
    assert [problem.split(" (")[0] for problem in checks.readout_problems(short)] == ["histogram 6"]

    # The sum holds only while nothing has saturated
    saturated = copy.deepcopy(short)
    saturated.bins[6][0] = checks.COUNT_MAX
    assert checks.readout_problems(saturated) == []
    assert checks.readout_problems(dataclasses.replace(short, events=checks.COUNT_MAX)) == []


@pytest.mark.parametrize("delta", [1, -1])
def test_hist_wrong_event_count_caught(closing, delta):
    segment, result, readout_from = closing
    index = read_index(segment, REG["HIST_EVENTS"])
    events = segment.apb[index][5]
    changed = with_read(segment, index, events + delta)
    errors, _ = hist_errors(changed, result, readout_from)
    assert any(error.startswith(f"HIST_EVENTS read at cycle {segment.apb[index][0]} returned") for error in errors)
    assert len([error for error in errors if "bins sum to" in error]) == HISTOGRAMS

    readout = checks.find_readouts(changed)[0]
    right = checks.find_readouts(segment)[0]
    for problems in (checks.every_event_frozen(readout, result.counters["EVENTS"]),
                     checks.every_event_frozen(right, result.counters["EVENTS"] + delta)):
        assert len(problems) == 1 and problems[0].startswith("the frozen bank holds"), problems


@pytest.mark.parametrize("fault", ["pending", "width of h = 5", "width of h = 0"])
def test_hist_wrong_status_caught(closing, fault):
    segment, result, readout_from = closing
    index = read_index(segment, REG["HIST_STATUS"])
    status = segment.apb[index][5]
    wrong = {"pending": status | 1, "width of h = 5": status ^ 1 << (16 + 2 * 5),
             "width of h = 0": status ^ 1 << 17}[fault]
    changed = with_read(segment, index, wrong)
    errors, _ = hist_errors(changed, result, readout_from)
    assert any(error.startswith(f"HIST_STATUS read at cycle {segment.apb[index][0]} returned") for error in errors)
    if fault == "pending":
        readout = checks.find_readouts(changed)[0]
        assert any("PENDING set" in problem
                   for problem in checks.every_event_frozen(readout, result.counters["EVENTS"]))


@pytest.mark.parametrize("waits", [0, 1, 3])
def test_window_read_wait_states_caught(closing, waits):
    segment, result, _ = closing
    index = read_index(segment, hist_window(5, 17))
    changed = copy_log(segment)
    changed.apb_waits[index] = waits
    errors = []
    checks.check_wait_states(changed, result, errors.append)
    cycle = segment.apb[index][0]
    assert errors == [f"read of 0x{hist_window(5, 17):03x} at cycle {cycle} had {waits} wait state(s), model 2"]


def test_register_read_wait_states_caught(closing):
    segment, result, _ = closing
    for address in (REG["HIST_STATUS"], REG["HIST_EVENTS"]):
        index = read_index(segment, address)
        changed = copy_log(segment)
        changed.apb_waits[index] = 2
        errors = []
        checks.check_wait_states(changed, result, errors.append)
        assert len(errors) == 1, errors
        assert errors[0].startswith(f"read of 0x{address:03x}") and errors[0].endswith("had 2 wait state(s), model 0")


def test_unlogged_wait_states_caught(closing):
    segment, result, _ = closing
    changed = dataclasses.replace(segment, apb_waits=segment.apb_waits[:-1])
    errors = []
    checks.check_wait_states(changed, result, errors.append)
    assert errors == ["wait states not logged for every access or not given by the model"]
