import cocotb
import numpy as np
import pytest
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from gpf_model import Model, Trace, generator, puppi
from gpf_model.formats import THRESHOLD_CLASS, Cluster, Track, is_charged, pack_candidate
from gpf_model.framer import OutputBuffer, build_frame
from gpf_model.packer import output_fields
from gpf_model.regs import RESET_CONFIG

from . import checks
from . import lane_runs as lr
from . import stimulus as st
from .env import TopEnv
from .helpers import counter_reads, table_test
from .registers import COUNTERS, REG, pup_suppress
from .traffic import (FIRST_BX, LEAD_IN, commit, cycles_for, event_list, first_phase0, random_events, rng_for,
                      run_module, start, wait_not_busy)

LATENCY = 256
SLOTS = 46
FRAME_WORDS = 48
PUP_HEADER_TAG = 0xC3
PUP_TRAILER_TAG = 0x3C
DROPPED_BIT = 53
VERTEX_Z0 = 40
OFF_VERTEX_Z0 = VERTEX_Z0 + 200

NEUTRAL, PHOTON, HMINUS, HPLUS = range(4)


def suppress(chs_enable, weight_threshold):
    return (chs_enable & 1) | (weight_threshold & 0x1FF) << 16


# PUPPI STREAM BY THE SPECIFICATION
# The selection, the counts, the tags and the drop flags are worked out here
# from the rules of the stream, apart from the model's PUPPI code. Candidates,
# weights and words come from the model, as they do on the main lane.

def pup_keeps(candidate, fields, config):
    if fields.pt == 0 or fields.pt < config["pup_" + THRESHOLD_CLASS[fields.pid]]:
        return False
    if is_charged(fields.pid):
        return bool(candidate.pv)
    return candidate.weight >= config["pup_weight_threshold"]


def pup_selection(event, config=None):
    """Survivors of the PUPPI stream as (key, word) in frame order, and its suppressed count."""
    config = event.config if config is None else config
    kept = []
    for candidate in event.candidates:
        fields = output_fields(candidate, config)
        if pup_keeps(candidate, fields, config):
            kept.append(((-fields.pt, fields.pid, candidate.index), pack_candidate(fields)))
    kept.sort()
    return kept, len(event.candidates) - len(kept)


def pup_frame(event, dropped, config=None):
    kept, suppressed = pup_selection(event, config)
    slots = [word for _, word in kept[:SLOTS]]
    words = build_frame(event.bx, event.built, slots, suppressed, len(kept) - len(slots), event.flags,
                        event.vtx_missing, dropped)
    words[0] = words[0] & ~(0xFF << 56) | PUP_HEADER_TAG << 56
    words[47] = words[47] & 0x00FF_FFFF | PUP_TRAILER_TAG << 24
    words[47] |= checks.frame_crc(words) << 32
    return words


def pup_decisions(events, transfer_cycles):
    """(written, dropped flag) of the PUPPI frame of every event, by the buffer rule."""
    buffer = OutputBuffer(transfer_cycles)
    return [buffer.decide(event.decision_cycle, event.header_cycle) for event in events]


def counts(words):
    header, trailer = checks.header_fields(words[0]), checks.trailer_fields(words[47])
    return {"built": header["built"], "emitted": header["emitted"], "truncated": trailer["truncated"],
            "suppressed": trailer["suppressed"], "dropped": header["dropped"]}


# CHECKS OF BOTH LANES

def pup_transfer_cycles(segment, ready):
    return None if ready else [cycle for cycle, _, _ in segment.pup]


def pup_lane_ready(segment):
    """A segment without a stalled PUPPI word keeps the nominal timing, whatever pause was set."""
    return segment.pup_stalls == 0


def pup_frames(segment):
    """Complete PUPPI frames of one segment as (header cycle, words)."""
    frames, _ = checks.split_frames(segment.pup, lambda problem: None, final=False)
    return [(frame[0][0], [data for _, data in frame]) for frame in frames]


def stream_problems(env, index):
    """Observed PUPPI frames and the model's PUPPI results of one segment against the stream rules."""
    segment, result = env.segments[index], env.results[index]
    ready = pup_lane_ready(segment)
    decisions = pup_decisions(result.events, pup_transfer_cycles(segment, ready))
    problems = []

    # MODEL PER EVENT
    for event, (written, flag) in zip(result.events, decisions):
        kept, suppressed = pup_selection(event)
        slots = [word for _, word in kept[:SLOTS]]
        model = (event.pup_emitted_words, event.pup_suppressed, event.pup_truncated, event.pup_dropped)
        if model != (slots, suppressed, len(kept) - len(slots), not written):
            problems.append(f"model PUPPI stream of phase 0 {event.phase0} differs from the stream rules")
        if written and event.pup_words != pup_frame(event, flag):
            problems.append(f"model PUPPI frame of phase 0 {event.phase0} differs from the stream rules")

    # LANE
    expected = [(event, pup_frame(event, flag)) for event, (written, flag) in zip(result.events, decisions) if written]
    frames = pup_frames(segment)
    final = index == len(env.segments) - 1
    if (final and len(frames) != len(expected)) or len(frames) > len(expected):
        problems.append(f"segment {index}: {len(frames)} PUPPI frames observed, {len(expected)} by the stream rules")
    for (cycle, words), (event, want) in zip(frames, expected):
        if words != want:
            bad = [word for word in range(FRAME_WORDS) if words[word] != want[word]]
            problems.append(f"PUPPI frame at cycle {cycle} (phase 0 {event.phase0}) differs from the stream rules "
                            f"in {len(bad)} word(s), first word {bad[0]}")
        if ready and cycle != event.phase0 + LATENCY:
            problems.append(f"PUPPI header at cycle {cycle} for phase 0 {event.phase0}")
    return problems


def main_lane_problems(env, index):
    """Every main frame of one segment written and at phase 0 plus 256, with no word held back."""
    segment, result = env.segments[index], env.results[index]
    problems = []
    dropped = [event.phase0 for event in result.events if event.dropped]
    if dropped:
        problems.append(f"main frames dropped at phase 0 {dropped[:5]}")
    if segment.out_stalls:
        problems.append(f"main lane held {segment.out_stalls} words back")
    starts = [segment.out[word][0] for word in range(0, len(segment.out), FRAME_WORDS)]
    for cycle, event in zip(starts, [event for event in result.events if event.words is not None]):
        if cycle != event.phase0 + LATENCY:
            problems.append(f"main header at cycle {cycle} for phase 0 {event.phase0}")
    return problems


def counter_problems(env):
    """Event and candidate counters of both streams against the stream rules and conservation."""
    values = counter_reads(env)
    segment, result = env.segment, env.results[-1]
    events = result.events
    selections = [pup_selection(event) for event in events]
    decisions = pup_decisions(events, pup_transfer_cycles(segment, pup_lane_ready(segment)))
    written = sum(1 for written, _ in decisions if written)
    want = {
        "CAND_BUILT": sum(event.built for event in events),
        "FRAMES_DROPPED": sum(1 for event in events if event.dropped),
        "PUP_FRAMES": written,
        "PUP_FRAMES_DROPPED": len(events) - written,
        "PUP_CAND_EMITTED": sum(min(SLOTS, len(kept)) for kept, _ in selections),
        "PUP_CAND_TRUNCATED": sum(max(0, len(kept) - SLOTS) for kept, _ in selections),
        "PUP_CAND_SUPPRESSED": sum(suppressed for _, suppressed in selections),
    }
    problems = [f"{name} reads {values[name]}, the stream rules give {value}"
                for name, value in want.items() if values[name] != value]
    built = values["CAND_BUILT"]
    main = sum(values[f"CAND_{name}"] for name in ("EMITTED", "TRUNCATED", "SUPPRESSED"))
    pup = sum(values[f"PUP_CAND_{name}"] for name in ("EMITTED", "TRUNCATED", "SUPPRESSED"))
    if not main == pup == built:
        problems.append(f"CAND_BUILT reads {built}, the main counters add up to {main}, the PUPPI ones to {pup}")
    return problems


def pup_problems(env):
    """The PUPPI stream rules in every segment, then the counters."""
    problems = []
    for index in range(len(env.segments)):
        problems += stream_problems(env, index)
    return problems + counter_problems(env)


async def conclude(env, lane_always_ready=True, min_frames=1):
    """The environment's checks of both lanes against the model, then the PUPPI stream rules and the counters."""
    return await lr.conclude(env, pup_problems, "PUPPI stream", lane_always_ready, min_frames)


async def write_settings(env, settings):
    for register, value in settings.items():
        await env.write(REG[register], value)


# DIRECTED EVENTS

def track(eta, phi, pt, z0=VERTEX_Z0, charge=1):
    return Track(pt=pt, eta=eta, phi=phi, z0=z0, d0=0, quality=5, charge=charge)


def cluster(eta, phi, pt, quality=3):
    return Cluster(pt=pt, eta=eta, phi=phi, quality=quality)


def lane_for_weight(low, high, config=RESET_CONFIG, band=0):
    """Eta offset and pt of one PV lane that gives a lone neutral a weight strictly between low and high.

    The lane sits beyond the hadronic link limit and inside the cone, so it
    only weights the neutral. The model's arithmetic decides the weight.
    """
    nearest = int(np.ceil(np.sqrt(config["had_dr2_max"])))
    farthest = int(np.floor(np.sqrt(config["r0_sq"])))
    median, rms = config["puppi_median"][band], config["puppi_rms"][band]
    for offset in range(nearest + 4, farthest + 1):
        for pt in range(1, 4096):
            value = puppi.weight(puppi.alpha(puppi.cone_term(offset * offset, pt)), median, rms)
            if low < value < high:
                return offset, pt
            if value >= high:
                break
    raise ValueError(f"no single lane gives a weight between {low} and {high}")


def neutral_weights(event):
    return {record["index"]: record["weight"] for record in event.neutrals}


def emitted(words):
    return words[1:1 + min(SLOTS, counts(words)["emitted"])]


# FINDING P1

P1_SETTINGS = {"SUPPRESS": suppress(0, RESET_CONFIG["weight_threshold"])}

# (main emitted, main suppressed, PUPPI emitted, PUPPI suppressed) by the rules of both streams
P1_COUNTS = [(3, 1, 2, 2), (3, 1, 1, 3)]


def p1_contents():
    """Charged candidates off the PV under chs_enable 0 and a neutral whose weight lies between the two weight
    thresholds, so the main stream suppresses the neutral and the PUPPI stream the charged candidates (1 and 2 in
    the minimal event, 1 and 3 with a photon and a PV lane in the halo)."""
    offset, pt = lane_for_weight(RESET_CONFIG["pup_weight_threshold"], RESET_CONFIG["weight_threshold"])
    minimal = {
        "tracks": [track(offset, 0, pt), track(-100, 40, 300, z0=OFF_VERTEX_Z0),
                   track(-100, -40, 200, z0=OFF_VERTEX_Z0, charge=0)],
        "hadronic": [cluster(0, 0, 4000)],
    }

    # The PV lane in the halo builds no candidate
    photon_eta = RESET_CONFIG["core_eta_half"] - offset + 8
    photon = {
        "tracks": [track(-100, 40, 300, z0=OFF_VERTEX_Z0), track(photon_eta + offset, 0, pt),
                   track(-100, -40, 200, z0=OFF_VERTEX_Z0, charge=0), track(-40, 70, 90, z0=OFF_VERTEX_Z0)],
        "em": [cluster(photon_eta, 0, 3000)],
    }
    return [minimal, photon]


def check_p1(records, contents):
    for (event, main, pup), (main_emitted, main_suppressed, pup_emitted, pup_suppressed) in zip(records, P1_COUNTS):
        weights = list(neutral_weights(event).values())
        low, high = event.config["pup_weight_threshold"], event.config["weight_threshold"]
        assert len(weights) == 1 and low < weights[0] < high, (
            f"crossing {event.bx}: model neutral weights {weights}, expected one strictly between {low} and {high}")
        model = (event.emitted, event.suppressed, event.pup_emitted, event.pup_suppressed)
        assert model == (main_emitted, main_suppressed, pup_emitted, pup_suppressed), (
            f"crossing {event.bx}: the model's streams emit and suppress {model}")
        seen_main, seen_pup = counts(main), counts(pup)
        seen = (seen_main["emitted"], seen_main["suppressed"], seen_pup["emitted"], seen_pup["suppressed"])
        assert seen == model, f"crossing {event.bx}: the frames emit and suppress {seen}, expected {model}"
        for name, fields in (("main", seen_main), ("PUPPI", seen_pup)):
            assert fields["built"] == event.built == fields["emitted"] + fields["truncated"] + fields["suppressed"], (
                f"crossing {event.bx}: {name} frame breaks conservation {fields}")


def check_p1_counters(values):
    assert values["CAND_SUPPRESSED"] == sum(item[1] for item in P1_COUNTS), f"CAND_SUPPRESSED {values}"
    assert values["PUP_CAND_SUPPRESSED"] == sum(item[3] for item in P1_COUNTS), f"PUP_CAND_SUPPRESSED {values}"
    for prefix in ("CAND_", "PUP_CAND_"):
        total = sum(values[prefix + name] for name in ("EMITTED", "TRUNCATED", "SUPPRESSED"))
        assert total == values["CAND_BUILT"], f"{prefix}* add up to {total}, CAND_BUILT reads {values['CAND_BUILT']}"


# CANDIDATES OF ONE STREAM

SINGLE_SETTINGS = {
    "THR_HADRON": 4,
    "PUP_THR_HADRON": 40,
    "THR_PHOTON": 60,
    "PUP_THR_PHOTON": 4,
    "PUP_SUPPRESS": pup_suppress(128),
}

# Input index of the candidate that one stream keeps, and that stream
SINGLE_CANDIDATES = [(0, "main"), (56, "PUPPI"), (32, "main")]


def single_contents():
    """A PV hadron between the two hadron thresholds kept by the main stream only, a photon between the two photon
    thresholds kept by the PUPPI stream only, and a neutral hadron between the two weight thresholds kept by the
    main stream only."""
    offset, pt = lane_for_weight(RESET_CONFIG["weight_threshold"] + 20, 128 - 20)
    return [
        {"tracks": [track(20, 10, 40), track(-60, -30, 200, charge=0)]},
        {"tracks": [track(30, 0, 2000)], "em": [cluster(0, 0, 60)]},
        {"tracks": [track(offset - 60, 20, pt)], "hadronic": [cluster(-60, 20, 3000)]},
    ]


def candidate_word(event, index):
    candidate = next(item for item in event.candidates if item.index == index)
    return pack_candidate(output_fields(candidate, event.config))


def check_single(records, contents):
    for (event, main, pup), (index, stream) in zip(records, SINGLE_CANDIDATES):
        word = candidate_word(event, index)
        model = (word in event.emitted_words, word in event.pup_emitted_words)
        want = (stream == "main", stream == "PUPPI")
        assert model == want, (f"crossing {event.bx}: input index {index} in the model's main and PUPPI streams "
                               f"{model}, expected in the {stream} stream only")
        seen = (word in emitted(main), word in emitted(pup))
        assert seen == want, f"crossing {event.bx}: input index {index} on the main and PUPPI lanes {seen}"
    neutral = records[2][0]
    weight, config = neutral_weights(neutral)[32], neutral.config
    assert config["weight_threshold"] <= weight < config["pup_weight_threshold"], f"neutral hadron weight {weight}"


# TIES AT THE PUPPI CUT

# Every neutral with a PV lane in its cone weighs 256, nothing links and no resolution cut applies
TIE_SETTINGS = {"SUPPRESS": suppress(0, RESET_CONFIG["weight_threshold"]), "HAD_DR2": 0, "EM_DR2": 0, "MU_DR2": 0,
                "RES_K": 0, "PUPPI_R2": 1 | 0xFFFF << 16}
TIE_SETTINGS.update({f"PUPPI_MEDIAN{band}": 0x8000 for band in range(4)})
TIE_SETTINGS.update({f"PUPPI_RMS{band}": 0 for band in range(4)})
HIGH_PT, TIED_PT = 402, 200


def grid_positions():
    return [(eta, phi) for phi in (-70, -35, 0, 35, 70) for eta in range(-165, 166, 15)]


def tie_case(off_vertex, high, tied_charges, hadronic, em, seed):
    """Tracks off the PV and PV tracks above the tie, then PV tracks and neutrals tied at one output pt."""
    rng = np.random.default_rng(seed)
    places = [grid_positions()[index] for index in rng.permutation(len(grid_positions()))]
    tracks = [track(*places.pop(), HIGH_PT, z0=OFF_VERTEX_Z0, charge=int(rng.integers(0, 2)))
              for _ in range(off_vertex)]
    tracks += [track(*places.pop(), HIGH_PT, charge=int(rng.integers(0, 2))) for _ in range(high)]
    tracks += [track(*places.pop(), TIED_PT, charge=charge) for charge in tied_charges]
    tracks = [tracks[index] for index in rng.permutation(len(tracks))]
    return {"tracks": tracks, "hadronic": [cluster(*places.pop(), TIED_PT) for _ in range(hadronic)],
            "em": [cluster(*places.pop(), TIED_PT) for _ in range(em)]}


def tie_contents():
    """More than 46 PUPPI survivors with equal output pt at slots 46 and 47: two photons (input index), a photon and
    an h- (id), two h+ (input index), an h- and an h+ (id). Tracks off the PV under chs_enable 0 make the main cut
    fall elsewhere."""
    return [
        tie_case(10, 14, [0] * 4 + [1] * 4, 24, 16, 11),
        tie_case(6, 14, [0] * 6 + [1] * 6, 24, 8, 12),
        tie_case(8, 0, [0] * 12 + [1] * 12, 14, 12, 13),
        tie_case(8, 0, [0] * 20 + [1] * 4, 14, 12, 14),
    ]


def expected_pup_order(content):
    """PUPPI survivors as (pt, id, input index, eta, phi) in frame order, every neutral at weight 256."""
    keys = []
    for slot, item in enumerate(content.get("tracks", [])):
        if item.z0 == VERTEX_Z0:
            keys.append(((item.pt + 1) >> 1, HPLUS if item.charge else HMINUS, slot, item.eta, item.phi))
    for base, kind, pid in ((32, "hadronic", NEUTRAL), (56, "em", PHOTON)):
        for slot, item in enumerate(content.get(kind, [])):
            keys.append(((item.pt + 1) >> 1, pid, base + slot, item.eta, item.phi))
    return sorted(keys, key=lambda key: (-key[0], key[1], key[2]))


def word_keys(word):
    eta = (word >> 14) & 0xFFF
    phi = (word >> 26) & 0x7FF
    return word & 0x3FFF, (word >> 37) & 7, eta - 0x1000 if eta & 0x800 else eta, phi - 0x800 if phi & 0x400 else phi


def check_ties(records, contents):
    breaks = set()
    for (event, main, pup), content in zip(records, contents):
        assert all(weight == 256 for weight in neutral_weights(event).values()), (
            f"crossing {event.bx}: a neutral weighs less than 256, so the tie is not where it was built")
        order = expected_pup_order(content)
        assert len(order) > SLOTS, f"crossing {event.bx}: only {len(order)} PUPPI survivors"
        last, first_cut = order[SLOTS - 1], order[SLOTS]
        assert last[0] == first_cut[0], f"crossing {event.bx}: pt {last[0]} and {first_cut[0]} at the cut"
        breaks.add("id" if last[1] != first_cut[1] else "input index")

        assert (event.pup_emitted, event.pup_truncated) == (SLOTS, len(order) - SLOTS), (
            f"crossing {event.bx}: the model's PUPPI stream emits {event.pup_emitted} and truncates "
            f"{event.pup_truncated}")
        want = [(pt, pid, eta, phi) for pt, pid, _, eta, phi in order[:SLOTS]]
        for name, words in (("model", event.pup_emitted_words), ("lane", emitted(pup))):
            got = [word_keys(word) for word in words]
            assert got == want, (f"crossing {event.bx}: {name} PUPPI slots differ from the rule, first at slot "
                                 f"{next((n for n, (a, b) in enumerate(zip(got, want)) if a != b), len(got)) + 1}")
        seen = counts(pup)
        assert (seen["emitted"], seen["truncated"]) == (SLOTS, len(order) - SLOTS), f"crossing {event.bx}: {seen}"
        assert emitted(pup) != emitted(main), f"crossing {event.bx}: both lanes carry the same slots"
    assert breaks == {"id", "input index"}, f"ties at the cut broken only by {breaks}"


DIRECTED = {
    "pup_suppression_differs": (p1_contents, P1_SETTINGS, check_p1),
    "single_stream_candidates": (single_contents, SINGLE_SETTINGS, check_single),
    "pup_truncation_ties": (tie_contents, TIE_SETTINGS, check_ties),
}


async def run_directed(dut, name):
    contents_of, settings, check = DIRECTED[name]
    contents = contents_of()
    case = (lambda: contents, settings, lambda records: check(records, contents))
    env = await lr.run_directed(dut, name, case, settings, checks.CANDIDATE_LANES, conclude)
    if name == "pup_suppression_differs":
        check_p1_counters(counter_reads(env))


def model_only(name):
    """A directed case on the model alone, with the model's frames in place of both lanes."""
    contents_of, settings, check = DIRECTED[name]
    contents = contents_of()
    apb, cycle = [], 10
    for register, value in list(settings.items()) + [("COMMIT", 1)]:
        apb.append((cycle, True, REG[register], value, 0xF))
        cycle += 3
    events = event_list(contents, VERTEX_Z0)
    phase0 = cycle + 40
    result = Model().run(Trace(ready_cycle=0, beats=generator.stream(events, phase0), apb=apb,
                               end_cycle=phase0 + 48 * len(events) + 400))
    for event, (written, flag) in zip(result.events, pup_decisions(result.events, None)):
        assert written and event.pup_words == pup_frame(event, flag), f"model PUPPI frame of crossing {event.bx}"
    frames = [{words[0] & 0xFFF: list(words) for words in lane.model_frames(result)} for lane in checks.CANDIDATE_LANES]
    check(lr.pair_lanes(events, result.events, frames, checks.CANDIDATE_LANES), contents)


for _name in DIRECTED:
    globals()[_name + "_test"] = table_test(__name__, _name, run_directed, DIRECTED[_name][0].__doc__)


# BACKPRESSURE

BACKPRESSURE_EVENTS = 36
LONG_STALLS = [(3 * st.PERIOD + 5, 150), (14 * st.PERIOD + 20, 300)]


def stalls_at(stalls):
    return lambda cycle: any(begin <= cycle < begin + length for begin, length in stalls)


def drops(result, lane):
    return [event.phase0 for event in result.events if lane.dropped(event)]


def flag_problems(env):
    """The PUPPI frame written after a drop carries the dropped flag and every other one does not."""
    segment, result = env.segment, env.results[-1]
    decisions = pup_decisions(result.events, pup_transfer_cycles(segment, pup_lane_ready(segment)))
    flags = {words[0] & 0xFFF: (words[0] >> DROPPED_BIT) & 1 for words in checks.observed_frames(segment, checks.PUP)}
    problems, pending = [], False
    for event, (written, _) in zip(result.events, decisions):
        if not written:
            pending = True
            continue
        if flags.get(event.bx) != int(pending):
            problems.append(f"PUPPI frame of crossing {event.bx} has dropped flag {flags.get(event.bx)}, "
                            f"expected {int(pending)}")
        pending = False
    return problems


async def backpressure_run(dut, name, main_stalls, pup_stalls, pup_pauses=()):
    env = await start(dut, name, BACKPRESSURE_EVENTS)
    phase0 = first_phase0(env)
    env.plan(st.schedule(random_events(rng_for(name), BACKPRESSURE_EVENTS), phase0), exact=True)

    first = phase0 + LATENCY
    if main_stalls:
        env.set_out_pause(stalls_at([(first + begin, length) for begin, length in main_stalls]))
    if pup_stalls or pup_pauses:
        stalled = stalls_at([(first + begin, length) for begin, length in pup_stalls])
        short = {first + cycle for cycle in pup_pauses}
        env.set_pup_pause(lambda cycle: stalled(cycle) or cycle in short)
    values = await conclude(env, lane_always_ready=not main_stalls, min_frames=20)
    return env, values


@cocotb.test()
async def pup_lane_stalls_drop_frames(dut):
    """Long stalls on the PUPPI lane alone drop PUPPI frames, flagged in the next PUPPI header and counted in
    PUP_FRAMES_DROPPED, while the main lane drops nothing and keeps every header at phase 0 plus 256."""
    env, values = await backpressure_run(dut, "pup_lane_stalls_drop_frames", [], LONG_STALLS)
    result = env.results[-1]
    pup_drops = drops(result, checks.PUP)
    assert len(pup_drops) >= 2, f"the PUPPI lane drops {len(pup_drops)} frames, the stalls were too short"
    problems = main_lane_problems(env, len(env.segments) - 1) + flag_problems(env)
    if (values["FRAMES_DROPPED"], values["PUP_FRAMES_DROPPED"]) != (0, len(pup_drops)):
        problems.append(f"FRAMES_DROPPED {values['FRAMES_DROPPED']}, PUP_FRAMES_DROPPED "
                        f"{values['PUP_FRAMES_DROPPED']}, expected 0 and {len(pup_drops)}")
    assert not problems, f"{len(problems)} check(s) failed, first: {problems[0]}"


@cocotb.test()
async def main_lane_stalls_pup_unaffected(dut):
    """Long stalls on the main lane alone drop main frames, while every PUPPI frame is written, unflagged, at phase
    0 plus 256 on consecutive cycles."""
    env, values = await backpressure_run(dut, "main_lane_stalls_pup_unaffected", LONG_STALLS, [])
    result = env.results[-1]
    main_drops = drops(result, checks.OUT)
    assert len(main_drops) >= 2, f"the main lane drops {len(main_drops)} frames, the stalls were too short"
    problems = []
    if drops(result, checks.PUP) or env.segment.pup_stalls:
        problems.append(f"PUPPI lane drops {drops(result, checks.PUP)} and held {env.segment.pup_stalls} words back")
    if (values["FRAMES_DROPPED"], values["PUP_FRAMES_DROPPED"]) != (len(main_drops), 0):
        problems.append(f"FRAMES_DROPPED {values['FRAMES_DROPPED']}, PUP_FRAMES_DROPPED "
                        f"{values['PUP_FRAMES_DROPPED']}, expected {len(main_drops)} and 0")
    frames = pup_frames(env.segment)
    written = [event for event in result.events if event.pup_words is not None]
    if len(frames) != len(result.events) or len(written) != len(result.events):
        problems.append(f"{len(frames)} PUPPI frames for {len(result.events)} events")
    for (cycle, words), event in zip(frames, written):
        if cycle != event.phase0 + LATENCY or (words[0] >> DROPPED_BIT) & 1:
            problems.append(f"PUPPI frame of phase 0 {event.phase0} at cycle {cycle}, dropped flag "
                            f"{(words[0] >> DROPPED_BIT) & 1}")
    cycles = [cycle for cycle, _, _ in env.segment.pup]
    for begin in range(0, len(cycles), FRAME_WORDS):
        if cycles[begin:begin + FRAME_WORDS] != list(range(cycles[begin], cycles[begin] + FRAME_WORDS)):
            problems.append(f"PUPPI frame at cycle {cycles[begin]} not on consecutive cycles")
    assert not problems, f"{len(problems)} check(s) failed, first: {problems[0]}"


@cocotb.test()
async def both_lanes_stall(dut):
    """Different long stalls on the two lanes and short pauses on the PUPPI lane, each lane dropping, flagging and
    counting its own frames."""
    name = "both_lanes_stall"
    pauses = [int(cycle) for cycle in rng_for(name).choice(20 * st.PERIOD, size=40, replace=False)]
    env, values = await backpressure_run(dut, name, [(3 * st.PERIOD + 5, 150), (20 * st.PERIOD, 300)],
                                         [(7 * st.PERIOD + 11, 200), (16 * st.PERIOD + 30, 120)], pauses)
    result = env.results[-1]
    main_drops, pup_drops = drops(result, checks.OUT), drops(result, checks.PUP)
    assert main_drops and pup_drops, f"main lane drops {len(main_drops)}, PUPPI lane {len(pup_drops)}"
    assert set(main_drops) != set(pup_drops), "both lanes dropped the same events"
    problems = flag_problems(env)
    if (values["FRAMES_DROPPED"], values["PUP_FRAMES_DROPPED"]) != (len(main_drops), len(pup_drops)):
        problems.append(f"FRAMES_DROPPED {values['FRAMES_DROPPED']}, PUP_FRAMES_DROPPED "
                        f"{values['PUP_FRAMES_DROPPED']}, expected {len(main_drops)} and {len(pup_drops)}")
    assert not problems, f"{len(problems)} check(s) failed, first: {problems[0]}"


# PUPPI THRESHOLDS UNDER TRAFFIC

COMMIT_EVENTS = 36
FIRST_PUP_SETTINGS = {"PUP_SUPPRESS": pup_suppress(96), "PUP_THR_HADRON": 24, "PUP_THR_PHOTON": 12}
SECOND_PUP_SETTINGS = {"PUP_SUPPRESS": pup_suppress(4), "PUP_THR_NEUTRAL": 40, "PUP_THR_ELECTRON": 30,
                       "PUP_THR_MUON": 60, "PUP_THR_HADRON": 2}
PUP_FIELDS = {"PUP_SUPPRESS": "pup_weight_threshold", "PUP_THR_HADRON": "pup_thr_hadron",
              "PUP_THR_ELECTRON": "pup_thr_electron", "PUP_THR_MUON": "pup_thr_muon",
              "PUP_THR_NEUTRAL": "pup_thr_neutral", "PUP_THR_PHOTON": "pup_thr_photon"}


def field_values(settings):
    return {PUP_FIELDS[register]: value >> 16 if register == "PUP_SUPPRESS" else value
            for register, value in settings.items()}


def token_problems(events, commit_cycle, settings):
    """The first event whose phase 0 is at or after the COMMIT runs with the new values, the one before does not,
    and the token event's PUPPI frame shows the change."""
    token = next((index for index, event in enumerate(events) if event.phase0 >= commit_cycle), None)
    if not token:
        return [f"no event before and after the COMMIT at cycle {commit_cycle}"]
    new, before = events[token], events[token - 1]
    values = field_values(settings)
    problems = []
    if any(new.config[field] != value for field, value in values.items()):
        problems.append(f"the model's token event at phase 0 {new.phase0} does not run with {values}")
    if all(before.config[field] == value for field, value in values.items()):
        problems.append(f"the model's event at phase 0 {before.phase0}, before the token, runs with {values}")
    if pup_frame(new, 0) == pup_frame(new, 0, before.config):
        problems.append(f"the token event at phase 0 {new.phase0} gives the same PUPPI frame with the old values")
    return problems


@cocotb.test()
async def pup_thresholds_commit_mid_run(dut):
    """The PUPPI class and weight thresholds rewritten by COMMIT under full physics traffic, once inside an event and
    once in a phase-0 cycle, bit-exact on both lanes, the token event changed and the main lane untouched."""
    name = "pup_thresholds_commit_mid_run"
    env = await start(dut, name, COMMIT_EVENTS)
    source = generator.Generator("physics")
    phase0 = first_phase0(env)
    env.plan(generator.stream(source.physics_run(FIRST_BX, COMMIT_EVENTS, full=True), phase0), exact=True)

    await env.wait_cycle(phase0 + 8 * st.PERIOD + 23)
    await commit(env, FIRST_PUP_SETTINGS)
    await wait_not_busy(env)

    await write_settings(env, SECOND_PUP_SETTINGS)
    second = phase0 + 22 * st.PERIOD
    await env.access_at(second, True, REG["COMMIT"], 1)
    await env.wait_cycle(second + 4)
    await wait_not_busy(env)
    await conclude(env, min_frames=30)

    commits = [access[0] for access in env.segment.apb if access[1] and access[2] == REG["COMMIT"] and not access[6]]
    assert len(commits) == 2 and commits[1] == second, f"COMMIT accepted at cycles {commits}"
    events = env.results[-1].events
    problems = token_problems(events, commits[0], FIRST_PUP_SETTINGS)
    problems += token_problems(events, commits[1], SECOND_PUP_SETTINGS)

    # The same traffic without the writes
    trace = env.trace(env.segment, env.segment.end_cycle)
    trace.apb = [access for access in trace.apb if not access[1]]
    plain = Model().run(trace)
    if plain.frames != env.results[-1].frames:
        problems.append("the PUPPI settings changed a main frame")
    changed = [event.phase0 for event, other in zip(events, plain.events) if event.pup_words != other.pup_words]
    if len(changed) < 10:
        problems.append(f"only {len(changed)} PUPPI frames differ from a run without the commits")
    if changed and changed[0] < commits[0]:
        problems.append(f"the PUPPI frame of phase 0 {changed[0]} changed before the COMMIT at {commits[0]}")
    env.log.info("%d PUPPI frames differ from a run without the commits", len(changed))
    assert not problems, f"{len(problems)} check(s) failed, first: {problems[0]}"


# FULL OCCUPANCY

# The lanes of 1,000 full events are checked by jet_full_occupancy_1000
OCCUPANCY_EVENTS = 200

# At the reset thresholds the two streams of these events differ in about one frame in 200
LOW_PUP_SETTINGS = {"PUP_SUPPRESS": pup_suppress(1), "PUP_THR_HADRON": 1, "PUP_THR_ELECTRON": 1, "PUP_THR_MUON": 1,
                    "PUP_THR_NEUTRAL": 1, "PUP_THR_PHOTON": 1}


@cocotb.test()
async def pup_full_occupancy(dut):
    """200 full events back to back with both lanes ready and the PUPPI thresholds at 1: one PUPPI frame per event
    every 48 cycles, the header at phase 0 plus 256 on both lanes for every event, and PUPPI frames that differ from
    the main ones."""
    name = "pup_full_occupancy"
    env = await start(dut, name, OCCUPANCY_EVENTS + 1)
    await commit(env, LOW_PUP_SETTINGS)
    await wait_not_busy(env)
    source = generator.Generator("occupancy")
    events = [source.full_occupancy(bx) for bx in generator.bx_sequence(FIRST_BX, OCCUPANCY_EVENTS + 1)]
    lags = generator.random_lags(source.rng, len(events))
    env.plan(generator.stream(events, max(first_phase0(env), env.cycle + LEAD_IN), lags), exact=True)
    await conclude(env, min_frames=OCCUPANCY_EVENTS)

    frames = pup_frames(env.segment)
    model_events = env.results[-1].events
    assert len(frames) == len(model_events) >= OCCUPANCY_EVENTS, (
        f"{len(frames)} PUPPI frames for {len(model_events)} events")
    starts = [cycle for cycle, _ in frames]
    gaps = {later - earlier for earlier, later in zip(starts, starts[1:])}
    assert gaps == {st.PERIOD}, f"PUPPI headers {sorted(gaps)} cycles apart"
    latencies = {cycle - event.phase0 for cycle, event in zip(starts, model_events)}
    assert latencies == {LATENCY}, f"PUPPI latency {sorted(latencies)}"
    assert env.segment.pup_stalls == 0, f"the PUPPI lane held {env.segment.pup_stalls} words back"
    problems = main_lane_problems(env, len(env.segments) - 1)
    assert not problems, f"{len(problems)} main lane check(s) failed, first: {problems[0]}"

    differing = sum(1 for (_, words), event in zip(frames, model_events) if emitted(words) != emitted(event.words))
    assert differing >= OCCUPANCY_EVENTS // 2, f"only {differing} PUPPI frames carry other candidates than the main"
    dut._log.info("%d PUPPI frames, %d with other candidates than the main frame", len(frames), differing)


# RESET

RESET_EVENTS = 14
RESET_AT_EVENT = 9
RESET_CYCLES = 9


class ResetWatch:
    """pup_tvalid_o on every rising and falling edge while rst_ni is low, from the first edge of the test."""

    def __init__(self, env):
        self.env = env
        self.edges = {RisingEdge: set(), FallingEdge: set()}  # cycle count at each edge sampled in reset
        self.high = []

    def start(self):
        for edge in self.edges:
            cocotb.start_soon(self._watch(edge))
        return self

    async def _watch(self, edge):
        dut = self.env.dut
        while True:
            await edge(dut.clk_i)
            await ReadOnly()
            if int(dut.rst_ni.value):
                continue
            self.edges[edge].add(self.env.cycle)
            if int(dut.pup_tvalid_o.value):
                self.high.append(self.env.cycle)

    def problems(self, moment):
        """Problems of the first reset and of the one asserted in the cycle after moment.

        rst_ni falls after the falling edge of that cycle and rises just after
        the rising edge before the first ready cycle, so every falling edge
        from there and every rising edge between lies in reset.
        """
        release = self.env.next_ready_cycle - 2
        wanted = {RisingEdge: set(range(moment + 1, release)), FallingEdge: set(range(moment, release))}
        problems = [f"pup_tvalid_o high in reset at cycles {self.high[:5]}"] if self.high else []
        for edge, cycles in wanted.items():
            missed = sorted(cycles - self.edges[edge])
            if missed:
                problems.append(f"no sample of pup_tvalid_o in reset at the {edge.__name__} of cycles {missed}")
        if not set(range(1, 8)) <= self.edges[RisingEdge]:
            problems.append("the first reset was not watched on every edge")
        return problems


async def reset_in_traffic(dut, name, pup_stall=None):
    """Traffic, then a reset in the middle of an event while the lanes carry frames, watched on every edge."""
    env = TopEnv(dut, name, max_cycles=cycles_for(2 * RESET_EVENTS + 4))
    watch = ResetWatch(env).start()
    await env.start()
    rng = rng_for(name)
    phase0 = first_phase0(env)
    env.plan(st.schedule(random_events(rng, RESET_EVENTS), phase0), exact=True)

    moment = phase0 + RESET_AT_EVENT * st.PERIOD + 21
    if pup_stall:
        env.set_pup_pause(stalls_at([(moment + pup_stall[0], pup_stall[1])]))
    await env.wait_cycle(moment)
    held = bool(int(dut.pup_tvalid_o.value)) and not int(dut.pup_tready_i.value)
    reset = cocotb.start_soon(env.reset(cycles=RESET_CYCLES))
    return env, watch, rng, reset, held, moment


@cocotb.test()
async def pup_reset_mid_traffic(dut):
    """Reset while events are in flight and a PUPPI word waits on its stalled lane, pup_tvalid_o low on every edge
    of reset, then traffic again, bit-exact on both lanes in both segments."""
    name = "pup_reset_mid_traffic"
    env, watch, rng, reset, held, moment = await reset_in_traffic(dut, name, pup_stall=(-30, 80))
    await reset
    env.plan(st.schedule(random_events(rng, RESET_EVENTS), first_phase0(env)), exact=True)
    await conclude(env, min_frames=10)

    problems = watch.problems(moment)
    if not held:
        problems.append("no PUPPI word waited on the stalled lane when reset came")
    if len(env.segments) != 2 or not env.segments[0].pup:
        problems.append("no PUPPI transfer before the reset")
    assert not problems, f"{len(problems)} check(s) failed, first: {problems[0]}"


@cocotb.test()
async def pup_access_first_cycle(dut):
    """A PUPPI threshold written in the first cycle after a reset in traffic, read back with the PUPPI counters,
    committed, then traffic, bit-exact on both lanes."""
    name = "pup_access_first_cycle"
    env, watch, rng, reset, _, moment = await reset_in_traffic(dut, name)
    await env.wait_cycle(env.cycle + 3)
    assert env.in_reset
    ready = env.next_ready_cycle
    accesses = [(ready, True, REG["PUP_THR_HADRON"], 30), (ready + 2, False, REG["PUP_THR_HADRON"], 0),
                (ready + 4, False, COUNTERS["PUP_FRAMES"], 0), (ready + 6, False, COUNTERS["PUP_CAND_SUPPRESSED"], 0),
                (ready + 8, True, REG["COMMIT"], 1)]
    for cycle, write, address, data in accesses:
        cocotb.start_soon(env.access_at(cycle, write, address, data))
    await reset

    env.plan(st.schedule(random_events(rng, RESET_EVENTS), first_phase0(env)), exact=True)
    await conclude(env, min_frames=10)

    reads = {access[0]: access[5] for access in env.segment.apb if not access[1]}
    problems = watch.problems(moment)
    if [reads.get(ready + step) for step in (2, 4, 6)] != [30, 0, 0]:
        problems.append(f"PUP_THR_HADRON, PUP_FRAMES and PUP_CAND_SUPPRESSED read "
                        f"{[reads.get(ready + step) for step in (2, 4, 6)]} after the write in the first cycle")
    if any(event.config["pup_thr_hadron"] != 30 for event in env.results[-1].events):
        problems.append("the model does not run every event after the reset with the written threshold")
    assert not problems, f"{len(problems)} check(s) failed, first: {problems[0]}"


CASES = [*DIRECTED, "pup_lane_stalls_drop_frames", "main_lane_stalls_pup_unaffected", "both_lanes_stall",
         "pup_thresholds_commit_mid_run", "pup_full_occupancy", "pup_reset_mid_traffic",
         "pup_access_first_cycle"]


@pytest.mark.parametrize("case", list(DIRECTED))
def test_pup_case_on_model(case):
    """The directed cases and their checks on the model alone, both lanes from the model's frames."""
    model_only(case)


@pytest.mark.parametrize("case", CASES)
def test_top_pup(case):
    run_module(__name__, case)
