import random
from collections import Counter
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from common.fields import CFG, DESC, LANE, SLOT, TRACK, Layout, pack_array, pack_lanes, unpack_lanes
from common.runner import run_cocotb, start_clock, watchdog

NUM_TRACKS = 32
NUM_HAD = 24
NUM_EM = 16
NUM_MU = 4
NUM_SETS = 3
NUM_LANES = 2
WINDOW_SLOTS = 40
RES_BINS = 16
CADENCE = 48
TRACK_CYCLE = 66
VERTEX_FIRST, VERTEX_LAST = 65, 97
HAD_LINK_CYCLE = 94
LINK_FINAL_CYCLE = 126
PV_FINAL_CYCLE = 100
ARBITER_CYCLE = 144
WEIGHT_CYCLE = 176
LAST_READ_CYCLE = 183
PT_MAX = 0xFFFF
PID_NEUTRAL, PID_PHOTON = 0, 1
PID_HADRON_NEG, PID_HADRON_POS = 2, 3
PID_ELECTRON_NEG, PID_ELECTRON_POS = 4, 5
PID_MUON_NEG, PID_MUON_POS = 6, 7
HAD_INDEX_BASE = 32
EM_INDEX_BASE = 56

CLUSTER = Layout(
    [("quality", 4, False), ("core", 1, False), ("phi", 10, True), ("eta", 10, True), ("pt", 16, False)]
)
HAD_LINK = Layout([("linked", 1, False), ("cluster", 5, False)])
EM_LINK = Layout([("linked", 1, False), ("track", 5, False), ("ele_ok", 1, False)])
MU_LINK = Layout([("linked", 1, False), ("track", 5, False)])

# REFERENCE RULES


def band_of(global_eta, edges):
    magnitude = abs(global_eta)
    for band, edge in enumerate(edges):
        if magnitude < edge:
            return band
    return len(edges)


def from_vertex(track, vertex_z0, cfg):
    band = band_of(track["eta"] + cfg["center_eta"], cfg["band_edges"])
    return int(abs(track["z0"] - vertex_z0) < cfg["dz_cuts"][band]), band


def charged_candidate(track, slot, pid=None):
    if pid is None:
        pid = PID_HADRON_POS if track["charge"] else PID_HADRON_NEG
    return {
        "valid": 1,
        "pt": track["pt"],
        "eta": track["eta"],
        "phi": track["phi"],
        "id": pid,
        "index": slot,
        "z0": track["z0"],
        "d0": track["d0"],
        "quality": track["quality"],
        "pv": 0,
        "weight": 0,
    }


def neutral_candidate(cluster, remainder, pid, index):
    return {
        "valid": 1,
        "pt": remainder,
        "eta": cluster["eta"],
        "phi": cluster["phi"],
        "id": pid,
        "index": index,
        "quality": cluster["quality"],
    }


def resolution_threshold(pt, res_k, table):
    return res_k * table[min(RES_BINS - 1, pt >> 6)]


def particle_flow(event, cfg, coverage):
    """Charged and neutral lanes of one event, from the Linking and Candidates rules."""
    tracks = event["tracks"][: event["stored"]]
    had = event["had"][: event["had_count"]]
    em = event["em"][: event["em_count"]]
    muon_tracks = {track for track in event["mu_links"] if track is not None}
    track_of_em = {e: link[0] for e, link in enumerate(event["em_links"]) if link is not None}
    em_of_track = {track: e for e, track in track_of_em.items()}
    electrons = {e for e, track in track_of_em.items() if event["em_links"][e][1] and track not in muon_tracks}
    electron_tracks = {track_of_em[e] for e in electrons}
    coverage["electron"] += len(electrons)
    coverage["muon_track"] += len(muon_tracks)
    coverage["muon_veto"] += sum(1 for e, t in track_of_em.items() if event["em_links"][e][1] and t in muon_tracks)

    charged = {}
    for slot, track in enumerate(tracks):
        if not track["core"]:
            continue
        sign = track["charge"]
        if slot in muon_tracks:
            pid = PID_MUON_POS if sign else PID_MUON_NEG
        elif slot in electron_tracks:
            pid = PID_ELECTRON_POS if sign else PID_ELECTRON_NEG
        else:
            pid = None
        charged[slot] = charged_candidate(track, slot, pid)

    sums = [0] * NUM_HAD
    unsaturated = [0] * NUM_HAD
    pair_added = [0] * NUM_TRACKS
    pair_shared = set()
    em_left = [cluster["pt"] for cluster in em]
    for slot, track in enumerate(tracks):
        pt = track["pt"]
        if slot in muon_tracks or slot in electron_tracks:
            add = 0
        elif slot in em_of_track:
            e = em_of_track[slot]
            taken = min(pt, em[e]["pt"])
            add = pt - taken
            em_left[e] = em[e]["pt"] - taken
            coverage["em_subtract_partial" if pt < em[e]["pt"] else "em_subtract_whole"] += 1
        else:
            add = pt
        cluster = event["had_links"][slot]
        if cluster is not None:
            sums[cluster] = min(PT_MAX, sums[cluster] + add)
            unsaturated[cluster] += add
            if slot % 2 and add and event["had_links"][slot - 1] == cluster and pair_added[slot - 1]:
                pair_shared.add(cluster)
        pair_added[slot] = add

    neutral = {}
    for h, cluster in enumerate(had):
        if not cluster["core"]:
            continue
        remainder = cluster["pt"] - sums[h] if cluster["pt"] > sums[h] else 0
        threshold = resolution_threshold(cluster["pt"], cfg["res_k"], cfg["had_res_table"])
        coverage["cut_equal"] += int(remainder * 16 == threshold > 0)
        if unsaturated[h] > PT_MAX:
            coverage["sum_saturated"] += 1
            wrapped = unsaturated[h] & PT_MAX
            wrapped_remainder = cluster["pt"] - wrapped if cluster["pt"] > wrapped else 0
            coverage["saturation_decides"] += int(wrapped_remainder * 16 > threshold)
        if remainder * 16 > threshold:
            neutral[h] = neutral_candidate(cluster, remainder, PID_NEUTRAL, HAD_INDEX_BASE + h)
            coverage["neutral_hadron"] += 1
            coverage["pair_shares_cluster"] += int(h in pair_shared)
    for e, cluster in enumerate(em):
        if not cluster["core"] or e in electrons:
            continue
        remainder = em_left[e]
        threshold = resolution_threshold(cluster["pt"], cfg["res_k"], cfg["em_res_table"])
        coverage["cut_equal"] += int(remainder * 16 == threshold > 0)
        if remainder * 16 > threshold:
            neutral[NUM_HAD + e] = neutral_candidate(cluster, remainder, PID_PHOTON, EM_INDEX_BASE + e)
            coverage["photon"] += 1
            coverage["photon_of_muon_cluster"] += int(track_of_em.get(e) in muon_tracks)
    return charged, neutral


# STIMULUS


def with_resolution(cfg, rng, moderate):
    if moderate:
        cfg["res_k"] = rng.choice([0, 1, 16, 32, 48, rng.randint(0, 64)])
        had_table = [rng.randint(0, 600) for _ in range(RES_BINS)]
        em_table = [rng.randint(0, 400) for _ in range(RES_BINS)]
    else:
        had_table = [rng.getrandbits(16) for _ in range(RES_BINS)]
        em_table = [rng.getrandbits(16) for _ in range(RES_BINS)]
    # Each table gets one bin whose threshold a pt inside the bin meets exactly
    cfg["edge_pt"] = {}
    for name, table in (("had", had_table), ("em", em_table)):
        cfg["edge_pt"][name] = None
        if cfg["res_k"] == 0:
            continue
        bin_number = rng.randint(0, RES_BINS - 2)
        for pt in range(64 * bin_number, 64 * bin_number + 64):
            if 16 * pt % cfg["res_k"] == 0 and 16 * pt // cfg["res_k"] <= PT_MAX:
                table[bin_number] = 16 * pt // cfg["res_k"]
                cfg["edge_pt"][name] = pt
                break
    cfg["had_res_table"] = had_table
    cfg["em_res_table"] = em_table
    cfg["had_res"] = pack_array(had_table, 16)
    cfg["em_res"] = pack_array(em_table, 16)
    return cfg


def random_cfg(rng, moderate=False):
    cfg = {name: rng.getrandbits(width) for name, width, _ in CFG.fields}
    cfg["center_eta"] = rng.choice([-2048, -1200, -300, 0, 0, 300, 1200, 2047])
    edges = sorted(rng.randint(0, 2047) for _ in range(3))
    if rng.random() < 0.3:
        rng.shuffle(edges)
    cfg["band_edges"] = edges
    cfg["dz_cuts"] = [rng.choice([0, 1, rng.randint(2, 60), 1023]) for _ in range(4)]
    cfg["band_edge"] = pack_array(cfg["band_edges"], 11)
    cfg["dz_cut"] = pack_array(cfg["dz_cuts"], 10)
    return with_resolution(cfg, rng, moderate)


def random_track(rng, vertex_z0):
    if rng.random() < 0.15:
        z0 = rng.choice([-2048, -2047, 2046, 2047])
    else:
        z0 = max(-2048, min(2047, vertex_z0 + rng.randint(-40, 40)))
    return {
        "charge": rng.getrandbits(1),
        "quality": rng.randint(0, 15),
        "d0": rng.randint(-128, 127),
        "z0": z0,
        "core": int(rng.random() < 0.7),
        "phi": rng.randint(-512, 511),
        "eta": rng.choice([-512, 511]) if rng.random() < 0.1 else rng.randint(-512, 511),
        "pt": rng.choice([0, 1, 0xFFFF]) if rng.random() < 0.05 else rng.randint(0, 4000),
    }


def random_cluster(rng):
    return {
        "quality": rng.randint(0, 15),
        "core": int(rng.random() < 0.75),
        "phi": rng.randint(-512, 511),
        "eta": rng.randint(-512, 511),
        "pt": rng.choice([0, 1, 0xFFFF]) if rng.random() < 0.05 else rng.randint(0, 3000),
    }


def empty_cluster():
    return {name: 0 for name, _, _ in CLUSTER.fields}


def empty_links():
    return {"had_links": [None] * NUM_TRACKS, "em_links": [None] * NUM_EM, "mu_links": [None] * NUM_MU}


def make_events(rng, count):
    events = []
    for number in range(count):
        vertex_valid = int(rng.random() < 0.75)
        vertex_z0 = rng.choice([-2048, 2047, rng.randint(-300, 300)]) if rng.random() < 0.2 else rng.randint(-300, 300)
        stored = [0, NUM_TRACKS, rng.randint(1, NUM_TRACKS)][number % 3] if number < 6 else rng.randint(0, NUM_TRACKS)
        used_z0 = vertex_z0 if vertex_valid else 0
        events.append(
            {
                "start": number * CADENCE,
                "desc": {
                    "bx": rng.getrandbits(12),
                    "flags": rng.getrandbits(20),
                    "vtx_missing": 1 - vertex_valid,
                    "commit": int(number in (3, 7)),
                    "set": number % NUM_SETS,
                    "built": rng.getrandbits(7),
                    "suppressed": rng.getrandbits(7),
                },
                "vertex_valid": vertex_valid,
                "vertex_z0": vertex_z0,
                "tracks": [random_track(rng, used_z0) for _ in range(NUM_TRACKS)],
                "stored": stored,
                "had": [empty_cluster() for _ in range(NUM_HAD)],
                "em": [empty_cluster() for _ in range(NUM_EM)],
                "had_count": 0,
                "em_count": 0,
                **empty_links(),
                "shadow_at_first": random_cfg(rng) if number in (3, 5, 7) else None,
            }
        )
    return events


def cut_edge_pt(rng, cfg, name):
    """A pt that meets its own threshold exactly, or one above it."""
    pt = cfg["edge_pt"][name]
    return None if pt is None else pt + rng.choice([0, 0, 1])


def link_event(rng, event, cfg):
    stored = event["stored"]
    tracks = event["tracks"]
    had_count, em_count = event["had_count"], event["em_count"]

    crowded = rng.random() < 0.3
    targets = list(range(min(had_count, 3))) if crowded else list(range(had_count))
    for slot in range(stored):
        if targets and rng.random() < 0.6:
            event["had_links"][slot] = rng.choice(targets)
    # A full-scale track and a small one overflow the sum of cluster 0 by a
    # little, so a sum that wrapped instead of saturating would leave a neutral.
    reserved = []
    if crowded and stored >= 2 and had_count:
        reserved = rng.sample(range(stored), 2)
        for slot in range(stored):
            if event["had_links"][slot] == 0:
                event["had_links"][slot] = None
        tracks[reserved[0]]["pt"] = PT_MAX
        tracks[reserved[1]]["pt"] = rng.randint(1, 200)
        for slot in reserved:
            event["had_links"][slot] = 0
        event["had"][0].update(core=1, pt=rng.randint(2000, 3000))

    # Both tracks of one summing pair feed one cluster that stays a neutral
    if not crowded and stored >= 2 and had_count >= 2 and rng.random() < 0.6:
        pair = rng.randrange(stored // 2)
        cluster = rng.randrange(1, had_count)
        for slot in range(stored):
            if event["had_links"][slot] == cluster:
                event["had_links"][slot] = None
        for slot in (2 * pair, 2 * pair + 1):
            tracks[slot]["pt"] = rng.randint(20, 300)
            event["had_links"][slot] = cluster
            reserved.append(slot)
        event["had"][cluster].update(core=1, pt=rng.randint(2000, 3000))

    free = [slot for slot in range(stored) if slot not in reserved]
    rng.shuffle(free)
    for m in range(NUM_MU):
        if free and rng.random() < 0.4:
            event["mu_links"][m] = free.pop()
    muon_tracks = [t for t in event["mu_links"] if t is not None]
    free = [slot for slot in range(stored) if slot not in reserved]
    rng.shuffle(free)
    for e in range(em_count):
        if free and rng.random() < 0.6:
            track = muon_tracks[0] if muon_tracks and rng.random() < 0.15 else free.pop()
            if track in [link[0] for link in event["em_links"] if link is not None]:
                continue
            event["em_links"][e] = (track, int(rng.random() < 0.5))

    # Clusters with nothing subtracted sit on their own cut
    linked_had = {c for c in event["had_links"] if c is not None}
    for h in range(had_count):
        if h not in linked_had and rng.random() < 0.3:
            pt = cut_edge_pt(rng, cfg, "had")
            if pt is not None:
                event["had"][h]["pt"] = pt
    for e in range(em_count):
        if event["em_links"][e] is None and rng.random() < 0.3:
            pt = cut_edge_pt(rng, cfg, "em")
            if pt is not None:
                event["em"][e]["pt"] = pt


def make_neutral_events(rng, count, initial_cfg):
    events = []
    active = initial_cfg
    for number in range(count):
        commit = number in (2, 4, 7)
        shadow = random_cfg(rng, moderate=True) if commit else None
        if commit:
            active = shadow
        stored = NUM_TRACKS if number % 4 == 1 else rng.randint(0, NUM_TRACKS)
        had_count = NUM_HAD if number % 4 == 1 else rng.randint(0, NUM_HAD)
        em_count = NUM_EM if number % 4 == 1 else rng.randint(0, NUM_EM)
        event = {
            "start": number * CADENCE,
            "desc": {
                "bx": rng.getrandbits(12),
                "flags": rng.getrandbits(20),
                "vtx_missing": 0,
                "commit": int(commit),
                "set": number % NUM_SETS,
                "built": rng.getrandbits(7),
                "suppressed": rng.getrandbits(7),
            },
            "vertex_valid": 1,
            "vertex_z0": 0,
            "tracks": [random_track(rng, 0) for _ in range(NUM_TRACKS)],
            "stored": stored,
            "had": [random_cluster(rng) for _ in range(NUM_HAD)],
            "em": [random_cluster(rng) for _ in range(NUM_EM)],
            "had_count": had_count,
            "em_count": em_count,
            **empty_links(),
            "shadow_at_first": shadow,
        }
        link_event(rng, event, active)
        events.append(event)
    return events


# TESTBENCH


def cluster_side(event, rng, garbage):
    """Read side words: stored clusters, then empty slots with or without stale content."""

    def side(clusters, count):
        words = [c if i < count else (random_cluster(rng) if garbage else {}) for i, c in enumerate(clusters)]
        return pack_lanes(words, CLUSTER), (1 << count) - 1

    had_word, had_valid = side(event["had"], event["had_count"])
    em_word, em_valid = side(event["em"], event["em_count"])
    return had_word, had_valid, em_word, em_valid


def link_words(event):
    em = [{"linked": 1, "track": link[0], "ele_ok": link[1]} if link else {} for link in event["em_links"]]
    mu = [{"linked": 1, "track": track} if track is not None else {} for track in event["mu_links"]]
    return pack_lanes(em, EM_LINK), pack_lanes(mu, MU_LINK)


def plan(events, initial_cfg, rng, garbage=False):
    """Inputs per cycle and the expected lanes, PV flags and descriptors."""
    drive = {}
    arbiter = {}
    weight = {}
    pv_checks = {}
    coverage = Counter()
    active = initial_cfg
    shadow = initial_cfg
    for event in events:
        start = event["start"]
        desc = event["desc"]
        if event["shadow_at_first"] is not None:
            shadow = event["shadow_at_first"]
        if desc["commit"]:
            active = shadow
        vertex_z0 = event["vertex_z0"] if event["vertex_valid"] else 0
        side = cluster_side(event, rng, garbage)
        for cycle in range(start + VERTEX_FIRST, start + VERTEX_LAST + 1):
            step = drive.setdefault(cycle, {})
            step["vertex"] = (event["vertex_z0"], event["vertex_valid"])
            step["clusters"] = side
        for slot in range(NUM_TRACKS):
            cluster = event["had_links"][slot]
            link = {"linked": 1, "cluster": cluster} if cluster is not None else {}
            drive.setdefault(start + HAD_LINK_CYCLE + slot, {})["had_link"] = (slot, HAD_LINK.pack(link))
        drive.setdefault(start + LINK_FINAL_CYCLE, {})["links"] = link_words(event)

        flags = {}
        for slot, track in enumerate(event["tracks"]):
            valid = int(slot < event["stored"])
            step = drive.setdefault(start + TRACK_CYCLE + slot, {})
            step["slot"] = {"active": 1, "first": int(slot == 0), "last": int(slot == NUM_TRACKS - 1), "slot": slot}
            step["track"] = (valid, track)
            step["desc"] = desc if slot == 0 else None
            step["cfg"] = shadow
            if valid:
                flags[slot], band = from_vertex(track, vertex_z0, active)
                coverage[f"band{band}"] += 1
            if valid and track["core"]:
                coverage["pv" if flags[slot] else "not_pv"] += 1
        coverage[f"stored{event['stored']}"] += 1
        coverage["no_vertex"] += 1 - event["vertex_valid"]

        charged, neutral = particle_flow(event, active, coverage)
        expected_desc = dict(desc, built=len(charged) + len(neutral))
        for slot in range(WINDOW_SLOTS):
            window = {"active": 1, "first": int(slot == 0), "last": int(slot == WINDOW_SLOTS - 1), "slot": slot}
            lanes = (charged.get(slot), neutral.get(slot))
            arbiter[start + ARBITER_CYCLE + slot] = (window, lanes, expected_desc)
            weighted = None
            if lanes[0] is not None:
                pv = flags[slot]
                weighted = dict(lanes[0], pv=pv, weight=256 if pv else 0)
            weight[start + WEIGHT_CYCLE + slot] = (window, (weighted, None), expected_desc)
        for cycle in (start + PV_FINAL_CYCLE, start + LAST_READ_CYCLE):
            pv_checks[cycle] = (desc["set"], flags)

    # The read side holds other data outside its stable window
    for cycle in range(max(drive) + 1):
        step = drive.setdefault(cycle, {})
        step.setdefault("vertex", (rng.randint(-2048, 2047), rng.getrandbits(1)))
        if "clusters" not in step:
            garbage_side = {"had": [random_cluster(rng) for _ in range(NUM_HAD)], "em": [random_cluster(rng) for _ in range(NUM_EM)]}
            step["clusters"] = (
                pack_lanes(garbage_side["had"], CLUSTER),
                rng.getrandbits(NUM_HAD),
                pack_lanes(garbage_side["em"], CLUSTER),
                rng.getrandbits(NUM_EM),
            )
    return drive, arbiter, weight, pv_checks, coverage


def check_lane(name, cycle, lane, got, expected, errors):
    if expected is None:
        if got["valid"]:
            errors.append(f"{name} cycle {cycle}: unexpected lane {lane} candidate {got}")
        return 0
    observed = {field: got[field] for field in expected}
    if observed != expected:
        errors.append(f"{name} cycle {cycle}: lane {lane} candidate {got}, expected {expected}")
    return 1


def check_stream(name, cycle, expected, slot_word, lane_word, desc_word, errors, check_neutral=True):
    slot_out = SLOT.unpack(slot_word)
    lanes_out = unpack_lanes(lane_word, LANE, NUM_LANES)
    if expected is None:
        if slot_out["active"] or lanes_out[0]["valid"] or lanes_out[1]["valid"]:
            errors.append(f"{name} cycle {cycle}: output outside the window {slot_out}")
        return Counter()
    window, lanes, desc = expected
    if slot_out != window:
        errors.append(f"{name} cycle {cycle}: slot {slot_out}, expected {window}")
    checked = Counter()
    checked["charged"] += check_lane(name, cycle, 0, lanes_out[0], lanes[0], errors)
    if check_neutral:
        expected_neutral = lanes[1]
        if expected_neutral is not None:
            expected_neutral = dict(expected_neutral, z0=0, d0=0, pv=0, weight=0)
        checked["neutral"] += check_lane(name, cycle, 1, lanes_out[1], expected_neutral, errors)
    desc_out = DESC.unpack(desc_word)
    # The built count is final on the last slot only
    fields = ["bx", "flags", "vtx_missing", "commit", "set"] + (["built"] if window["last"] else [])
    for field in fields:
        if desc_out[field] != desc[field]:
            errors.append(f"{name} cycle {cycle}: desc {field} {desc_out[field]}, expected {desc[field]}")
    return checked


async def run_events(dut, events, initial_cfg, rng, garbage, check_weight):
    drive, arbiter, weight, pv_checks, coverage = plan(events, initial_cfg, rng, garbage)
    last_cycle = max(weight) + 10

    assert len(dut.cfg_i) == CFG.width, "cfg_t layout differs from the package"
    assert len(dut.trk_i) == TRACK.width, "local_track_t layout differs from the package"
    assert len(dut.arb_lane_o) == NUM_LANES * LANE.width, "lane_t layout differs from the package"
    assert len(dut.had_i) == NUM_HAD * CLUSTER.width, "local_cluster_t layout differs from the package"
    assert len(dut.em_link_i) == NUM_EM * EM_LINK.width, "em_link_t layout differs from the package"
    assert len(dut.mu_link_i) == NUM_MU * MU_LINK.width, "mu_link_t layout differs from the package"
    assert len(dut.had_link_i) == HAD_LINK.width, "had_link_t layout differs from the package"

    start_clock(dut.clk_i)
    cocotb.start_soon(watchdog(dut.clk_i, last_cycle + 200, "arbiter events"))

    dut.rst_ni.value = 0
    for port in (
        "trk_slot_i", "trk_valid_i", "trk_i", "desc_i", "vtx_z0_i", "vtx_valid_i", "commit_now_i",
        "had_slot_i", "had_link_i", "em_done_i", "em_link_i", "mu_done_i", "mu_link_i",
        "had_i", "had_valid_i", "em_i", "em_valid_i",
    ):
        getattr(dut, port).value = 0
    dut.cfg_i.value = CFG.pack(initial_cfg)
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    dut.commit_now_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.commit_now_i.value = 0

    errors = []
    checked = Counter()
    for cycle in range(last_cycle):
        await RisingEdge(dut.clk_i)
        await ReadOnly()

        checked.update(
            check_stream(
                "arbiter",
                cycle,
                arbiter.get(cycle),
                dut.arb_slot_o.value.to_unsigned(),
                dut.arb_lane_o.value.to_unsigned(),
                dut.arb_desc_o.value.to_unsigned(),
                errors,
            )
        )
        if check_weight:
            weighted = check_stream(
                "weight",
                cycle,
                weight.get(cycle),
                dut.weight_slot_o.value.to_unsigned(),
                dut.weight_lane_o.value.to_unsigned(),
                dut.weight_desc_o.value.to_unsigned(),
                errors,
            )
            checked["weight"] += weighted["charged"]
        if cycle in pv_checks:
            pv_set, flags = pv_checks[cycle]
            pv_word = dut.pv_o.value.to_unsigned() >> (NUM_TRACKS * pv_set)
            for slot, flag in flags.items():
                checked["pv"] += 1
                if (pv_word >> slot) & 1 != flag:
                    errors.append(f"cycle {cycle}: pv of set {pv_set} slot {slot} is {1 - flag}, expected {flag}")

        await FallingEdge(dut.clk_i)
        step = drive.get(cycle, {})
        if "slot" in step:
            valid, track = step["track"]
            dut.trk_slot_i.value = SLOT.pack(step["slot"])
            dut.trk_valid_i.value = valid
            dut.trk_i.value = TRACK.pack(track)
            dut.cfg_i.value = CFG.pack(step["cfg"])
            if step["desc"] is not None:
                dut.desc_i.value = DESC.pack(step["desc"])
        else:
            dut.trk_slot_i.value = 0
            dut.trk_valid_i.value = rng.getrandbits(1)
            dut.trk_i.value = TRACK.pack(random_track(rng, 0))
        vertex_z0, vertex_valid = step["vertex"] if "vertex" in step else (0, 0)
        dut.vtx_z0_i.value = vertex_z0 & 0xFFF
        dut.vtx_valid_i.value = vertex_valid
        if "clusters" in step:
            had_word, had_valid, em_word, em_valid = step["clusters"]
            dut.had_i.value = had_word
            dut.had_valid_i.value = had_valid
            dut.em_i.value = em_word
            dut.em_valid_i.value = em_valid
        if "had_link" in step:
            slot, link = step["had_link"]
            dut.had_slot_i.value = SLOT.pack(
                {"active": 1, "first": int(slot == 0), "last": int(slot == NUM_TRACKS - 1), "slot": slot}
            )
            dut.had_link_i.value = link
        else:
            dut.had_slot_i.value = 0
            dut.had_link_i.value = rng.getrandbits(HAD_LINK.width)
        # The EM and muon links pulse done and hold until the next event's pulse
        done = int("links" in step)
        dut.em_done_i.value = done
        dut.mu_done_i.value = done
        if done:
            dut.em_link_i.value, dut.mu_link_i.value = step["links"]

        if len(errors) > 20:
            break

    assert not errors, "\n".join(errors[:20])
    return arbiter, checked, coverage


@cocotb.test()
async def charged_path_events(dut):
    """Charged-only traffic: no links and empty cluster sets."""
    rng = random.Random(21)
    initial_cfg = random_cfg(rng)
    events = make_events(rng, 16)
    arbiter, checked, coverage = await run_events(dut, events, initial_cfg, rng, garbage=False, check_weight=True)

    for name in ("band0", "band1", "band2", "band3", "pv", "not_pv", "stored0", "stored32", "no_vertex"):
        assert coverage[name] > 0, f"stimulus never reached {name}"
    planned = sum(expected[1][0] is not None for expected in arbiter.values())
    assert planned > 100, f"only {planned} charged candidates planned"
    assert checked["charged"] == planned and checked["weight"] == planned, f"checked {dict(checked)} of {planned}"
    assert checked["neutral"] == 0, f"checked {dict(checked)}"
    assert checked["pv"] > 300, f"checked {dict(checked)}"
    dut._log.info("checked %s, coverage %s", dict(checked), dict(coverage))


@cocotb.test()
async def neutral_pass_events(dut):
    """Links, clusters and resolution settings switched by the token, checked on the arbiter lanes."""
    rng = random.Random(57)
    initial_cfg = random_cfg(rng, moderate=True)
    events = make_neutral_events(rng, 14, initial_cfg)
    arbiter, checked, coverage = await run_events(dut, events, initial_cfg, rng, garbage=True, check_weight=False)

    planned_charged = sum(expected[1][0] is not None for expected in arbiter.values())
    planned_neutral = sum(expected[1][1] is not None for expected in arbiter.values())
    assert checked["charged"] == planned_charged, f"checked {dict(checked)} of {planned_charged} charged"
    assert checked["neutral"] == planned_neutral, f"checked {dict(checked)} of {planned_neutral} neutral"
    for name in (
        "neutral_hadron", "photon", "electron", "muon_track", "muon_veto", "photon_of_muon_cluster",
        "em_subtract_partial", "em_subtract_whole", "sum_saturated", "saturation_decides", "cut_equal", "pair_shares_cluster",
    ):
        assert coverage[name] > 0, f"stimulus never reached {name}"
    assert planned_neutral > 60, f"only {planned_neutral} neutral candidates planned"
    dut._log.info("checked %s, coverage %s", dict(checked), dict(coverage))


def test_vertex_arbiter():
    run_cocotb(
        name="mid/unit_vertex_arbiter",
        toplevel="tb_charged_path",
        test_module="test_vertex_arbiter",
        filelist=None,
        sources=[
            "rtl/gpf_pkg.sv", "rtl/gpf_puppi_tables_pkg.sv",
            "rtl/gpf_ram_1r1w.sv",
            "rtl/gpf_pf_sums.sv",
            "rtl/gpf_pf_neutral.sv",
            "rtl/gpf_pf_arbiter.sv",
            "rtl/gpf_puppi_vertex.sv",
            "rtl/gpf_puppi_recip.sv", "rtl/gpf_puppi_weight.sv",
            Path(__file__).with_name("tb_charged_path.sv"),
        ],
    )
