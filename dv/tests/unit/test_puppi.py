import random
import sys
from collections import Counter
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from common.fields import CFG, DESC, LANE, SLOT, TRACK, pack_array, unpack_lanes
from common.runner import run_cocotb, start_clock, watchdog

MODEL_DIR = Path(__file__).resolve().parents[2] / "model"
if str(MODEL_DIR) not in sys.path:
    sys.path.insert(0, str(MODEL_DIR))

from gpf_model import puppi  # noqa: E402

# Schedule in event cycles
CADENCE = 48
TRACK_CYCLE = 66
PV_FINAL_CYCLE = 100
ARBITER_CYCLE = 144
CONE_CYCLE = 156
WEIGHT_CYCLE = 176
SHADOW_LEAD = 10  # shadow written this many cycles before the token event starts
SHADOW_HOLD = 260  # and held this long after, as COMMIT_BUSY keeps it

# Random initial values can give the clock and its copy inside the model different values, so
# Verilator sees an edge at time zero before reset is held. State therefore starts at all ones.
TIME_ZERO_PLUSARGS = ["+verilator+rand+reset+1"]

NUM_TRACKS = 32
NUM_SETS = 3
NUM_LANES = 2
NUM_SLICES = 4
LANES_PER_SLICE = 8
NUM_HAD = 24
WINDOW_SLOTS = 40
NEUTRAL_INDEX = 32
PT_MAX = 0xFFFF
PID_NEUTRAL, PID_PHOTON, PID_HADRON_NEG, PID_HADRON_POS = 0, 1, 2, 3
PART_WIDTH = 51
WEIGHT_ONE = 256

# Sums of two squares, so that a lane can sit exactly on each limit
RMIN_EDGE = 26  # (1, 5), with 25 = (3, 4) just outside
R0_EDGE = 4225  # (0, 65), with 4226 = (1, 65) just outside


# CONFIGURATION

def base_cfg(rng):
    cfg = {name: rng.getrandbits(width) for name, width, _ in CFG.fields}
    cfg["center_eta"] = 0
    set_bands(cfg, [344, 573, 688])
    set_puppi(cfg, 5, 4727, [1024] * 4, [512] * 4)
    return cfg


def set_bands(cfg, edges):
    cfg["band_edges"] = list(edges)
    cfg["band_edge"] = pack_array(edges, 11)


def set_puppi(cfg, rmin_sq, r0_sq, medians, rmss):
    cfg["rmin_sq"], cfg["r0_sq"] = rmin_sq, r0_sq
    cfg["medians"], cfg["rmss"] = list(medians), list(rmss)
    cfg["median"] = pack_array(medians, 16)
    cfg["rms"] = pack_array(rmss, 16)


def random_puppi_cfg(rng):
    cfg = base_cfg(rng)
    cfg["center_eta"] = rng.choice([-2048, -700, -350, 0, 0, 350, 700, 2047])
    set_bands(cfg, sorted(rng.randint(0, 1200) for _ in range(3)))
    rmin_sq = rng.choice([0, 1, 2, rng.randint(0, 60), rng.randint(0, 60), rng.randint(0, 4000)])
    r0_sq = rng.choice([0, rmin_sq, rng.randint(rmin_sq, 20000), rng.randint(rmin_sq, 20000), PT_MAX])
    medians = [rng.randint(400, 2600) if rng.random() < 0.7 else rng.choice([-32768, -2000, 0, 32767])
               for _ in range(4)]
    rmss = [rng.randint(100, 1500) if rng.random() < 0.6 else rng.choice([0, 1, rng.randint(1, 100), PT_MAX])
            for _ in range(4)]
    set_puppi(cfg, rmin_sq, r0_sq, medians, rmss)
    return cfg


def model_config(cfg):
    return {
        "center_eta": cfg["center_eta"],
        "band_edge": tuple(cfg["band_edges"]),
        "rmin_sq": cfg["rmin_sq"],
        "r0_sq": cfg["r0_sq"],
        "puppi_median": tuple(cfg["medians"]),
        "puppi_rms": tuple(cfg["rmss"]),
    }


def band_of(global_eta, edges):
    magnitude = abs(global_eta)
    for band, edge in enumerate(edges):
        if magnitude < edge:
            return band
    return len(edges)


# OBJECTS

def track(eta, phi, pt, rng):
    return {
        "charge": rng.getrandbits(1),
        "quality": rng.randint(0, 15),
        "d0": rng.randint(-128, 127),
        "z0": rng.randint(-2048, 2047),
        "core": int(rng.random() < 0.7),
        "phi": max(-512, min(511, phi)),
        "eta": max(-512, min(511, eta)),
        "pt": pt,
    }


def neutral(slot, eta, phi, pt, rng):
    return {
        "valid": 1,
        "pt": pt,
        "eta": max(-512, min(511, eta)),
        "phi": max(-512, min(511, phi)),
        "id": PID_NEUTRAL if slot < NUM_HAD else PID_PHOTON,
        "index": NEUTRAL_INDEX + slot,
        "z0": 0,
        "d0": 0,
        "quality": rng.randint(0, 15),
        "pv": 0,
        "weight": 0,
    }


def random_pt(rng, mean=60):
    roll = rng.random()
    if roll < 0.03:
        return 0
    if roll < 0.06:
        return PT_MAX
    return min(PT_MAX, int(rng.expovariate(1 / mean)) + 1)


class EventPlan:
    """One event: the track stream, the PV flags, the neutral lane and the settings it must see."""

    def __init__(self, rng, label, stored=NUM_TRACKS):
        self.label = label
        self.tracks = [track(rng.randint(-512, 511), rng.randint(-512, 511), random_pt(rng), rng)
                       for _ in range(NUM_TRACKS)]
        self.stored = stored
        self.pv = [rng.getrandbits(1) for _ in range(NUM_TRACKS)]
        self.junk_pv = False  # PV bits of empty slots left random
        self.neutrals = [None] * WINDOW_SLOTS
        self.shadow = None  # directed settings to derive for this event's token
        self.shadow_cfg = None

    def place_track(self, slot, eta, phi, pt, pv, rng):
        self.tracks[slot] = track(eta, phi, pt, rng)
        self.pv[slot] = pv

    def lanes(self):
        return [slot for slot in range(self.stored) if self.pv[slot]]


# DIRECTED EVENTS

def far_tracks(plan, rng, slots):
    """Move tracks to a corner where no neutral sits."""
    for slot in slots:
        plan.place_track(slot, rng.randint(440, 511), rng.randint(440, 511), random_pt(rng), rng.getrandbits(1), rng)


def event_no_pv_in_cone(rng):
    plan = EventPlan(rng, "no_pv_in_cone")
    far_tracks(plan, rng, range(NUM_TRACKS))

    # Close tracks that are not from the PV, and one PV track just beyond the reset r0
    for slot in range(8):
        plan.place_track(slot, -200 + slot, -200 + 2 * slot, random_pt(rng), 0, rng)
    plan.place_track(8, -200, -200 + 75, 500, 1, rng)
    for slot in range(6):
        plan.neutrals[slot] = neutral(slot, -200 + rng.randint(-3, 3), -200 + rng.randint(-3, 3), random_pt(rng), rng)
    plan.neutrals[30] = neutral(30, 0, 0, 800, rng)
    return plan


def event_cone_edges(rng, rmin_sq):
    """One neutral per limit, each with a single lane on or just past it."""
    plan = EventPlan(rng, f"cone_edges_rmin{rmin_sq}")
    far_tracks(plan, rng, range(NUM_TRACKS))
    if rmin_sq == 0:
        offsets = [(0, 0), (0, 1), (1, 0), (65, 0), (1, 65)]
    else:
        offsets = [(3, 4), (1, 5), (5, 1), (0, 65), (65, 1)]
    for group, (delta_eta, delta_phi) in enumerate(offsets):
        for side, sign in enumerate((1, -1)):
            centre_eta, centre_phi = -400 + 150 * group, 300 * sign
            plan.place_track(2 * group + side, centre_eta + sign * delta_eta, centre_phi + sign * delta_phi,
                             rng.randint(200, 4000), 1, rng)
            slot = group + NUM_HAD * side
            plan.neutrals[slot] = neutral(slot, centre_eta, centre_phi, rng.randint(1, 4000), rng)
    plan.shadow = ("cone", rmin_sq)
    return plan


def event_largest_sum(rng):
    """32 lanes of the largest pt at dR2 1 around one neutral, and two neutrals that see part of them."""
    plan = EventPlan(rng, "largest_sum")
    around = [(1, 0), (-1, 0), (0, 1), (0, -1)]
    for slot in range(NUM_TRACKS):
        delta_eta, delta_phi = around[slot % 4]
        plan.place_track(slot, 100 + delta_eta, 100 + delta_phi, PT_MAX, 1, rng)
    plan.neutrals[0] = neutral(0, 100, 100, PT_MAX, rng)
    plan.neutrals[24] = neutral(24, 101, 101, PT_MAX, rng)
    plan.neutrals[39] = neutral(39, 102, 100, 1, rng)
    plan.shadow = ("largest", None)
    return plan


def event_all_lanes(rng):
    plan = EventPlan(rng, "all_lanes")
    for slot in range(NUM_TRACKS):
        plan.place_track(slot, -50 + rng.randint(-40, 40), 60 + rng.randint(-40, 40), random_pt(rng, 200), 1, rng)
    plan.neutrals[5] = neutral(5, -50, 60, rng.randint(1, 3000), rng)
    plan.neutrals[33] = neutral(33, -48, 58, rng.randint(1, 3000), rng)
    return plan


def event_medians(rng):
    """Neutrals in four bands whose medians and RMS are tuned from the model alpha after placement."""
    plan = EventPlan(rng, "medians")
    far_tracks(plan, rng, range(NUM_TRACKS))
    etas = [60, 160, 220, -300]
    slot = 0
    for band, eta in enumerate(etas):
        for copy in range(2):
            phi = -350 + 120 * band + 400 * copy
            plan.place_track(slot, eta + 4, phi + 3, rng.randint(50, 3000), 1, rng)
            plan.place_track(slot + 1, eta - 6, phi + 2, rng.randint(50, 3000), 1, rng)
            plan.neutrals[slot] = neutral(slot, eta, phi, rng.randint(100, 4000), rng)
            slot += 2
    plan.shadow = ("medians", None)
    return plan


def random_event(rng, label="random"):
    roll = rng.random()
    stored = 0 if roll < 0.1 else NUM_TRACKS if roll < 0.4 else rng.randint(1, NUM_TRACKS)
    plan = EventPlan(rng, label, stored=stored)
    plan.junk_pv = rng.random() < 0.5

    # Tracks and neutrals gathered around a few jet axes
    axes = [(rng.randint(-450, 450), rng.randint(-450, 450)) for _ in range(rng.randint(1, 4))]
    for slot in range(NUM_TRACKS):
        if rng.random() < 0.7:
            axis_eta, axis_phi = rng.choice(axes)
            plan.place_track(slot, axis_eta + rng.randint(-60, 60), axis_phi + rng.randint(-60, 60),
                             random_pt(rng), rng.getrandbits(1), rng)
    for slot in range(WINDOW_SLOTS):
        if rng.random() < 0.6:
            axis_eta, axis_phi = rng.choice(axes)
            plan.neutrals[slot] = neutral(slot, axis_eta + rng.randint(-50, 50), axis_phi + rng.randint(-50, 50),
                                          random_pt(rng, 100), rng)
    return plan


# EXPECTED VALUES FROM THE MODEL

def lane_arrays(plan, slots):
    eta = np.array([plan.tracks[slot]["eta"] for slot in slots], dtype=np.int64)
    phi = np.array([plan.tracks[slot]["phi"] for slot in slots], dtype=np.int64)
    pt = np.array([plan.tracks[slot]["pt"] for slot in slots], dtype=np.int64)
    return (eta, phi), pt


def model_sums(plan, cfg, slots, neutrals):
    positions = (np.array([item["eta"] for item in neutrals], dtype=np.int64),
                 np.array([item["phi"] for item in neutrals], dtype=np.int64))
    lane_position, lane_pt = lane_arrays(plan, slots)
    sums, _ = puppi.cone_sums(positions, lane_position, lane_pt, cfg["rmin_sq"], cfg["r0_sq"])
    return sums


def expected_neutrals(plan, cfg):
    """Per neutral slot: the four slice sums, the sum, alpha, band, weight and weighted pt."""
    present = [(slot, item) for slot, item in enumerate(plan.neutrals) if item is not None]
    if not present:
        return {}
    items = [item for _, item in present]
    lanes = plan.lanes()
    slices = [model_sums(plan, cfg, [lane for lane in lanes if lane // LANES_PER_SLICE == index], items)
              for index in range(NUM_SLICES)]
    totals = model_sums(plan, cfg, lanes, items)
    config = model_config(cfg)
    result = {}
    for position, (slot, item) in enumerate(present):
        band = band_of(item["eta"] + config["center_eta"], config["band_edge"])
        alpha = puppi.alpha(totals[position])
        weight = puppi.weight(alpha, config["puppi_median"][band], config["puppi_rms"][band])
        result[slot] = {
            "parts": [slices[index][position] for index in range(NUM_SLICES)],
            "sum": totals[position],
            "alpha": alpha,
            "band": band,
            "weight": weight,
            "weighted_pt": puppi.weighted_pt(item["pt"], weight),
        }
    return result


def table_edge(alpha, index, rng):
    """Median and RMS that put a neutral of this alpha at exactly this probability index."""
    for rms in rng.sample(range(90, 400), 40):
        distance = 1
        while puppi.prob_index(distance, rms) < index:
            distance += 1
        if puppi.prob_index(distance, rms) == index:
            return alpha - distance, rms
    raise ValueError(f"no RMS reaches index {index}")


def tune_shadow(plan, cfg, rng):
    """Settings that the directed event was built for, some derived from its model alpha."""
    kind, value = plan.shadow
    cfg = dict(cfg)
    if kind == "cone":
        set_puppi(cfg, value if value == 0 else RMIN_EDGE, R0_EDGE, [-32768] * 4, [512] * 4)
        return cfg
    if kind == "largest":
        set_puppi(cfg, 1, 2, [1024] * 4, [512] * 4)
        return cfg

    # Medians: band 0 exactly at alpha and one above, band 1 with RMS 0, bands 2 and 3 at the table end
    set_bands(cfg, [100, 200, 250])
    cfg["center_eta"] = 0
    set_puppi(cfg, 5, 4727, [0] * 4, [512] * 4)
    info = expected_neutrals(plan, cfg)
    alphas = {}
    for slot, result in info.items():
        alphas.setdefault(result["band"], []).append(result["alpha"])
    medians, rmss = [0] * 4, [512] * 4
    medians[0], rmss[0] = alphas[0][0], 128
    medians[1], rmss[1] = alphas[1][0] - 1, 0
    for band, index in ((2, 512), (3, 511)):
        medians[band], rmss[band] = table_edge(alphas[band][0], index, rng)
    set_puppi(cfg, 5, 4727, medians, rmss)
    return cfg


# STIMULUS AND CHECKS

def random_lane_word(rng):
    return LANE.pack({name: rng.getrandbits(width) for name, width, _ in LANE.fields} | {"valid": 0})


def charged_lane(plan, slot):
    item = plan.tracks[slot]
    return {
        "valid": 1,
        "pt": item["pt"],
        "eta": item["eta"],
        "phi": item["phi"],
        "id": PID_HADRON_POS if item["charge"] else PID_HADRON_NEG,
        "index": slot,
        "z0": item["z0"],
        "d0": item["d0"],
        "quality": item["quality"],
        "pv": 0,
        "weight": 0,
    }


def schedule(plans, initial_cfg, rng, first_start):
    """Inputs per cycle, expected outputs per cycle and the coverage of the stimulus."""
    drive, outputs, parts = {}, {}, {}
    shadow_changes = []
    coverage = Counter()
    active = initial_cfg
    shadow = initial_cfg
    for number, plan in enumerate(plans):
        start = first_start + number * CADENCE
        name = f"{number} ({plan.label})"
        event_set = number % NUM_SETS
        token = plan.shadow_cfg is not None
        if token:
            shadow = plan.shadow_cfg
            shadow_changes.append((start - SHADOW_LEAD, shadow))
            active = shadow
        desc = {
            "bx": rng.getrandbits(12),
            "flags": rng.getrandbits(20),
            "vtx_missing": rng.getrandbits(1),
            "commit": int(token),
            "set": event_set,
            "built": rng.getrandbits(7),
            "suppressed": rng.getrandbits(7),
        }

        # Track stream and PV flags
        for slot in range(NUM_TRACKS):
            step = drive.setdefault(start + TRACK_CYCLE + slot, {})
            step["trk_slot"] = {"active": 1, "first": int(slot == 0), "last": int(slot == NUM_TRACKS - 1),
                                "slot": slot}
            step["trk_valid"] = int(slot < plan.stored)
            step["trk"] = TRACK.pack(plan.tracks[slot]) if slot < plan.stored else rng.getrandbits(TRACK.width)
            if slot == 0:
                step["trk_desc"] = DESC.pack(desc)
        flags = [plan.pv[slot] if slot < plan.stored else (rng.getrandbits(1) if plan.junk_pv else 0)
                 for slot in range(NUM_TRACKS)]
        for cycle in range(start + TRACK_CYCLE, start + PV_FINAL_CYCLE):
            drive.setdefault(cycle, {})["pv"] = (event_set, rng.getrandbits(NUM_TRACKS))
        drive.setdefault(start + PV_FINAL_CYCLE, {})["pv"] = (event_set, pack_array(flags, 1))

        # Arbiter lanes and the expected weighted stream
        info = expected_neutrals(plan, active)
        for slot in range(WINDOW_SLOTS):
            window = {"active": 1, "first": int(slot == 0), "last": int(slot == WINDOW_SLOTS - 1), "slot": slot}
            charged = charged_lane(plan, slot) if slot < plan.stored and plan.tracks[slot]["core"] else None
            item = plan.neutrals[slot]
            step = drive.setdefault(start + ARBITER_CYCLE + slot, {})
            step["slot"] = SLOT.pack(window)
            step["lanes"] = [charged, item]

            # The built count grows over the window and is final on the last slot only
            step["desc"] = DESC.pack(dict(desc, built=desc["built"] * slot // (WINDOW_SLOTS - 1)))

            weighted = [None, None]
            if charged is not None:
                weighted[0] = dict(charged, pv=plan.pv[slot], weight=WEIGHT_ONE if plan.pv[slot] else 0)
            if item is not None:
                result = info[slot]
                weighted[1] = dict(item, pt=result["weighted_pt"], weight=result["weight"])
                parts[start + CONE_CYCLE + slot] = (name, slot, result["parts"])
                cover(coverage, plan, active, item, result)
            outputs[start + WEIGHT_CYCLE + slot] = (name, window, weighted, desc)
        coverage[f"set{event_set}_stored{min(plan.stored, 1)}"] += 1
        coverage["junk_pv"] += int(plan.junk_pv)
    return drive, outputs, parts, shadow_changes, coverage


def cover(coverage, plan, cfg, item, result):
    coverage["neutrals"] += 1

    # Lanes on the limits and counts per cone
    lanes = plan.lanes()
    dr2 = [(plan.tracks[lane]["eta"] - item["eta"]) ** 2 + (plan.tracks[lane]["phi"] - item["phi"]) ** 2
           for lane in lanes]
    low = max(cfg["rmin_sq"], 1)
    coverage["lane_at_rmin"] += sum(1 for value in dr2 if value == low)
    coverage["lane_at_r0"] += sum(1 for value in dr2 if value == cfg["r0_sq"])
    coverage["lane_below_rmin"] += sum(1 for value in dr2 if value == low - 1)
    coverage["lane_past_r0"] += sum(1 for value in dr2 if value == cfg["r0_sq"] + 1)
    inside = sum(1 for value in dr2 if low <= value <= cfg["r0_sq"])
    coverage["all_lanes"] += int(inside == NUM_TRACKS)
    coverage["largest_sum"] += int(result["sum"] >= (1 << 52))
    if result["sum"] == 0:
        coverage["empty_cone"] += 1
        return
    median = cfg["medians"][result["band"]]
    rms = cfg["rmss"][result["band"]]
    distance = result["alpha"] - median
    if distance == 0:
        coverage["at_median"] += 1
    elif distance > 0 and rms == 0:
        coverage["rms_zero"] += 1
    elif distance > 0:
        index = puppi.prob_index(distance, rms)
        coverage["table_end" if index >= 512 else "table"] += 1
        coverage["index_511"] += int(index == 511)
        coverage["index_512"] += int(index == 512)
    coverage["partial_weight"] += int(0 < result["weight"] < WEIGHT_ONE)
    coverage[f"band{result['band']}"] += 1


def check_outputs(cycle, expected, dut, errors, count_errors):
    slot_out = SLOT.unpack(dut.slot_o.value.to_unsigned())
    lanes_out = unpack_lanes(dut.lane_o.value.to_unsigned(), LANE, NUM_LANES)
    if expected is None:
        if slot_out["active"] or lanes_out[0]["valid"] or lanes_out[1]["valid"]:
            errors.append(f"cycle {cycle}: output outside the window, slot {slot_out}")
        return 0
    event, window, weighted, desc = expected
    checked = 0
    if slot_out != window:
        errors.append(f"event {event} cycle {cycle}: slot {slot_out}, expected {window}")
    for lane in range(NUM_LANES):
        want = weighted[lane]
        got = lanes_out[lane]
        if want is None:
            if got["valid"]:
                errors.append(f"event {event} slot {window['slot']} lane {lane}: unexpected candidate {got}")
        elif got != want:
            fields = [f"{name} {got[name]} (expected {want[name]})" for name in want if got[name] != want[name]]
            errors.append(f"event {event} slot {window['slot']} lane {lane} index {want['index']}: "
                          + ", ".join(fields))
        else:
            checked += 1
    desc_out = DESC.unpack(dut.desc_o.value.to_unsigned())
    for name in ("bx", "flags", "vtx_missing", "commit", "set", "suppressed"):
        if desc_out[name] != desc[name]:
            errors.append(f"event {event} cycle {cycle}: desc {name} {desc_out[name]}, expected {desc[name]}")
    if count_errors is not None and window["last"] and desc_out["built"] != desc["built"]:
        count_errors.append(f"event {event} cycle {cycle}: desc built {desc_out['built']} on the last slot, "
                            f"expected {desc['built']}")
    return checked


def check_parts(cycle, expected, dut, errors):
    event, slot, parts = expected
    word = dut.part_o.value.to_unsigned()
    got = [(word >> (PART_WIDTH * index)) & ((1 << PART_WIDTH) - 1) for index in range(NUM_SLICES)]
    if got != parts:
        errors.append(f"event {event} neutral slot {slot} cycle {cycle}: slice sums {got}, expected {parts}")


async def run_plans(dut, plans, initial_cfg, rng, required, check_count=False):
    first_start = 10
    for plan in plans:
        if plan.shadow is not None and plan.shadow_cfg is None:
            plan.shadow_cfg = tune_shadow(plan, initial_cfg, rng)
    drive, outputs, parts, shadow_changes, coverage = schedule(plans, initial_cfg, rng, first_start)
    last_cycle = max(outputs) + 20

    # Shadow values between commits are junk, which no unit may load without the token
    shadow_at = {}
    for change, values in shadow_changes:
        shadow_at[change] = CFG.pack(values)
        shadow_at[change + SHADOW_HOLD] = CFG.pack(random_puppi_cfg(rng))
    conflicts = [(a, b) for (a, _), (b, _) in zip(shadow_changes, shadow_changes[1:]) if b - a < SHADOW_HOLD + 2]
    assert not conflicts, f"commits closer than the shadow hold: {conflicts}"

    assert len(dut.cfg_i) == CFG.width, "cfg_t layout differs from the package"
    assert len(dut.trk_i) == TRACK.width, "local_track_t layout differs from the package"
    assert len(dut.lane_o) == NUM_LANES * LANE.width, "lane_t layout differs from the package"
    assert len(dut.part_o) == NUM_SLICES * PART_WIDTH, "partial sum width differs from ConePartW"

    dut.rst_ni.value = 0
    dut.trk_slot_i.value = 0
    dut.trk_valid_i.value = 0
    dut.trk_i.value = 0
    dut.trk_desc_i.value = 0
    dut.pv_i.value = 0
    dut.slot_i.value = 0
    dut.lane_i.value = 0
    dut.desc_i.value = 0
    dut.commit_now_i.value = 0
    dut.cfg_i.value = CFG.pack(initial_cfg)
    await Timer(1, "ns")
    start_clock(dut.clk_i)
    cocotb.start_soon(watchdog(dut.clk_i, last_cycle + 200, "puppi events"))
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    dut.commit_now_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.commit_now_i.value = 0

    errors, count_errors = [], []
    checked = Counter()
    pv_sets = [0] * NUM_SETS
    for cycle in range(last_cycle):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        checked["lanes"] += check_outputs(cycle, outputs.get(cycle), dut, errors, count_errors if check_count else None)
        checked["counts"] += int(check_count and cycle in outputs and outputs[cycle][1]["last"])
        if cycle in parts:
            check_parts(cycle, parts[cycle], dut, errors)
            checked["parts"] += 1

        await FallingEdge(dut.clk_i)
        step = drive.get(cycle, {})
        if "trk_slot" in step:
            dut.trk_slot_i.value = SLOT.pack(step["trk_slot"])
            dut.trk_valid_i.value = step["trk_valid"]
            dut.trk_i.value = step["trk"]
        else:
            dut.trk_slot_i.value = 0
            dut.trk_valid_i.value = rng.getrandbits(1)
            dut.trk_i.value = rng.getrandbits(TRACK.width)
        if "trk_desc" in step:
            dut.trk_desc_i.value = step["trk_desc"]
        if "pv" in step:
            event_set, bits = step["pv"]
            pv_sets[event_set] = bits
            dut.pv_i.value = pack_array(pv_sets, NUM_TRACKS)
        if "slot" in step:
            dut.slot_i.value = step["slot"]
            dut.lane_i.value = sum((LANE.pack(lane) if lane is not None else random_lane_word(rng))
                                   << (LANE.width * index) for index, lane in enumerate(step["lanes"]))
        else:
            dut.slot_i.value = 0
            dut.lane_i.value = random_lane_word(rng) | random_lane_word(rng) << LANE.width
        if "desc" in step:
            dut.desc_i.value = step["desc"]
        if cycle in shadow_at:
            dut.cfg_i.value = shadow_at[cycle]
        if len(errors) > 40:
            break

    dut._log.info("checked %s, coverage %s", dict(checked), dict(coverage))
    assert not errors, f"{len(errors)} mismatches:\n" + "\n".join(errors[:40])
    if check_count:
        assert checked["counts"] == len(plans), f"checked {checked['counts']} of {len(plans)} final counts"
    assert not count_errors, f"{len(count_errors)} final counts wrong:\n" + "\n".join(count_errors[:10])
    expected_lanes = sum(1 for item in outputs.values() for lane in item[2] if lane is not None)
    assert checked["lanes"] == expected_lanes, f"checked {checked['lanes']} of {expected_lanes} lanes"
    assert checked["parts"] == len(parts), f"checked {checked['parts']} of {len(parts)} partial sums"
    missing = [name for name in required if coverage[name] == 0]
    assert not missing, f"stimulus never reached {missing}, coverage {dict(coverage)}"


@cocotb.test()
async def directed_cases(dut):
    """Empty cones, lanes on both limits, the largest sum, all 32 lanes, the median, RMS 0 and the table end."""
    rng = random.Random(31)
    initial = base_cfg(rng)
    plans = [
        event_no_pv_in_cone(rng),
        event_all_lanes(rng),
        random_event(rng),
        random_event(rng),
        random_event(rng),
        event_cone_edges(rng, RMIN_EDGE),
        random_event(rng),
        random_event(rng),
        random_event(rng),
        random_event(rng),
        random_event(rng),
        event_cone_edges(rng, 0),
        random_event(rng),
        random_event(rng),
        random_event(rng),
        random_event(rng),
        random_event(rng),
        event_largest_sum(rng),
        random_event(rng),
        random_event(rng),
        random_event(rng),
        random_event(rng),
        random_event(rng),
        event_medians(rng),
        event_no_pv_in_cone(rng),
        random_event(rng),
    ]
    required = ["empty_cone", "at_median", "rms_zero", "table_end", "index_511", "index_512", "lane_at_rmin",
                "lane_at_r0", "lane_below_rmin", "lane_past_r0", "all_lanes", "largest_sum", "partial_weight",
                "band0", "band1", "band2", "band3"]
    await run_plans(dut, plans, initial, rng, required)


@cocotb.test()
async def random_back_to_back(dut):
    """Random events back to back over the three lane sets, with random settings taken by tokens."""
    rng = random.Random(57)
    initial = random_puppi_cfg(rng)
    plans = []
    for number in range(300):
        plan = random_event(rng)
        if number % 7 == 3:
            plan.shadow_cfg = random_puppi_cfg(rng)
        plans.append(plan)
    required = ["empty_cone", "partial_weight", "table", "set0_stored1", "set1_stored1", "set2_stored1",
                "junk_pv"]
    await run_plans(dut, plans, initial, rng, required)


@cocotb.test()
async def built_count_on_last_slot(dut):
    """The built count that grows over the arbiter window leaves on the last output slot."""
    rng = random.Random(83)
    plans = [random_event(rng) for _ in range(24)]
    await run_plans(dut, plans, base_cfg(rng), rng, ["partial_weight"], check_count=True)


def run_puppi(testcase):
    run_cocotb(
        name="puppi/unit_puppi",
        toplevel="tb_puppi",
        test_module="test_puppi",
        testcase=testcase,
        sources=[Path(__file__).with_name("tb_puppi.sv")],
        build_args=["-j", "2"],
        plusargs=TIME_ZERO_PLUSARGS,
    )


def test_puppi():
    run_puppi(["directed_cases", "random_back_to_back"])


def test_puppi_built_count():
    run_puppi("built_count_on_last_slot")
