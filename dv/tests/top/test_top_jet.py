import math
from collections import Counter
from dataclasses import replace

import cocotb
import numpy as np
import pytest
from gpf_model import Model, Trace, generator
from gpf_model.accuracy import mht_accuracy
from gpf_model.formats import CAPACITY, LINKS, Cluster, Track
from gpf_model.jets import run_jets

from . import checks
from . import lane_runs as lr
from . import stimulus as st
from .helpers import table_test
from .lane_runs import (LONG_STALLS, PLAIN_STREAM, VERTEX_Z0, commit_settings, decided, dr2, drops, header_cycles,
                        latency_problems, link_pt, signed, stalls_at, token_problems, wrap, write_settings)
from .registers import (COUNTERS, HIST_RESET_WIDTHS, MODE_ERROR, REG, capture_ctrl, capture_fields, flag_bit,
                        jet_cone, jet_ht, jet_seed, region_center, region_core, region_halo)
from .traffic import FIRST_BX, LEAD_IN, first_phase0, rng_for, run_module, start, wait_not_busy

LATENCY = 256
JET_LATENCY = 364
JET_BUFFER_LIMIT = 20
JET_SLOTS = 16
PUP_SLOTS = 46
JET_PT_MAX = 0xFFFF
EMPTY_MHT_PHI = 399
JET_FIELDS = ("seed_threshold", "cone_dr2", "ht_threshold", "ht_eta")

# Core of 1022 x 1022 around the origin, no halo
WIDE_REGION = {"REGION_CORE": region_core(511, 511), "REGION_HALO": region_halo(0, 0)}


# FRAME FIELDS

def candidate(word):
    """(pt, eta, phi) of a PUPPI candidate word."""
    return word & 0x3FFF, signed(word >> 14, 12), signed(word >> 26, 11)


def jet_frame(words):
    """The fields of a 20-word jet frame, the jet words as a list."""
    frame = {**checks.jet_header_fields(words[0]), **checks.jet_sums_fields(words[17], words[18]),
             **checks.jet_trailer_fields(words[19])}
    frame["slots"] = [checks.jet_word_fields(word) for word in words[1:1 + min(frame["jets"], JET_SLOTS)]]
    return frame


def ht_problems(words, config):
    """The HT bit of every jet word against the HT cuts of the event's settings."""
    problems = []
    for slot, jet in enumerate(jet_frame(words)["slots"]):
        ht = jet["pt"] >= config["ht_threshold"] and abs(jet["eta"]) <= config["ht_eta"]
        if jet["ht"] != int(ht):
            problems.append(f"jet slot {slot + 1} (pt {jet['pt']}, eta {jet['eta']}) has HT bit {jet['ht']}")
    return problems


def frame_problems(words, config):
    return checks.jet_frame_problems(words) + ht_problems(words, config)


# CONE BY THE SPECIFICATION

def slot_positions(event):
    return [candidate(word)[1:] for word in event.pup_emitted_words]


def slot_of(event, eta, phi):
    """The PUPPI slot of the only candidate at (eta, phi)."""
    slots = [slot for slot, position in enumerate(slot_positions(event)) if position == (eta, phi)]
    assert len(slots) == 1, f"crossing {event.bx}: {len(slots)} PUPPI candidates at ({eta}, {phi})"
    return slots[0]


def jet_of(event, slot):
    """Index of the jet that holds the slot, or None."""
    return next((index for index, jet in enumerate(event.jet.jets) if slot in jet.constituents), None)


# DIRECTED EVENTS
# Positions are global and the region is centred at the origin unless a case says otherwise, so a track's
# candidate word carries its eta and phi.

def track(eta, phi, out_pt, charge=1):
    return Track(pt=link_pt(out_pt), eta=eta, phi=phi, z0=VERTEX_Z0, d0=0, quality=5, charge=charge)


def neutral(eta, phi, out_pt):
    return Cluster(pt=link_pt(out_pt), eta=eta, phi=phi, quality=3)


def full_jet(rng, center, seed_pt=500):
    """32 PV tracks and 14 neutrals within 20 of the seed, 46 PUPPI candidates in one jet."""
    places = [(center[0] + int(de), center[1] + int(dp)) for de, dp in rng.integers(-20, 21, size=(45, 2))]
    tracks = [track(*center, seed_pt)] + [track(*place, int(rng.integers(5, 200)), int(rng.integers(0, 2)))
                                          for place in places[:31]]
    return {"tracks": tracks, "hadronic": [neutral(*place, int(rng.integers(5, 200))) for place in places[31:45]]}


def grid(count, spacing, eta_half=150, phi_half=70):
    places = [(eta, phi) for phi in range(-phi_half, phi_half + 1, spacing)
              for eta in range(-eta_half, eta_half + 1, spacing)]
    assert len(places) >= count, f"a grid of spacing {spacing} holds {len(places)} places"
    return places[:count]


def seeded(places, rng, joiners=1, neutrals=0, seed_pt=400):
    """One seed per place, highest first, joiners tracks and neutrals around the seeds within a radius of 6."""
    tracks = [track(*place, seed_pt - 5 * index) for index, place in enumerate(places)]
    around = [places[index % len(places)] for index in range(len(places) * joiners + neutrals)]
    offsets = rng.integers(-4, 5, size=(len(around), 2))
    near = [(eta + int(de), phi + int(dp)) for (eta, phi), (de, dp) in zip(around, offsets)]
    tracks += [track(*place, int(rng.integers(1, 19))) for place in near[:len(places) * joiners]]
    hadronic = [neutral(*place, int(rng.integers(1, 19))) for place in near[len(places) * joiners:]]
    return {"tracks": tracks, "hadronic": hadronic}


# SEED THEN JOIN

def seed_then_join_contents():
    """Two candidates on consecutive slots in one cone with the PE empty, the first seeding and the second
    joining, then one jet of 46 constituents."""
    rng = np.random.default_rng(101)
    return [{"tracks": [track(10, 10, 200), track(20, 15, 100)]}, full_jet(rng, (30, -20))]


def check_seed_then_join(records):
    (pair, _), (full, _) = records
    assert [jet.constituents for jet in pair.jet.jets] == [[0, 1]], (
        f"crossing {pair.bx}: jets {[jet.constituents for jet in pair.jet.jets]}, expected slot 1 to join slot 0")
    assert pair.jet.jets[0].pt == 300 and not pair.jet.unclustered, f"crossing {pair.bx}: {pair.jet}"
    assert full.pup_emitted == PUP_SLOTS and len(full.jet.jets) == 1, (
        f"crossing {full.bx}: {full.pup_emitted} PUPPI candidates in {len(full.jet.jets)} jets")
    assert full.jet.jets[0].count == PUP_SLOTS and not full.jet.unclustered, (
        f"crossing {full.bx}: one jet of {full.jet.jets[0].count} constituents")


# OVERLAPPING CONES

OVERLAP_CONE = 625  # 25 squared


def overlap_contents():
    """Candidates in two overlapping cones, on the cone limit (dR2 equal to cone_dr2) and one past it."""
    return [{"tracks": [
        track(0, 0, 400),     # seed 0
        track(40, 0, 300),    # seed 1, 1600 from seed 0
        track(25, 0, 100),    # on the limit of seed 0 and inside seed 1
        track(20, 0, 90),     # inside both
        track(20, 15, 85),    # on both limits
        track(40, 25, 80),    # on the limit of seed 1 only
        track(-25, -1, 10),   # one past the limit of seed 0, below the seed threshold
        track(65, 1, 30),     # one past the limit of seed 1, so a seed
        track(-7, 24, 5),     # on the limit of seed 0, off both axes
    ]}]


def check_overlap(records):
    event, _ = records[0]
    cone = event.config["cone_dr2"]
    assert cone == OVERLAP_CONE, f"cone_dr2 {cone}"
    seeds = [(0, 0), (40, 0), (65, 1)]
    assert [(jet.eta, jet.phi) for jet in event.jet.jets] == seeds, f"crossing {event.bx}: jets {event.jet.jets}"
    home = {place: jet_of(event, slot_of(event, *place))
            for place in [(25, 0), (20, 0), (20, 15), (40, 25), (-25, -1), (-7, 24)]}
    assert home == {(25, 0): 0, (20, 0): 0, (20, 15): 0, (40, 25): 1, (-25, -1): None, (-7, 24): 0}, (
        f"crossing {event.bx}: jets of the candidates {home}")

    # The stimulus sits where it was placed
    assert dr2((25, 0), seeds[0]) == cone and dr2((25, 0), seeds[1]) < cone
    assert dr2((20, 15), seeds[0]) == cone == dr2((20, 15), seeds[1])
    assert dr2((40, 25), seeds[1]) == cone < dr2((40, 25), seeds[0])
    assert dr2((-25, -1), seeds[0]) == cone + 1 and dr2((65, 1), seeds[1]) == cone + 1
    assert dr2((-7, 24), seeds[0]) == cone
    assert event.jet.unclustered == [slot_of(event, -25, -1)] and not event.jet.lost_seeds


# PHI WRAP AND REGION EDGES

def phi_wrap_contents():
    """Jets whose constituents lie across phi = pi, in a region centred on it."""
    return [
        {"tracks": [track(0, 715, 300), track(0, -715, 100), track(4, -700, 50), track(-3, 700, 40),
                    track(150, -705, 200), track(150, 710, 60), track(140, -719, 30)]},
        {"tracks": [track(-60, -720, 250), track(-60, 719, 70), track(-70, 690, 20)]},
    ]


def check_phi_wrap(records):
    (event, _), (second, _) = records
    assert [(jet.eta, jet.phi, jet.count) for jet in event.jet.jets] == [(0, 715, 4), (150, -705, 3)], (
        f"crossing {event.bx}: jets {event.jet.jets}")
    for place, home, raw in (((0, -715), 0, -1430), ((150, 710), 1, 1415), ((140, -719), 1, -14)):
        slot = slot_of(event, *place)
        assert jet_of(event, slot) == home, f"crossing {event.bx}: candidate at {place} not in jet {home}"
        seed = (event.jet.jets[home].eta, event.jet.jets[home].phi)
        assert place[1] - seed[1] == raw, f"phi difference {place[1] - seed[1]}"
    assert [(jet.eta, jet.phi, jet.count) for jet in second.jet.jets] == [(-60, -720, 3)], (
        f"crossing {second.bx}: jets {second.jet.jets}")


EDGE_CONE = 65025  # 255 squared


def edge_contents():
    """Seeds at both eta edges and both phi edges of a wide core, with candidates 255 and 256 away, where the
    clamp of the differences decides."""
    return [
        # eta edges of the core
        {"tracks": [track(-511, 0, 400), track(510, 0, 300), track(-256, 0, 10), track(254, 0, 9),
                    track(-255, 1, 8), track(255, 0, 7), track(-511, 255, 6), track(510, -256, 5)]},
        # phi edges of the core
        {"tracks": [track(0, -511, 400), track(0, 510, 300), track(0, -256, 10), track(0, 255, 9),
                    track(1, -256, 8), track(-300, 300, 7), track(0, -400, 6)]},
    ]


def check_edges(records):
    (eta_event, _), (phi_event, _) = records
    cone = eta_event.config["cone_dr2"]
    assert cone == EDGE_CONE, f"cone_dr2 {cone}"
    assert [(jet.eta, jet.phi) for jet in eta_event.jet.jets] == [(-511, 0), (510, 0)], f"{eta_event.jet.jets}"
    assert [(jet.eta, jet.phi) for jet in phi_event.jet.jets] == [(0, -511), (0, 510)], f"{phi_event.jet.jets}"

    expected = [
        (eta_event, (-256, 0), 0, cone),          # 255 from seed 0 in eta
        (eta_event, (254, 0), None, 65536),       # 256 from seed 1
        (eta_event, (-255, 1), None, 65537),
        (eta_event, (255, 0), 1, cone),
        (eta_event, (-511, 255), 0, cone),        # 255 in phi
        (eta_event, (510, -256), None, 65536),
        (phi_event, (0, -256), 0, cone),
        (phi_event, (0, 255), 1, cone),
        (phi_event, (1, -256), None, cone + 1),
        (phi_event, (-300, 300), None, 65536 + 44100),
        (phi_event, (0, -400), 0, 111 * 111),     # 910 from seed 1, 530 after the wrap
    ]
    for event, place, home, distance in expected:
        seeds = [(jet.eta, jet.phi) for jet in event.jet.jets]
        nearest = min(dr2(place, seed) for seed in seeds)
        assert nearest == distance, f"crossing {event.bx}: candidate at {place} lies {nearest} from the seeds"
        assert jet_of(event, slot_of(event, *place)) == home, (
            f"crossing {event.bx}: candidate at {place} in jet {jet_of(event, slot_of(event, *place))}, not {home}")
    assert abs(wrap(-400 - 510)) == 530 and -400 - 510 < -720


# SEVENTEEN SEEDS AND NO SEEDS

LOST_CONE = 100


def lost_seed_contents():
    """Seventeen well separated seeds, then a candidate that joins jet 0 and one more lost seed, and an event whose
    candidates all lie under the seed threshold."""
    places = grid(19, 30)
    seeds = [track(*place, 400 - 10 * index) for index, place in enumerate(places[:17])]
    late = [track(places[0][0] + 3, places[0][1] + 4, 15), track(*places[17], 25), track(*places[18], 12)]
    below = [track(eta, phi, 5 + index) for index, (eta, phi) in enumerate(grid(12, 28))]
    return [{"tracks": seeds + late}, {"tracks": below}]


def check_lost_seed(records):
    (event, words), (quiet, quiet_words) = records
    places = grid(19, 30)
    assert len(event.jet.jets) == JET_SLOTS, f"crossing {event.bx}: {len(event.jet.jets)} jets"
    lost = [slot_of(event, *places[16]), slot_of(event, *places[17])]
    assert event.jet.lost_seeds == lost, f"crossing {event.bx}: lost seeds {event.jet.lost_seeds}, expected {lost}"
    assert sorted(event.jet.unclustered) == sorted(lost + [slot_of(event, *places[18])]), (
        f"crossing {event.bx}: unclustered {event.jet.unclustered}")
    late = slot_of(event, places[0][0] + 3, places[0][1] + 4)
    assert late > lost[0] and jet_of(event, late) == 0, "the candidate after the lost seed did not join jet 0"
    assert min(dr2(a, b) for a in places for b in places if a != b) > LOST_CONE
    frame = jet_frame(words)
    assert (frame["lost_seed"], frame["lost_seeds"], frame["unclustered"]) == (1, 2, 3), f"jet frame {frame}"

    assert not quiet.jet.jets and len(quiet.jet.unclustered) == quiet.pup_emitted == 12, f"{quiet.jet}"
    assert all(candidate(word)[0] < quiet.config["seed_threshold"] for word in quiet.pup_emitted_words)
    frame = jet_frame(quiet_words)
    assert (frame["jets"], frame["lost_seed"], frame["unclustered"], frame["mht_phi"]) == (0, 0, 12, EMPTY_MHT_PHI)


# BACK TO BACK

SIXTEEN_CONE = 400


def back_to_back_contents():
    """Empty PUPPI frames back to back with full ones, then 16-jet events back to back and an 8-jet event."""
    rng = np.random.default_rng(303)
    full = {"tracks": [track(int(rng.integers(-160, 160)), int(rng.integers(-70, 70)), int(rng.integers(5, 400)))
                       for _ in range(32)],
            "hadronic": [neutral(int(rng.integers(-160, 160)), int(rng.integers(-70, 70)), int(rng.integers(5, 400)))
                         for _ in range(24)],
            "em": [neutral(int(rng.integers(-160, 160)), int(rng.integers(-70, 70)), int(rng.integers(5, 400)))
                   for _ in range(16)]}
    places = grid(16, 45)
    sixteen = [seeded(places, rng, joiners=1, neutrals=14) for _ in range(4)]
    eight = seeded(places[::2], rng, joiners=2, neutrals=6)
    return [{}, full, {}, full, {}, *sixteen, eight, {}, seeded(places, rng, joiners=1, neutrals=14)]


def check_back_to_back(records):
    counts = [(event.pup_emitted, len(event.jet.jets)) for event, _ in records]
    assert counts[0] == counts[2] == counts[4] == (0, 0), f"empty events give {counts}"
    assert counts[1][0] == counts[3][0] == PUP_SLOTS and records[1][0].pup_truncated > 0, f"full events {counts}"
    assert all(count == (PUP_SLOTS, JET_SLOTS) for count in counts[5:9] + counts[11:]), f"16-jet events {counts}"
    assert counts[9] == (30, 8) and counts[10] == (0, 0), f"{counts}"
    for event, _ in records[5:]:
        assert not event.jet.unclustered and all(record["weight"] == 256 for record in event.neutrals), (
            f"crossing {event.bx}: a candidate is unclustered or a neutral weighs less than 256")


# SATURATION AND SUMS

SUMS_CONE = 100
SUMS_HT = (400, 450)


def saturation_contents():
    at_limit = [track(-300, 0, 16383) for _ in range(4)] + [track(-300, 0, 3)]
    past_limit = [track(300, 0, 16383) for _ in range(4)] + [track(300, 0, 4)]
    return {"tracks": at_limit + past_limit}


def widest_contents():
    """46 candidates at the largest output pt in eleven jets of four and one of two, all at phi 0."""
    groups = [[(-440 + 80 * k, 0)] * 4 for k in range(11)] + [[(440, 0)] * 2]

    # A neutral needs a PV track in its cone, so every place keeps two tracks at least
    neutrals = [group[3] for group in groups[:11]] + [group[2] for group in groups[:3]]
    tracks = [place for group in groups for place in group[:2]] + [group[2] for group in groups[3:11]]
    return {"tracks": [track(*place, 16383) for place in tracks],
            "hadronic": [neutral(*place, 16383) for place in neutrals]}


AXIS_EVENTS = {
    "minus_x": ([(0, 0)], -720),
    "plus_x": ([(0, 500), (0, -500)], 0),
    "minus_y": ([(0, 360)], -360),
    "plus_y": ([(0, -360)], 360),
    "third_quadrant": ([(0, 100)], -620),
}


def sums_contents():
    """Jet pt saturation at and past 65535, HT and MHT at their widest, MHT along each axis and at phi = pi, and
    jets on the HT cuts."""
    events = [saturation_contents(), widest_contents()]
    events += [{"tracks": [track(*place, 1000) for place in places]} for places, _ in AXIS_EVENTS.values()]
    threshold, eta = SUMS_HT
    events.append({"tracks": [track(eta, 0, threshold), track(-eta, 100, threshold), track(eta + 1, 200, threshold),
                              track(-eta - 1, 300, threshold), track(0, -100, threshold - 1),
                              track(100, -300, threshold + 1)]})
    return events


def check_sums(records):
    saturation, widest = records[0][0], records[1][0]
    jets = [(jet.pt, jet.saturated, jet.count) for jet in saturation.jet.jets]
    assert jets == [(JET_PT_MAX, False, 5), (JET_PT_MAX, True, 5)] or jets == [(JET_PT_MAX, True, 5),
                                                                                (JET_PT_MAX, False, 5)], (
        f"crossing {saturation.bx}: jets {jets}")
    totals = sorted(sum(candidate(saturation.pup_emitted_words[slot])[0] for slot in jet.constituents)
                    for jet in saturation.jet.jets)
    assert totals == [JET_PT_MAX, JET_PT_MAX + 1], f"constituent sums {totals}"

    expected_ht = 11 * 4 * 16383 + 2 * 16383
    assert widest.pup_emitted == PUP_SLOTS and len(widest.jet.jets) == 12, f"crossing {widest.bx}: {widest.jet}"
    assert widest.jet.ht == expected_ht and widest.jet.ht_jets == 12, f"HT {widest.jet.ht}"
    assert widest.jet.mhy == 0 and widest.jet.mhx == -(expected_ht * 16384) // 64, f"{widest.jet}"
    assert widest.jet.mht_phi == -720 and abs(widest.jet.mht - expected_ht) <= expected_ht // 100, f"{widest.jet}"

    for (name, (_, phi)), (event, words) in zip(AXIS_EVENTS.items(), records[2:]):
        outcome = event.jet
        axis = {"minus_x": outcome.mhx < 0 == outcome.mhy, "plus_x": outcome.mhx > 0 == outcome.mhy,
                "minus_y": outcome.mhy < 0 == outcome.mhx, "plus_y": outcome.mhy > 0 == outcome.mhx,
                "third_quadrant": outcome.mhx < 0 and outcome.mhy < 0}[name]
        slack = 1 if name == "third_quadrant" else 0
        assert axis and abs(outcome.mht_phi - phi) <= slack, (
            f"{name}: MHX {outcome.mhx}, MHY {outcome.mhy}, MHT phi {outcome.mht_phi}, expected {phi}")
        assert jet_frame(words)["mht_phi"] == outcome.mht_phi

    cuts = records[-1][0]
    assert cuts.config["ht_threshold"] == SUMS_HT[0] and cuts.config["ht_eta"] == SUMS_HT[1]
    flags = {(jet.eta, jet.pt): jet.ht for jet in cuts.jet.jets}
    threshold, eta = SUMS_HT
    assert flags == {(eta, threshold): True, (-eta, threshold): True, (eta + 1, threshold): False,
                     (-eta - 1, threshold): False, (0, threshold - 1): False, (100, threshold + 1): True}, (
        f"crossing {cuts.bx}: HT flags {flags}")


DIRECTED = {
    "seed_then_join": (seed_then_join_contents, {}, check_seed_then_join),
    "overlapping_cones": (overlap_contents, {"JET_CONE": jet_cone(OVERLAP_CONE)}, check_overlap),
    "jet_across_phi_pi": (phi_wrap_contents, {"REGION_CENTER": region_center(0, -720)}, check_phi_wrap),
    "seeds_at_region_edges": (edge_contents, {**WIDE_REGION, "JET_CONE": jet_cone(EDGE_CONE)}, check_edges),
    "seventeen_seeds": (lost_seed_contents, {"JET_CONE": jet_cone(LOST_CONE)}, check_lost_seed),
    "back_to_back_occupancy": (back_to_back_contents, {"JET_CONE": jet_cone(SIXTEEN_CONE)}, check_back_to_back),
    "saturation_and_sums": (sums_contents, {**WIDE_REGION, "JET_CONE": jet_cone(SUMS_CONE), "JET_HT": jet_ht(*SUMS_HT)},
                            check_sums),
}


def settings_of(name):
    return {**PLAIN_STREAM, **DIRECTED[name][1]}


def model_only(name):
    """A directed case on the model alone, with the model's jet frames in place of the lane."""
    lr.model_only(DIRECTED[name], settings_of(name), checks.JET,
                  lambda words, event: frame_problems(words, event.config))


# TOP-LEVEL RUNS

def lane_problems(env):
    """The HT bit of every observed jet frame against the settings of its event."""
    problems = []
    for segment, result in zip(env.segments, env.results):
        for phase0, (event, words) in checks.paired_frames(segment, result, checks.JET).items():
            problems += [f"jet frame of phase 0 {phase0}: {problem}" for problem in ht_problems(words, event.config)]
    return problems


async def conclude(env, lane_always_ready=True, min_frames=1):
    """The environment's checks of every lane, then the HT bits. Every problem is logged before a failure."""
    return await lr.conclude(env, lane_problems, "jet lane", lane_always_ready, min_frames)


async def run_directed(dut, name):
    await lr.run_directed(dut, name, DIRECTED[name], settings_of(name), checks.JET, conclude)


for _name in DIRECTED:
    globals()[_name] = table_test(__name__, _name, run_directed, DIRECTED[_name][0].__doc__)


# BACKPRESSURE

# The first stall starts on a jet header, so the next decision sees exactly 20 words and the one after 21
JET_STALLS = [(3 * st.PERIOD, 74), (14 * st.PERIOD + 20, 300)]


def jet_decisions(result, transfers):
    return lr.buffer_decisions(result, transfers, checks.JET)


def jet_flag_problems(env):
    return lr.flag_problems(env, checks.JET, checks.jet_header_fields)


async def stall_run(dut, name, main=(), pup=(), jet=(), jet_pauses=()):
    stalls = {checks.OUT: main, checks.PUP: pup, checks.JET: jet}
    return await lr.stall_run(dut, name, conclude, stalls, {checks.JET: jet_pauses})


@cocotb.test()
async def jets_from_dropped_pup_frames(dut):
    """Long stalls on the PUPPI lane drop PUPPI frames, and the jet frames of those events still carry their jets,
    unflagged and at phase 0 plus 364."""
    env, values = await stall_run(dut, "jets_from_dropped_pup_frames", pup=LONG_STALLS)
    result = env.results[-1]
    lost = [event for event in result.events if event.pup_dropped]
    frames = checks.paired_frames(env.segment, result, checks.JET)
    with_jets = [event for event in lost if event.phase0 in frames and event.jet.jets]
    assert len(with_jets) >= 2, f"{len(with_jets)} events with jets among {len(lost)} dropped PUPPI frames"

    problems = latency_problems(env, checks.JET, JET_LATENCY, "jet lane")
    problems += latency_problems(env, checks.OUT, LATENCY, "main lane")
    for event in lost:
        words = frames[event.phase0][1] if event.phase0 in frames else None
        if words != event.jet_words or words is None:
            problems.append(f"jet frame of phase 0 {event.phase0} missing or not the model's")
        elif checks.jet_header_fields(words[0])["emitted"] != event.pup_emitted:
            problems.append(f"jet header of phase 0 {event.phase0} does not carry the PUPPI emitted count")
    flagged = [cycle for cycle, words in env.frames(checks.JET) if checks.jet_header_fields(words[0])["dropped"]]
    if flagged:
        problems.append(f"jet headers flagged as dropped at cycles {flagged}")
    counts = (values["PUP_FRAMES_DROPPED"], values["JET_FRAMES_DROPPED"], values["JET_FRAMES"])
    if counts != (len(lost), 0, len(decided(result, checks.JET))):
        problems.append(f"PUP_FRAMES_DROPPED, JET_FRAMES_DROPPED, JET_FRAMES read {counts}")
    assert not problems, f"{len(problems)} check(s) failed, first: {problems[0]}"
    dut._log.info("%d PUPPI frames dropped, %d of their jet frames carry jets", len(lost), len(with_jets))


@cocotb.test()
async def jet_lane_stalls_drop_frames(dut):
    """Stalls on the jet lane alone: a decision with exactly 20 words waiting writes its frame, one with 21 drops
    it, drops are flagged in the next jet header and counted, and the other lanes keep phase 0 plus 256."""
    env, values = await stall_run(dut, "jet_lane_stalls_drop_frames", jet=JET_STALLS)
    result = env.results[-1]
    decisions = jet_decisions(result, [cycle for cycle, _, _ in env.segment.jet])
    model = [not event.jet_dropped for event in decided(result, checks.JET)]
    assert [written for written, _ in decisions] == model, "the model's jet drops differ from the buffer rule"
    jet_drops = drops(result, checks.JET)
    assert len(jet_drops) >= 2, f"the jet lane drops {len(jet_drops)} frames"
    waiting = {(written, count) for written, count in decisions}
    assert (True, JET_BUFFER_LIMIT) in waiting and (False, JET_BUFFER_LIMIT + 1) in waiting, (
        f"no decision at 20 words written and 21 dropped: {sorted(waiting)}")

    problems = jet_flag_problems(env)
    problems += latency_problems(env, checks.OUT, LATENCY, "main lane")
    problems += latency_problems(env, checks.PUP, LATENCY, "PUPPI lane")
    counts = (values["FRAMES_DROPPED"], values["PUP_FRAMES_DROPPED"], values["JET_FRAMES_DROPPED"])
    if counts != (0, 0, len(jet_drops)):
        problems.append(f"FRAMES_DROPPED, PUP_FRAMES_DROPPED, JET_FRAMES_DROPPED read {counts}")
    assert not problems, f"{len(problems)} check(s) failed, first: {problems[0]}"


@cocotb.test()
async def main_lane_stalls_jet_unaffected(dut):
    """Long stalls on the main lane alone drop main frames, and no jet header shows the main lane's dropped flag."""
    env, values = await stall_run(dut, "main_lane_stalls_jet_unaffected", main=LONG_STALLS)
    result = env.results[-1]
    main_drops = drops(result, checks.OUT)
    assert len(main_drops) >= 2, f"the main lane drops {len(main_drops)} frames"
    flagged = [words for _, words in env.frames(checks.OUT) if checks.header_fields(words[0])["dropped"]]
    assert flagged, "no main header carries the dropped flag"

    problems = latency_problems(env, checks.JET, JET_LATENCY, "jet lane")
    problems += latency_problems(env, checks.PUP, LATENCY, "PUPPI lane")
    jet_flags = [cycle for cycle, words in env.frames(checks.JET) if checks.jet_header_fields(words[0])["dropped"]]
    if jet_flags:
        problems.append(f"jet headers flagged as dropped at cycles {jet_flags}")
    counts = (values["FRAMES_DROPPED"], values["JET_FRAMES_DROPPED"])
    if counts != (len(main_drops), 0):
        problems.append(f"FRAMES_DROPPED, JET_FRAMES_DROPPED read {counts}")
    assert not problems, f"{len(problems)} check(s) failed, first: {problems[0]}"


@cocotb.test()
async def all_lanes_stall(dut):
    """Different long stalls on the three lanes and short pauses on the jet lane, each lane dropping, flagging and
    counting its own frames."""
    name = "all_lanes_stall"
    pauses = [int(cycle) for cycle in rng_for(name).choice(20 * st.PERIOD, size=40, replace=False)]
    env, values = await stall_run(dut, name, main=[(3 * st.PERIOD + 5, 150), (20 * st.PERIOD, 300)],
                                  pup=[(7 * st.PERIOD + 11, 200), (16 * st.PERIOD + 30, 120)],
                                  jet=[(5 * st.PERIOD, 90), (11 * st.PERIOD + 7, 260)], jet_pauses=pauses)
    result = env.results[-1]
    lanes = {lane.label: drops(result, lane) for lane in (checks.OUT, checks.PUP, checks.JET)}
    assert all(lanes.values()), f"drops per lane {lanes}"
    sets = [set(phase0s) for phase0s in lanes.values()]
    assert len({frozenset(item) for item in sets}) == 3, f"two lanes dropped the same events: {lanes}"
    decisions = jet_decisions(result, [cycle for cycle, _, _ in env.segment.jet])
    assert [written for written, _ in decisions] == [not event.jet_dropped for event in decided(result, checks.JET)]

    problems = jet_flag_problems(env)
    counts = (values["FRAMES_DROPPED"], values["PUP_FRAMES_DROPPED"], values["JET_FRAMES_DROPPED"])
    if counts != tuple(len(phase0s) for phase0s in lanes.values()):
        problems.append(f"FRAMES_DROPPED, PUP_FRAMES_DROPPED, JET_FRAMES_DROPPED read {counts}")
    assert not problems, f"{len(problems)} check(s) failed, first: {problems[0]}"


# JET SETTINGS UNDER TRAFFIC

COMMIT_EVENTS = 40
FIRST_JET_SETTINGS = {"JET_SEED": jet_seed(40), "JET_CONE": jet_cone(2500), "JET_HT": jet_ht(200, 120)}
SECOND_JET_SETTINGS = {"JET_SEED": jet_seed(12), "JET_CONE": jet_cone(12000), "JET_HT": jet_ht(60, 550)}
LATE_SEED = 30


def outcome_key(outcome):
    jets = [(jet.pt, jet.eta, jet.phi, jet.count, jet.ht) for jet in outcome.jets]
    return jets, outcome.unclustered, outcome.lost_seeds, outcome.ht, outcome.mhx, outcome.mhy


def field_matters(events, field, old_value):
    """Events whose jets change when the one field goes back to its old value."""
    changed = []
    for event in events:
        config = {**event.config, field: old_value}
        if outcome_key(run_jets(event.pup_emitted_words, event.pup_emitted, config)) != outcome_key(event.jet):
            changed.append(event.phase0)
    return changed


@cocotb.test()
async def jet_settings_commit_mid_run(dut):
    """The four jet settings rewritten by COMMIT under physics traffic, inside an event and in a phase-0 cycle, with
    shadow writes refused while COMMIT_BUSY, one accepted in the cycle COMMIT_BUSY clears and applied by a third
    COMMIT. Each setting changes the jets of some event, and the other lanes are untouched."""
    name = "jet_settings_commit_mid_run"
    env = await start(dut, name, COMMIT_EVENTS)
    source = generator.Generator("physics")
    phase0 = first_phase0(env)
    env.plan(generator.stream(source.physics_run(FIRST_BX, COMMIT_EVENTS, full=True), phase0), exact=True)

    # Token inside an event, then writes while busy
    await env.wait_cycle(phase0 + 8 * st.PERIOD + 23)
    await write_settings(env, FIRST_JET_SETTINGS)
    await env.write(REG["COMMIT"], 1)
    await env.write(REG["JET_CONE"], jet_cone(100))
    await env.write(REG["JET_SEED"], jet_seed(1))
    await wait_not_busy(env)

    # Token in a phase-0 cycle, and a shadow write in the first cycle with COMMIT_BUSY low
    await write_settings(env, SECOND_JET_SETTINGS)
    second = phase0 + 20 * st.PERIOD
    await env.access_at(second, True, REG["COMMIT"], 1)
    await env.access_at(second + LATENCY - 1, True, REG["JET_SEED"], jet_seed(LATE_SEED))
    third = phase0 + 28 * st.PERIOD + 17
    await env.access_at(third, True, REG["COMMIT"], 1)
    await env.wait_cycle(third + 4)
    await wait_not_busy(env)
    await conclude(env, min_frames=30)

    commits, refused, writes = lr.refused_and_commits(env)
    late = [refused for cycle, address, refused in writes if cycle == second + LATENCY - 1]
    assert len(commits) == 3 and commits[1:] == [second, third], f"COMMIT accepted at cycles {commits}"
    assert refused == [REG["JET_CONE"], REG["JET_SEED"]], f"refused writes {[hex(item) for item in refused]}"
    assert late == [False], "the JET_SEED write in the cycle COMMIT_BUSY clears was refused"

    events = env.results[-1].events
    first_values = {"seed_threshold": 40, "cone_dr2": 2500, "ht_threshold": 200, "ht_eta": 120}
    second_values = {"seed_threshold": 12, "cone_dr2": 12000, "ht_threshold": 60, "ht_eta": 550}
    problems, first_events, _ = token_problems(events, commits[0], first_values, until=second)
    more, second_events, _ = token_problems(events, second, second_values, until=third)
    problems += more
    more, _, _ = token_problems(events, third, {**second_values, "seed_threshold": LATE_SEED})
    problems += more
    token = next(event for event in events if event.phase0 >= second)
    if token.phase0 != second:
        problems.append(f"the COMMIT in the phase-0 cycle {second} did not give the token to that event")

    # Each setting changes some event's jets
    for field in JET_FIELDS:
        changed = field_matters(first_events, field, events[0].config[field])
        changed += field_matters(second_events, field, first_values[field])
        if not changed:
            problems.append(f"no event changes its jets with {field}")
        dut._log.info("%s changes the jets of %d events", field, len(changed))

    # Against the same traffic without the writes
    trace = env.trace(env.segment, env.segment.end_cycle)
    trace.apb = [access for access in trace.apb if not access[1]]
    plain = Model().run(trace)
    result = env.results[-1]
    if plain.frames != result.frames or plain.pup_frames != result.pup_frames:
        problems.append("the jet settings changed a main or PUPPI frame")
    changed = [event.phase0 for event, other in zip(events, plain.events) if event.jet_words != other.jet_words]
    if len(changed) < 10 or changed[0] < commits[0]:
        problems.append(f"jet frames changed at phase 0 {changed[:5]}, COMMIT at {commits[0]}")
    assert not problems, f"{len(problems)} check(s) failed, first: {problems[0]}"


# RESET

RESET_EVENTS = 14
RESET_AT_EVENT = 9
AFTER_RESET_CONE = 3000


@cocotb.test()
async def jet_reset_mid_traffic(dut):
    """Reset while a jet word waits on the stalled jet lane and events are in flight, then a JET_CONE write and a
    link header in the first cycle after reset, committed, and traffic again, bit-exact on every lane."""
    name = "jet_reset_mid_traffic"
    env, watch = lr.reset_env(dut, name, RESET_EVENTS, checks.JET)
    watch.start()
    await env.start()
    rng = rng_for(name)
    source = generator.Generator("physics")
    phase0 = first_phase0(env)
    env.plan(generator.stream(source.physics_run(FIRST_BX, RESET_EVENTS), phase0), exact=True)

    moment = phase0 + RESET_AT_EVENT * st.PERIOD + 21
    env.set_jet_pause(stalls_at([(moment - 30, 80)]))
    held, ready = await lr.reset_in_traffic(env, rng, checks.JET, moment, "JET_CONE", jet_cone(AFTER_RESET_CONE),
                                            "JET_FRAMES")

    env.plan(generator.stream(source.physics_run(FIRST_BX, RESET_EVENTS), first_phase0(env)), exact=True)
    await conclude(env, min_frames=10)

    problems = lr.reset_problems(env, watch, checks.JET, held, ready, "JET_CONE", AFTER_RESET_CONE)
    if any(event.config["cone_dr2"] != AFTER_RESET_CONE for event in env.results[-1].events):
        problems.append("the model does not run every event after the reset with the written cone")
    assert not problems, f"{len(problems)} check(s) failed, first: {problems[0]}"


@cocotb.test()
async def jet_random_initial_state(dut):
    """Every flop and memory starts from a random value, the jet settings and counters are read back and physics
    traffic follows, bit-exact on every lane."""
    addresses = (REG["JET_SEED"], REG["JET_CONE"], REG["JET_HT"], COUNTERS["JET_FRAMES"], COUNTERS["JET_LOST_SEEDS"])
    await lr.random_initial_state(dut, "jet_random_initial_state", addresses, conclude)


# FULL OCCUPANCY

OCCUPANCY_EVENTS = 1000

# Every PUPPI threshold at its lowest, so that the jet stage sees the largest streams
LOW_PUP_SETTINGS = {"PUP_SUPPRESS": 1 << 16, "PUP_THR_HADRON": 1, "PUP_THR_ELECTRON": 1, "PUP_THR_MUON": 1,
                    "PUP_THR_NEUTRAL": 1, "PUP_THR_PHOTON": 1}


def with_tau(event, decay):
    """A full event with the objects of a tau event in place of its softest ones, so every slot stays filled.

    The decay's tracks move with the full event's vertex, so its prongs stay
    on the PV and reach the PUPPI stream.
    """
    shift = event.vertex.z0 - decay.vertex.z0
    for kind in ("tracks", "hadronic", "em"):
        objects, extra = getattr(event, kind), getattr(decay, kind)
        if kind == "tracks":
            extra = [replace(track, z0=max(-2048, min(2047, track.z0 + shift))) for track in extra]
        softest = sorted(range(len(objects)), key=lambda index: objects[index].pt)
        for index, obj in zip(softest, extra[:len(objects)]):
            objects[index] = obj
    return event


def occupancy_events(count):
    """Full physics events, every other one carrying a hadronic tau decay."""
    source = generator.Generator("physics")
    decays = generator.Generator("taus")
    events = source.physics_run(FIRST_BX, count, full=True)
    events = [with_tau(event, decays.taus(event.bx, count=1)) if index % 2 else event
              for index, event in enumerate(events)]
    return events, generator.random_lags(source.rng, len(events))


@cocotb.test()
async def jet_full_occupancy_1000(dut):
    """1,000 full physics events back to back, every other one with a hadronic tau decay, with every lane ready:
    every slot of every link filled, every candidate class on the main lane, one frame per lane every 48 cycles, the
    main and PUPPI headers at phase 0 plus 256, the jet header at phase 0 plus 364 and the tau header at phase 0 plus
    381 for every event, the textbook loops of the jets and the taus on every event, every decay mode on the tau lane
    and the MHT accuracy over all of them. A swap once the lanes are quiet freezes every event, and the frozen bank
    read back at the end matches the model and the EVENTS counter."""
    name = "jet_full_occupancy_1000"
    env = await start(dut, name, OCCUPANCY_EVENTS + 1)
    await commit_settings(env, LOW_PUP_SETTINGS)

    # An error capture on framing, which a stream that keeps the input contract never raises
    await env.write(REG["CAPTURE_MASK"], sum(flag_bit(link, "framing") for link in range(len(LINKS))))
    await env.write(REG["CAPTURE_CTRL"], capture_ctrl(MODE_ERROR))
    events, lags = occupancy_events(OCCUPANCY_EVENTS + 1)
    env.plan(generator.stream(events, max(first_phase0(env), env.cycle + LEAD_IN), lags), exact=True)
    await env.drain()
    capture = capture_fields(await env.read(REG["CAPTURE_STATUS"]))
    await env.swap()
    values = await conclude(env, min_frames=OCCUPANCY_EVENTS)

    from gpf_model.textbook import check_jets_against_textbook

    result = env.results[-1]
    problems = []
    for event in result.events[:OCCUPANCY_EVENTS]:
        stored = tuple(len(event.objects[link]) for link in LINKS)
        if stored != CAPACITY:
            problems.append(f"phase 0 {event.phase0}: stores {stored}, every slot should be filled")
    emitted = Counter(checks.class_of(pid) for words in checks.observed_frames(env.segment)
                      for pid in checks.emitted_ids(words))
    missing = [kind for kind in checks.CLASS_IDS if not emitted[kind]]
    if missing:
        problems.append(f"classes never emitted on the main lane: {missing} (emitted {dict(emitted)})")
    if (capture["armed"], capture["busy"], capture["marked"], capture["mode"]) != (1, 1, 0, MODE_ERROR):
        problems.append(f"the error capture on framing should still wait, CAPTURE_STATUS {capture}")

    lanes = ((checks.OUT, LATENCY), (checks.PUP, LATENCY), (checks.JET, JET_LATENCY),
             (checks.TAU, checks.TAU_LATENCY))
    for lane, latency in lanes:
        problems += latency_problems(env, lane, latency, lane.label)
        starts = header_cycles(env, lane)
        gaps = {later - earlier for earlier, later in zip(starts, starts[1:])}
        if len(starts) < OCCUPANCY_EVENTS or gaps != {st.PERIOD}:
            problems.append(f"{len(starts)} {lane.label}s, headers {sorted(gaps)} cycles apart")
    if len(decided(result, checks.JET)) != len(result.events):
        problems.append(f"{len(result.events) - len(decided(result, checks.JET))} jet decisions fall after the run")
    undecided = sum(1 for event in result.events if not event.tau_decided)
    if undecided:
        problems.append(f"{undecided} tau decisions fall after the run")

    # The tau lane must carry taus, or the run shows nothing of it
    taus = [checks.tau_word_fields(word) for _, words in env.frames(checks.TAU)
            for word in words[1:1 + checks.tau_header_fields(words[0])["taus"]]]
    modes = Counter(tau["mode"] for tau in taus)
    isolated = sum(tau["isolated"] for tau in taus)
    if not taus or not isolated or isolated == len(taus):
        problems.append(f"{len(taus)} taus on the tau lane, {isolated} of them isolated")
    unseen = [mode for mode, value in checks.TAU_MODES.items() if not modes[value]]
    if unseen:
        problems.append(f"decay modes never on the tau lane: {unseen}")
    for event in result.events:
        problems += [f"phase 0 {event.phase0}: {problem}" for problem in check_jets_against_textbook(event)]

    # HISTOGRAMS
    # A full event fills every class store, so only the events started on misses after the traffic lie below the
    # capacity bin of a class
    readout = env.closing_readout
    problems += checks.every_event_frozen(readout, values["EVENTS"], OCCUPANCY_EVENTS)
    if readout is not None:
        for histogram, capacity in enumerate(CAPACITY):
            edge = capacity >> ((HIST_RESET_WIDTHS >> 2 * histogram) & 0x3)
            below = sum(readout.bins[histogram][:edge])
            if below != readout.events - OCCUPANCY_EVENTS:
                problems.append(f"histogram {histogram} holds {below} of {readout.events} events below bin {edge}, "
                                f"{readout.events - OCCUPANCY_EVENTS} started on misses")
    assert not problems, f"{len(problems)} check(s) failed, first: {problems[0]}"

    report = mht_accuracy([words for _, words in env.frames(checks.JET)])
    dut._log.info("%s", report.text())
    jets = sum(len(event.jet.jets) for event in result.events)
    candidates = sum(event.pup_emitted for event in result.events)
    dut._log.info("MEASURE test=%s events=%d pup_candidates=%d jets=%d mht_hits=%d mht_misses=%d taus=%d "
                  "isolated_taus=%d tau_modes=%s tau_lost_seeds=%d", name, len(result.events), candidates, jets,
                  report.hits, report.misses, len(taus), isolated,
                  "/".join(str(modes[mode]) for mode in checks.TAU_MODES.values()),
                  sum(checks.tau_trailer_fields(words[-1])["lost_seeds"] for _, words in env.frames(checks.TAU)))
    assert report.ht_misses == 0, f"{report.ht_misses} jet frames with HT other than the float64 sum"


# ACCURACY

ACCURACY_EVENTS = 600
ACCURACY_TARGET = 0.99
MINIMUM_MHT = 40  # 10 GeV
MHT_RELATIVE = 0.01
MHT_LSB = 2
PHI_LSB = 2


def float_sums(jets, config):
    """HT, MHT and MHT phi of the HT jets in float64, from their pt and phi alone."""
    chosen = [jet for jet in jets if jet["pt"] >= config["ht_threshold"] and abs(jet["eta"]) <= config["ht_eta"]]
    angles = [jet["phi"] * math.pi / 720 for jet in chosen]
    x = -math.fsum(jet["pt"] * math.cos(angle) for jet, angle in zip(chosen, angles))
    y = -math.fsum(jet["pt"] * math.sin(angle) for jet, angle in zip(chosen, angles))
    return math.fsum(float(jet["pt"]) for jet in chosen), math.hypot(x, y), math.atan2(y, x) * 720 / math.pi


def accuracy(records):
    """Counts, worst errors and miss lines over the jet frames, each paired with its model event for the settings."""
    report = {"counted": 0, "hits": 0, "ht_misses": 0, "worst_mht": 0.0, "worst_phi": 0.0, "lines": []}
    for event, words in records:
        frame = jet_frame(words)
        ht, mht, phi = float_sums(frame["slots"], event.config)
        if frame["ht"] != ht:
            report["ht_misses"] += 1
            report["lines"].append(f"crossing {frame['bx']} phase 0 {event.phase0}: HT {frame['ht']}, float64 {ht}")
        if mht <= MINIMUM_MHT:
            continue
        report["counted"] += 1
        error = (frame["mht_phi"] - phi + 720) % 1440 - 720
        report["worst_mht"] = max(report["worst_mht"], abs(frame["mht"] - mht))
        report["worst_phi"] = max(report["worst_phi"], abs(error))
        if abs(frame["mht"] - mht) <= max(MHT_RELATIVE * mht, MHT_LSB) and abs(error) <= PHI_LSB:
            report["hits"] += 1
        else:
            report["lines"].append(f"crossing {frame['bx']} phase 0 {event.phase0}: MHT {frame['mht']} phi "
                                   f"{frame['mht_phi']}, float64 {mht:.2f} phi {phi:.2f}")
    return report


def collimated_events(rng, count):
    """Events of one to four jets, each a few PV tracks and clusters within about 0.2 rad of its axis."""
    source = generator.Generator("jets")
    return [source.jets(bx, int(rng.integers(1, 5))) for bx in generator.bx_sequence(FIRST_BX, count)]


@cocotb.test()
async def jet_accuracy(dut):
    """HT exactly the float64 sum of the HT jets on every event, and MHT within max(1%, 2 LSB) and its phi within
    2 LSB of float64 for at least 99% of events with MHT above 10 GeV, every miss printed."""
    name = "jet_accuracy"
    env = await start(dut, name, ACCURACY_EVENTS + 1)
    events = collimated_events(rng_for(name), ACCURACY_EVENTS + 1)
    env.plan(generator.stream(events, first_phase0(env)), exact=True)
    await conclude(env, min_frames=ACCURACY_EVENTS)

    result = env.results[-1]
    records = [(event, words) for event, (_, words) in
               zip([event for event in result.events if event.jet_words is not None], env.frames(checks.JET))]
    report = accuracy(records)
    for line in report["lines"]:
        dut._log.info("miss: %s", line)
    counted, hits = report["counted"], report["hits"]
    share = hits / counted if counted else 0.0
    dut._log.info("MEASURE test=%s frames=%d mht_above_10_gev=%d within=%d misses=%d share=%.4f ht_misses=%d "
                  "worst_mht_lsb=%.2f worst_phi_lsb=%.2f", name, len(records), counted, hits, counted - hits, share,
                  report["ht_misses"], report["worst_mht"], report["worst_phi"])
    dut._log.info("model accuracy helper: %s", mht_accuracy([words for _, words in records]).text())
    assert len(records) >= ACCURACY_EVENTS and counted >= ACCURACY_EVENTS * 3 // 4, (
        f"{counted} of {len(records)} frames have MHT above 10 GeV")
    assert report["ht_misses"] == 0, f"{report['ht_misses']} frames with HT other than the float64 sum"
    assert share >= ACCURACY_TARGET, f"{hits} of {counted} frames within the MHT tolerance ({100 * share:.2f}%)"


CASES = [*DIRECTED, "jets_from_dropped_pup_frames", "jet_lane_stalls_drop_frames", "main_lane_stalls_jet_unaffected",
         "all_lanes_stall", "jet_settings_commit_mid_run", "jet_reset_mid_traffic", "jet_full_occupancy_1000",
         "jet_accuracy"]


@pytest.mark.parametrize("case", list(DIRECTED))
def test_jet_case_on_model(case):
    """The directed cases and their checks on the model alone."""
    model_only(case)


def test_jet_accuracy_on_model():
    """The accuracy figures of the collimated events on the model alone, over more events than the top-level run."""
    events = collimated_events(np.random.default_rng(7), 2001)
    result = Model().run(Trace(ready_cycle=0, beats=generator.stream(events, 100), end_cycle=100 + 48 * 2001 + 500))
    report = accuracy([(event, event.jet_words) for event in result.events])
    counted, hits = report["counted"], report["hits"]
    assert report["ht_misses"] == 0 and counted >= 1500 and hits >= ACCURACY_TARGET * counted, (
        f"{hits} of {counted} within the MHT tolerance, {report['ht_misses']} HT misses: {report['lines'][:5]}")


@pytest.mark.parametrize("case", CASES)
def test_top_jet(case):
    run_module(__name__, case)


def test_top_jet_xrand():
    run_module(__name__, "jet_random_initial_state", build="sim_xrand", random_init=True)
