import copy
import zlib

import numpy as np
import pytest

import gpf_model

from . import checks
from . import stimulus as st
from .env import FRAME_WORDS, Segment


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
                lane.transfers(segment).extend((event.header_cycle + index, word, index == FRAME_WORDS - 1)
                                               for index, word in enumerate(words))
    return segment, result


def collect(segment, result):
    errors = []
    checks.check_lanes(segment, result, final=True, out_ready=True, pup_ready=True, errors=errors.append)
    return errors


def copy_segment(segment):
    return Segment(ready_cycle=segment.ready_cycle, beats=segment.beats, out=list(segment.out),
                   pup=list(segment.pup))


@pytest.fixture(scope="module")
def traffic():
    rng = np.random.default_rng(zlib.crc32(b"bench checks"))
    region = st.Region()
    events = [st.random_event(rng, st.bx_advance(100, k), region, gaps=True) for k in range(12)]
    return ideal_segment(events)


def test_model_frames_pass(traffic):
    segment, result = traffic
    assert len(result.frames) >= 10 and len(result.pup_frames) == len(result.frames)
    assert collect(segment, result) == []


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
