import random
from collections import Counter

import cocotb
import pytest
from gpf_model import Model, Trace, generator
from gpf_model.formats import CAPACITY, LINKS, Cluster, Muon, Track

from . import checks
from .traffic import (FIRST_BX, LEAD_IN, address, commit, event_list, first_phase0, physics_commits_mid_run,
                      run_module, start, wait_not_busy)

EVENTS = 200
VERTEX_Z0 = 40
PT_OUT_MAX = 16383
SLOTS = 46

NEUTRAL, PHOTON, HMINUS, HPLUS, EMINUS, EPLUS, MUMINUS, MUPLUS = range(8)
HADRONS, ELECTRONS = (HMINUS, HPLUS), (EMINUS, EPLUS)

# Every neutral with a PV track in its cone gets weight 256, nothing links and no cut applies,
# so a neutral keeps its cluster pt exactly
PLAIN_NEUTRALS = {"HAD_DR2": 0, "EM_DR2": 0, "MU_DR2": 0, "RES_K": 0, "PUPPI_R2": 1 | 0xFFFF << 16}
PLAIN_NEUTRALS.update({f"PUPPI_MEDIAN{band}": 0x8000 for band in range(4)})
PLAIN_NEUTRALS.update({f"PUPPI_RMS{band}": 0 for band in range(4)})


def track(eta, phi, pt, charge=1, quality=5, z0=VERTEX_Z0):
    return Track(pt=pt, eta=eta, phi=phi, z0=z0, d0=0, quality=quality, charge=charge)


def cluster(eta, phi, pt, quality=0):
    return Cluster(pt=pt, eta=eta, phi=phi, quality=quality)


def output_pt(pt):
    return min(PT_OUT_MAX, (pt + 1) >> 1)


def built_ids(event):
    return sorted(candidate.pid for candidate in event.candidates)


def frame_ids(words):
    return checks.emitted_ids(words)


def frame_words(words):
    return words[1:1 + min(checks.header_fields(words[0])["emitted"], SLOTS)]


def word_position(word):
    eta = (word >> 14) & 0xFFF
    phi = (word >> 26) & 0x7FF
    return (eta - 0x1000 if eta & 0x800 else eta, phi - 0x800 if phi & 0x400 else phi)


def pair_up(events, result, frames):
    """Model event and frame of every event after the lock event."""
    model = {event.bx: event for event in result.events}
    pairs = []
    for event in events[1:]:
        assert event.bx in model, f"the model started no event with crossing {event.bx}"
        assert event.bx in frames, f"no frame with crossing {event.bx}"
        pairs.append((model[event.bx], frames[event.bx]))
    return pairs


def model_only(name):
    """The case run through the model alone, with its frames in place of the lane."""
    contents, settings, _ = DIRECTED[name]()
    events = event_list(contents, VERTEX_Z0)
    apb, cycle = [], 10
    for register, value in list((settings or {}).items()) + ([("COMMIT", 1)] if settings else []):
        apb.append((cycle, True, address(register), value, 0xF))
        cycle += 3
    phase0 = cycle + 40
    beats = generator.stream(events, phase0)
    result = Model().run(Trace(ready_cycle=0, beats=beats, apb=apb, end_cycle=phase0 + 48 * len(events) + 400))
    frames = {words[0] & 0xFFF: list(words) for words in result.frames}
    return pair_up(events, result, frames)


async def run_directed(dut, name):
    """Run one directed case on the DUT against the model, then its own checks on the model and the lane.

    The case checks run before the bit-exact verdict is raised, so that a
    fault is reported by its case first.
    """
    contents, settings, check = DIRECTED[name]()
    env = await start(dut, name, len(contents) + 2)
    if settings:
        await commit(env, settings)
        await wait_not_busy(env)
    events = event_list(contents, VERTEX_Z0)
    env.plan(generator.stream(events, max(first_phase0(env), env.cycle + LEAD_IN)), exact=True)

    failure = None
    try:
        await env.finish(min_frames=len(contents))
    except AssertionError as error:
        failure = error
    assert env.results, f"no model result: {failure}"
    check(pair_up(events, env.results[-1], checks.frames_by_bx(env.segment)))
    if failure is not None:
        raise failure


# LINKING AND TAGS

def charged_pion():
    """A 20 GeV track with 2 GeV EM and 18 GeV hadronic deposits gives one charged hadron and no neutral."""
    contents = [
        {"tracks": [track(20, 10, 160)], "em": [cluster(22, 11, 16, quality=2)], "hadronic": [cluster(25, 8, 144)]},
        {"tracks": [track(-60, -30, 160, charge=0)], "em": [cluster(-61, -28, 16, quality=12)],
         "hadronic": [cluster(-55, -33, 144)]},
    ]

    def check(pairs):
        for (event, words), hadron in zip(pairs, (HPLUS, HMINUS)):
            assert built_ids(event) == [hadron], f"model builds {built_ids(event)}, expected one charged hadron"
            assert event.track_sums == [144] and event.remainders["HAD"] == [0], (
                f"model sum {event.track_sums}, remainder {event.remainders['HAD']}")
            header = checks.header_fields(words[0])
            assert header["built"] == 1 and frame_ids(words) == [hadron], (
                f"frame of crossing {event.bx}: built {header['built']}, ids {frame_ids(words)}, "
                f"expected one id {hadron}")

    return contents, None, check


def electron_limits():
    """E/p exactly at the tolerance on both sides and one step past, quality at the minimum and one under."""
    # |pt_em - 160| * 16 <= 160 * 8 holds for 80 <= pt_em <= 240
    cases = [(8, 240, True), (8, 241, False), (8, 80, True), (8, 79, False), (8, 160, True), (7, 160, False),
             (15, 160, True)]
    contents = [{"tracks": [track(30, 20, 160)], "em": [cluster(31, 21, pt, quality)]} for quality, pt, _ in cases]

    def check(pairs):
        for (event, words), (quality, em_pt, electron) in zip(pairs, cases):
            want = EPLUS if electron else HPLUS
            charged = [pid for pid in built_ids(event) if pid >= HMINUS]
            assert charged == [want], f"model: quality {quality} EM pt {em_pt} gives {charged}, expected {want}"
            assert event.electrons == [electron], f"model tag {event.electrons}, quality {quality} pt {em_pt}"
            ids = [pid for pid in frame_ids(words) if pid >= HMINUS]
            assert ids == [want], f"frame: quality {quality} EM pt {em_pt} gives ids {ids}, expected {want}"

    return contents, None, check


def em_tie():
    """Two EM clusters claim one track at equal dR2: the lower slot keeps it, the other is a photon."""
    poor, good = 3, 12
    contents = [
        {"tracks": [track(0, 0, 160)], "em": [cluster(10, 0, 160, poor), cluster(-10, 0, 160, good)]},
        {"tracks": [track(0, 0, 160)], "em": [cluster(10, 0, 160, good), cluster(-10, 0, 160, poor)]},
        {"tracks": [track(40, 20, 160)], "em": [cluster(40, 30, 160, poor), cluster(46, 28, 160, good)]},
    ]

    def check(pairs):
        for (event, words), electron in zip(pairs, (False, True, False)):
            assert event.em_links == [0, None], f"model EM links {event.em_links}, expected slot 0 to keep the track"
            want = EPLUS if electron else HPLUS
            assert built_ids(event) == sorted([want, PHOTON]), f"model builds {built_ids(event)}"
            photons = [record["index"] for record in event.neutrals if record["pid"] == PHOTON]
            assert photons == [57], f"model photons {photons}, expected input index 57"
            assert sorted(frame_ids(words)) == sorted([PHOTON, want]), (
                f"frame of crossing {event.bx}: ids {frame_ids(words)}, expected {want} and a photon")

    return contents, None, check


def muon_and_electron():
    """A track claimed by a muon and an electron-like EM cluster is a muon, the cluster a full-pt photon."""
    contents = [
        {"tracks": [track(0, 0, 200, charge=0)], "em": [cluster(-2, 1, 200, 12)],
         "muons": [Muon(pt=200, eta=1, phi=1, charge=0, quality=12)]},
        {"tracks": [track(-100, 50, 120, charge=1)], "em": [cluster(-101, 53, 118, 15)],
         "muons": [Muon(pt=130, eta=-99, phi=50, charge=1, quality=3)]},
    ]

    def check(pairs):
        for (event, words), (muon, em_pt) in zip(pairs, ((MUMINUS, 200), (MUPLUS, 118))):
            assert event.mu_links == [0] and event.em_links == [0], (
                f"model links mu {event.mu_links} em {event.em_links}")
            assert event.electrons == [False], "model tags an electron on a muon track"
            assert [pid for pid in built_ids(event) if pid >= HMINUS] == [muon], f"model builds {built_ids(event)}"
            assert event.remainders["EM"] == [em_pt], f"model EM remainder {event.remainders['EM']}, not {em_pt}"
            ids = frame_ids(words)
            assert muon in ids and PHOTON in ids and not set(ids) & set(ELECTRONS + HADRONS), (
                f"frame ids {ids}, expected {muon} and a photon")

    return contents, None, check


# NEUTRALS

def resolution_cut():
    """Remainders exactly at the resolution cut give nothing, one above gives a neutral."""
    # Hadronic pt 400 is bin 6, a cut of 32 * 64 / 16 = 128. EM pt 16 and 17 are bin 0, a cut of 32 * 8 / 16 = 16.
    contents = [
        {"tracks": [track(60, 20, 272)], "hadronic": [cluster(50, 20, 400)]},
        {"tracks": [track(60, 20, 271)], "hadronic": [cluster(50, 20, 400)]},
        {"tracks": [track(30, 10, 400)], "em": [cluster(0, 0, 16)]},
        {"tracks": [track(30, 10, 400)], "em": [cluster(0, 0, 17)]},
    ]
    wanted = [[], [NEUTRAL], [], [PHOTON]]

    def check(pairs):
        for (event, words), neutrals in zip(pairs, wanted):
            built = [pid for pid in built_ids(event) if pid < HMINUS]
            assert built == neutrals, f"model neutrals {built} for crossing {event.bx}, expected {neutrals}"
            ids = frame_ids(words)
            assert checks.header_fields(words[0])["built"] == 1 + len(neutrals), f"frame built count, ids {ids}"
            assert [pid for pid in ids if pid < HMINUS] == neutrals, f"frame ids {ids}, expected {neutrals}"

    return contents, None, check


def neutral_pt_range():
    """A neutral past the output pt range saturates, and a saturated track sum leaves no remainder."""
    contents = [
        {"tracks": [track(40, 30, 400)], "hadronic": [cluster(0, 0, 0xFFFF)]},
        {"tracks": [track(105, -40, 40000), track(95, -40, 40000), track(60, 10, 400)],
         "hadronic": [cluster(100, -40, 0xFFFF)]},
    ]

    def check(pairs):
        (wide, wide_words), (summed, summed_words) = pairs
        neutral = [c for c in wide.candidates if c.pid == NEUTRAL]
        assert len(neutral) == 1 and output_pt(neutral[0].pt) == PT_OUT_MAX, f"model neutral {neutral}"
        words = [word for word in frame_words(wide_words) if checks.candidate_keys(word)[1] == NEUTRAL]
        assert len(words) == 1 and words[0] & 0x3FFF == PT_OUT_MAX, f"frame neutrals {[hex(w) for w in words]}"
        assert summed.track_sums == [0xFFFF] and NEUTRAL not in built_ids(summed), (
            f"model sums {summed.track_sums}, candidates {built_ids(summed)}")
        assert NEUTRAL not in frame_ids(summed_words), f"frame ids {frame_ids(summed_words)}"

    return contents, None, check


def grid_positions(count):
    positions = [(eta, phi) for phi in (-70, -35, 0, 35, 70) for eta in range(-165, 166, 15)]
    return positions[:count]


def truncation_case(high_charged, tied_charged, tied_hadronic, tied_em, seed):
    """Charged tracks above the tie, then a tie of charged and neutral candidates across the cut."""
    rng = random.Random(seed)
    positions = grid_positions(high_charged + tied_charged + tied_hadronic + tied_em)
    rng.shuffle(positions)
    tracks = [track(*positions.pop(), 402, charge=rng.getrandbits(1)) for _ in range(high_charged)]
    tracks += [track(*positions.pop(), 200, charge=rng.getrandbits(1)) for _ in range(tied_charged)]
    rng.shuffle(tracks)
    hadronic = [cluster(*positions.pop(), 200) for _ in range(tied_hadronic)]
    em = [cluster(*positions.pop(), 200) for _ in range(tied_em)]
    return {"tracks": tracks, "hadronic": hadronic, "em": em}


def expected_order(content):
    """Kept (id, eta, phi) in frame order by the interface rules (pt, then id, then input index) and the cut."""
    keys = []
    for slot, item in enumerate(content["tracks"]):
        keys.append((-output_pt(item.pt), HPLUS if item.charge else HMINUS, slot, item.eta, item.phi))
    for slot, item in enumerate(content["hadronic"]):
        keys.append((-output_pt(item.pt), NEUTRAL, 32 + slot, item.eta, item.phi))
    for slot, item in enumerate(content["em"]):
        keys.append((-output_pt(item.pt), PHOTON, 56 + slot, item.eta, item.phi))
    keys.sort()
    return [(pid, eta, phi) for _, pid, _, eta, phi in keys[:SLOTS]], max(0, len(keys) - SLOTS)


def truncation_ties():
    """Equal output pt across the cut among neutral hadrons, photons and charged hadrons."""
    contents = [
        truncation_case(32, 0, 10, 8, 1),
        truncation_case(20, 12, 10, 8, 2),
        truncation_case(0, 32, 24, 16, 3),
        truncation_case(30, 2, 24, 16, 4),
    ]

    def check(pairs):
        for (event, words), content in zip(pairs, contents):
            order, truncated = expected_order(content)
            assert event.truncated == truncated, f"model truncates {event.truncated}, expected {truncated}"
            model_order = [(pid, *word_position(word)) for pid, word in
                           zip(checks.emitted_ids(event.words), frame_words(event.words))]
            assert model_order == order, f"model order differs from the rule for crossing {event.bx}"
            seen = [(pid, *word_position(word)) for pid, word in zip(frame_ids(words), frame_words(words))]
            assert seen == order, (f"frame of crossing {event.bx}: kept {Counter(p for p, _, _ in seen)}, "
                                   f"expected {Counter(p for p, _, _ in order)}")
            assert checks.trailer_fields(words[47])["truncated"] == truncated, "frame truncated count"

    return contents, PLAIN_NEUTRALS, check


def empty_after_full():
    """Empty events right after full ones carry nothing over."""
    source = generator.Generator("physics")
    contents = []
    for full in (True, False, True, False, False, True):
        event = source.physics_full() if full else generator.EventObjects()
        contents.append({"tracks": event.tracks, "hadronic": event.hadronic, "em": event.em, "muons": event.muons})

    def check(pairs):
        for (event, words), content in zip(pairs, contents):
            header = checks.header_fields(words[0])
            if content["tracks"]:
                assert event.built > 0 and header["built"] == event.built, f"full event built {header['built']}"
            else:
                assert event.built == 0 and header["built"] == 0, f"empty event built {header['built']}"
                assert words[1:47] == [0] * 46, f"empty event at crossing {event.bx} carries candidates"

    return contents, None, check


DIRECTED = {case.__name__: case for case in (charged_pion, electron_limits, em_tie, muon_and_electron,
                                              resolution_cut, neutral_pt_range, truncation_ties, empty_after_full)}


def directed_test(name):
    async def run(dut):
        await run_directed(dut, name)

    run.__name__ = name
    run.__qualname__ = name
    run.__doc__ = DIRECTED[name].__doc__
    return cocotb.test()(run)


for _name in DIRECTED:
    globals()[_name + "_test"] = directed_test(_name)


# FULL OCCUPANCY

@cocotb.test()
async def full_physics(dut):
    """200 full physics events back to back, every candidate class on the lane, fixed latency."""
    env = await start(dut, "full_physics", EVENTS + 1)
    source = generator.Generator("saturated")
    events = source.physics_run(FIRST_BX, EVENTS + 1, full=True)
    lags = generator.random_lags(source.rng, len(events))
    env.plan(generator.stream(events, first_phase0(env), lags), exact=True)

    failure, summary = None, None
    try:
        summary = await env.finish(min_frames=EVENTS)
    except AssertionError as error:
        failure = error
    assert env.results, f"no model result: {failure}"
    for event in env.results[-1].events[:EVENTS]:
        stored = tuple(len(event.objects[name]) for name in LINKS)
        assert stored == CAPACITY, f"event {event.bx} stores {stored}, every slot should be filled"
    frames = checks.observed_frames(env.segment)
    seen = Counter(checks.class_of(pid) for words in frames for pid in frame_ids(words))
    missing = [name for name in checks.CLASS_IDS if not seen[name]]
    assert not missing, f"classes never emitted: {missing} (emitted {dict(seen)})"
    dut._log.info("%d frames, emitted classes %s", len(frames), dict(seen))
    if failure is not None:
        raise failure
    latency = summary[-1]["latency"]
    assert isinstance(latency, int) and latency <= 320, f"latency {latency}"


# CONFIGURATION UNDER TRAFFIC

@cocotb.test()
async def linking_config_mid_run(dut):
    """Resolution tables, res_k and the dR limits rewritten by COMMIT while physics events run."""
    first = {"RES_K": 0x08, "HAD_RES2": 4, "HAD_RES3": 600, "EM_RES0": 2, "EM_RES1": 300, "HAD_DR2": 900,
             "EM_DR2": 2000, "MU_DR2": 400}
    second = {"RES_K": 0x40, "HAD_RES0": 0, "EM_RES3": 0xFFFF, "HAD_DR2": 0xFFFF, "EM_DR2": 100}
    await physics_commits_mid_run(dut, "linking_config_mid_run", 8 * 48 + 19, first, second)


CASES = ["full_physics", *DIRECTED, "linking_config_mid_run"]


def test_full_physics_on_model():
    """Full physics events fill every slot, and the model emits every candidate class from them."""
    source = generator.Generator("saturated")
    events = source.physics_run(FIRST_BX, 41, full=True)
    beats = generator.stream(events, 30)
    result = Model().run(Trace(ready_cycle=0, beats=beats, end_cycle=30 + 48 * len(events) + 400))
    # The lock drops three events after the traffic ends, and those events send empty frames
    assert len(result.frames) == 43
    seen = Counter()
    for event in result.events[:40]:
        assert tuple(len(event.objects[name]) for name in LINKS) == CAPACITY
        seen.update(checks.class_of(pid) for pid in checks.emitted_ids(event.words))
    assert all(seen[name] for name in checks.CLASS_IDS), f"emitted classes {dict(seen)}"


@pytest.mark.parametrize("case", list(DIRECTED))
def test_neutral_case_on_model(case):
    """The directed cases and their checks on the model alone, without the simulator."""
    DIRECTED[case]()[2](model_only(case))


@pytest.mark.parametrize("case", CASES)
def test_top_neutral(case):
    run_module(__name__, case)
