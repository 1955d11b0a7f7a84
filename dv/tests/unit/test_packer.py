import random
from collections import Counter

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from common.fields import CFG, DESC, ITEM, LANE, PUP_CFG, SLOT, pack_array, pack_lanes, unpack_lanes
from common.runner import run_cocotb, start_clock, watchdog

# Threshold registers in the order of the package's class enumeration
CLASSES = ["hadron", "electron", "muon", "neutral", "photon"]
CLASS_OF_ID = ["neutral", "photon", "hadron", "hadron", "electron", "electron", "muon", "muon"]

NUM_LANES = 2
WINDOW_SLOTS = 40
NUM_TRACKS = 32
CADENCE = 48
PACKER_DEPTH = 4
NUM_LINKS = 4
NUM_HIST = 8
HIST_VALUE_MAX = 255
RECORD_DELAY = 1  # record in the cycle after the last output slot

# REFERENCE RULES
# Output candidate word, zero suppression, PUPPI selection and sort key as the
# interface specification states them.


def wrap_phi(value):
    if value >= 720:
        return value - 1440
    if value < -720:
        return value + 1440
    return value


def saturate(value, low, high):
    return max(low, min(high, value))


def pack_candidate(cand, cfg):
    pt = min(16383, (cand["pt"] + 1) >> 1)
    eta = saturate(cand["eta"] + cfg["center_eta"], -2048, 2047)
    phi = wrap_phi(cand["phi"] + cfg["center_phi"])
    pid = cand["id"]
    charged = pid >= 2
    if charged:
        z0 = saturate((cand["z0"] + 1) // 2, -512, 511)
        type_bits = (z0 & 0x3FF) | (cand["d0"] & 0xFF) << 10 | cand["quality"] << 18 | cand["pv"] << 22
    else:
        type_bits = min(255, cand["weight"]) | cand["quality"] << 8
    word = pt | (eta & 0xFFF) << 14 | (phi & 0x7FF) << 26 | pid << 37 | type_bits << 40

    reasons = []
    if pt == 0:
        reasons.append("pt_zero")
    if pt < cfg["thresholds"][CLASS_OF_ID[pid]]:
        reasons.append("threshold")
    if charged and cfg["chs_enable"] and not cand["pv"]:
        reasons.append("chs")
    if not charged and cand["weight"] < cfg["weight_threshold"]:
        reasons.append("weight")

    key = pt << 10 | (~pid & 0x7) << 7 | (~cand["index"] & 0x7F)
    return word, key, reasons


def hist_values(objects, built, suppressed, pup_suppressed, pv_charged):
    """The eight histogram values of an event, h = 0 to 7."""
    values = [(objects >> (8 * link)) & 0xFF for link in range(NUM_LINKS)]
    values += [built, built - suppressed, built - pup_suppressed, pv_charged]
    return [min(HIST_VALUE_MAX, value) for value in values]


def record_word(values):
    return 1 << (8 * NUM_HIST) | sum(value << (8 * h) for h, value in enumerate(values))


def puppi_selected(cand, cfg):
    """PUPPI stream selection, independent of chs_enable and of the main thresholds."""
    pt = min(16383, (cand["pt"] + 1) >> 1)
    if pt == 0 or pt < cfg["pup_thresholds"][CLASS_OF_ID[cand["id"]]]:
        return False
    if cand["id"] >= 2:
        return bool(cand["pv"])
    return cand["weight"] >= cfg["pup_weight_threshold"]


# STIMULUS

PT_CORNERS = [0, 1, 2, 3, 7, 8, 9, 10, 32765, 32766, 32767, 32768, 0xFFFE, 0xFFFF]
Z0_CORNERS = [-2048, -2047, -1026, -1025, -1024, -1023, -2, -1, 0, 1, 1021, 1022, 1023, 1024, 2046, 2047]
LOCAL_CORNERS = [-512, -511, -1, 0, 1, 510, 511]
WEIGHT_CORNERS = [0, 1, 15, 16, 17, 25, 26, 27, 255, 256, 257, 511]
CENTER_ETA_CORNERS = [-2048, -2047, -1537, -1536, -1535, 0, 1535, 1536, 1537, 2047]
CENTER_PHI_CORNERS = [-1024, -721, -720, -719, -208, 0, 208, 719, 720, 1023]
THRESHOLD_CORNERS = [0, 1, 4, 5, 100, 16383]
OBJECT_CORNERS = [0, 1, 4, 24, 32, 100, 128, 254, 255]


def pick(rng, corners, low, high, corner_share):
    return rng.choice(corners) if rng.random() < corner_share else rng.randint(low, high)


def random_cfg(rng, corner_share):
    cfg = {name: rng.getrandbits(width) for name, width, _ in CFG.fields}
    cfg["center_eta"] = pick(rng, CENTER_ETA_CORNERS, -2048, 2047, corner_share)
    cfg["center_phi"] = pick(rng, CENTER_PHI_CORNERS, -1024, 1023, corner_share)
    cfg["chs_enable"] = rng.getrandbits(1)
    cfg["weight_threshold"] = pick(rng, [0, 1, 26, 256, 511], 0, 300, corner_share)
    cfg["thresholds"] = {
        name: (rng.choice(THRESHOLD_CORNERS) if rng.random() < 0.3 else rng.randint(0, 40)) for name in CLASSES
    }
    cfg["pt_threshold"] = pack_array([cfg["thresholds"][name] for name in CLASSES], 14)
    cfg["pup_weight_threshold"] = pick(rng, [0, 1, 16, 17, 26, 256, 511], 0, 300, corner_share)
    cfg["pup_thresholds"] = {name: pick(rng, THRESHOLD_CORNERS, 0, 40, corner_share) for name in CLASSES}
    return cfg


def pup_cfg_value(cfg):
    thresholds = pack_array([cfg["pup_thresholds"][name] for name in CLASSES], 14)
    return PUP_CFG.pack({"weight_threshold": cfg["pup_weight_threshold"], "pt_threshold": thresholds})


def random_cand(rng, lane, slot, corner_share):
    if lane == 0 and slot >= NUM_TRACKS:
        return {"valid": 0}
    # Lane 1 carries neutral hadrons and photons only, as the arbiter drives it
    return {
        "valid": int(rng.random() < 0.85),
        "pt": pick(rng, PT_CORNERS, 0, 4000, corner_share),
        "eta": pick(rng, LOCAL_CORNERS, -512, 511, corner_share),
        "phi": pick(rng, LOCAL_CORNERS, -512, 511, corner_share),
        "id": rng.randint(0, 7) if lane == 0 else rng.randint(0, 1),
        "index": rng.randint(0, 71),
        "z0": pick(rng, Z0_CORNERS, -2048, 2047, corner_share),
        "d0": rng.randint(-128, 127),
        "quality": rng.randint(0, 15),
        "pv": rng.getrandbits(1),
        "weight": pick(rng, WEIGHT_CORNERS, 0, 511, corner_share),
    }


def make_events(rng, count, corner_share):
    """Events with their start cycle, descriptor, lanes and shadow changes."""
    events = []
    start = 20
    for number in range(count):
        lanes = [[random_cand(rng, lane, slot, corner_share) for lane in range(NUM_LANES)] for slot in range(WINDOW_SLOTS)]
        built = sum(cand["valid"] for slot in lanes for cand in slot)
        desc = {
            "bx": rng.getrandbits(12),
            "flags": rng.getrandbits(20),
            "vtx_missing": rng.getrandbits(1),
            "commit": int(number == 0 or rng.random() < 0.4),
            "capture": int(number % 4 == 1),  # passed through, drawn without the generator
            "set": number % 3,
            "built": built,
            "suppressed": rng.getrandbits(7),
            "objects": pack_array([pick(rng, OBJECT_CORNERS, 0, 255, corner_share) for _ in range(NUM_LINKS)], 8),
        }
        events.append(
            {
                "start": start,
                "desc": desc,
                "lanes": lanes,
                "shadow_at_first": random_cfg(rng, corner_share) if desc["commit"] else None,
                "shadow_midway": random_cfg(rng, corner_share) if rng.random() < 0.5 else None,
                "commit_now_after": number == count // 2,
            }
        )
        start += CADENCE if number != count // 2 else 3 * CADENCE
    return events


# TESTBENCH


class Coverage:
    def __init__(self):
        self.bins = Counter()

    def sample(self, cand, cfg, reasons, pup):
        pt = (cand["pt"] + 1) >> 1
        eta = cand["eta"] + cfg["center_eta"]
        phi = cand["phi"] + cfg["center_phi"]
        z0 = (cand["z0"] + 1) // 2
        charged = cand["id"] >= 2
        self.bins["pt_saturated"] += pt > 16383
        self.bins["pt_zero"] += pt == 0
        self.bins["eta_high"] += eta > 2047
        self.bins["eta_low"] += eta < -2048
        self.bins["phi_wrap_down"] += phi >= 720
        self.bins["phi_wrap_up"] += phi < -720
        self.bins["phi_edge"] += phi == -720
        self.bins["z0_high"] += charged and z0 > 511
        self.bins["z0_low"] += charged and z0 < -512
        self.bins["weight_saturated"] += not charged and cand["weight"] > 255
        self.bins[f"id{cand['id']}_kept"] += not reasons
        self.bins[f"id{cand['id']}_suppressed"] += bool(reasons)
        for reason in reasons:
            self.bins[f"by_{reason}"] += 1
        self.bins["chs_off_no_pv_kept"] += charged and not cfg["chs_enable"] and not cand["pv"] and not reasons

        # PUPPI stream
        out_pt = min(16383, pt)
        pup_class = CLASS_OF_ID[cand["id"]]
        pup_threshold = cfg["pup_thresholds"][pup_class]
        self.bins["kept_only_by_pup"] += pup and bool(reasons)
        self.bins["kept_only_by_main"] += not pup and not reasons
        self.bins["kept_by_both"] += pup and not reasons
        self.bins["pup_chs_off_no_pv"] += charged and not cfg["chs_enable"] and not cand["pv"] and not reasons and not pup
        self.bins[f"pup_{pup_class}_below_threshold"] += out_pt != 0 and out_pt < pup_threshold
        self.bins[f"pup_{pup_class}_at_threshold_kept"] += out_pt != 0 and out_pt == pup_threshold and pup
        if not charged and out_pt != 0 and out_pt >= pup_threshold:
            self.bins["pup_weight_at_threshold_kept"] += cand["weight"] == cfg["pup_weight_threshold"] and pup
            self.bins["pup_weight_below_threshold_cut"] += cand["weight"] == cfg["pup_weight_threshold"] - 1 and not pup

    def check(self, corners):
        required = [
            "by_pt_zero",
            "by_threshold",
            "by_chs",
            "by_weight",
            "chs_off_no_pv_kept",
        ]
        required += [f"id{pid}_{state}" for pid in range(8) for state in ("kept", "suppressed")]
        required += ["kept_only_by_pup", "kept_only_by_main", "kept_by_both", "pup_chs_off_no_pv"]
        required += [f"pup_{name}_below_threshold" for name in CLASSES]
        if corners:
            required += [
                "pt_saturated",
                "pt_zero",
                "eta_high",
                "eta_low",
                "phi_wrap_down",
                "phi_wrap_up",
                "phi_edge",
                "z0_high",
                "z0_low",
                "weight_saturated",
                "pup_weight_at_threshold_kept",
                "pup_weight_below_threshold_cut",
            ]
            required += [f"pup_{name}_at_threshold_kept" for name in CLASSES]
        missing = [name for name in required if self.bins[name] == 0]
        assert not missing, f"coverage bins not hit: {missing}"


def expected_outputs(events, initial_cfg):
    """Cycle-by-cycle expectation: input visible in cycle c comes out in cycle c + 4."""
    drive = {}
    expect = {}
    finals = []
    records = {}
    coverage = Coverage()
    active = dict(initial_cfg)
    shadow = dict(initial_cfg)
    for event in events:
        first = event["start"]
        if event["shadow_at_first"] is not None:
            shadow = event["shadow_at_first"]
        if event["desc"]["commit"]:
            active = shadow
        suppressed = 0
        pup_suppressed = 0
        built = 0
        pv_charged = 0
        for slot, lanes in enumerate(event["lanes"]):
            cycle = first + slot
            if slot == WINDOW_SLOTS // 2 and event["shadow_midway"] is not None:
                shadow = event["shadow_midway"]
            drive[cycle] = {
                "slot": {"active": 1, "first": int(slot == 0), "last": int(slot == WINDOW_SLOTS - 1), "slot": slot},
                "lanes": lanes,
                "desc": event["desc"] if slot == 0 else None,
                "cfg": shadow,
            }
            items = []
            for cand in lanes:
                if not cand["valid"]:
                    items.append(None)
                    continue
                word, key, reasons = pack_candidate(cand, active)
                pup = puppi_selected(cand, active)
                coverage.sample(cand, active, reasons, pup)
                suppressed += bool(reasons)
                pup_suppressed += not pup
                built += 1
                pv_charged += cand["id"] >= 2 and bool(cand["pv"])
                items.append({"main": not reasons, "pup": pup, "key": key, "word": word})
            expect[cycle + PACKER_DEPTH] = {"slot": drive[cycle]["slot"], "items": items}
        final = dict(event["desc"], suppressed=suppressed)
        last_out = first + PACKER_DEPTH + WINDOW_SLOTS - 1
        finals.append((first + PACKER_DEPTH, last_out, final, pup_suppressed))
        values = hist_values(event["desc"]["objects"], built, suppressed, pup_suppressed, pv_charged)
        records[last_out + RECORD_DELAY] = values
        if event["commit_now_after"]:
            # Shadow rewritten and committed at once while nothing is in flight
            shadow = random_cfg(random.Random(event["desc"]["bx"]), 0.5)
            commit_cycle = first + WINDOW_SLOTS + 20
            drive[commit_cycle] = {"commit_now": True, "cfg": shadow}
            active = shadow
    return drive, expect, finals, records, coverage


async def run_events(dut, seed, corner_share, count, corners):
    rng = random.Random(seed)
    initial_cfg = random_cfg(rng, corner_share)
    events = make_events(rng, count, corner_share)
    drive, expect, finals, records, coverage = expected_outputs(events, initial_cfg)
    last_cycle = max(max(drive), max(expect)) + 10

    assert len(dut.cfg_i) == CFG.width, "cfg_t layout differs from the package"
    assert len(dut.pup_cfg_i) == PUP_CFG.width, "pup_cfg_t layout differs from the package"
    assert len(dut.lane_i) == NUM_LANES * LANE.width, "lane_t layout differs from the package"
    assert len(dut.item_o) == NUM_LANES * ITEM.width, "sort_item_t layout differs from the package"
    assert len(dut.desc_i) == DESC.width, "evt_desc_t layout differs from the package"
    assert len(dut.hist_record_o) == 1 + 8 * NUM_HIST, "hist_record_t layout differs from the package"

    start_clock(dut.clk_i)
    cocotb.start_soon(watchdog(dut.clk_i, last_cycle + 100, "packer events"))

    dut.rst_ni.value = 0
    dut.slot_i.value = 0
    dut.lane_i.value = 0
    dut.desc_i.value = 0
    dut.commit_now_i.value = 0
    dut.cfg_i.value = CFG.pack(initial_cfg)
    dut.pup_cfg_i.value = pup_cfg_value(initial_cfg)
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1

    # The initial settings are committed at once before the first event
    dut.commit_now_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.commit_now_i.value = 0

    event_index = 0
    held_desc = None
    held_pup_suppressed = None
    errors = []
    checked_items = 0
    checked_pup = 0
    checked_records = []
    for cycle in range(last_cycle):
        await RisingEdge(dut.clk_i)
        await ReadOnly()

        slot_out = SLOT.unpack(dut.slot_o.value.to_unsigned())
        items_out = unpack_lanes(dut.item_o.value.to_unsigned(), ITEM, NUM_LANES)
        desc_out = DESC.unpack(dut.desc_o.value.to_unsigned())
        pup_valid_out = dut.pup_valid_o.value.to_unsigned()
        pup_suppressed_out = dut.pup_suppressed_o.value.to_unsigned()

        expected = expect.get(cycle)
        expected_slot = expected["slot"] if expected else {"active": 0}
        if slot_out["active"] != expected_slot["active"] or (
            expected and slot_out != expected_slot
        ):
            errors.append(f"cycle {cycle}: slot {slot_out}, expected {expected_slot}")
        for lane, item in enumerate(items_out):
            want = expected["items"][lane] if expected else None
            pup_valid = (pup_valid_out >> lane) & 1
            if want is None:
                if item["valid"] or pup_valid:
                    errors.append(f"cycle {cycle} lane {lane}: item from an empty slot {item}, PUPPI {pup_valid}")
                continue
            checked_items += 1
            checked_pup += want["pup"]
            if item["valid"] != want["main"] or pup_valid != want["pup"]:
                errors.append(
                    f"cycle {cycle} lane {lane}: kept by main {item['valid']} and PUPPI {pup_valid}, "
                    f"expected {int(want['main'])} and {int(want['pup'])}"
                )
            elif (want["main"] or want["pup"]) and (item["key"], item["word"]) != (want["key"], want["word"]):
                errors.append(
                    f"cycle {cycle} lane {lane}: item {(item['key'], item['word'])}, "
                    f"expected {(want['key'], want['word'])}"
                )

        while event_index < len(finals) and cycle > finals[event_index][1]:
            event_index += 1
        if event_index < len(finals) and cycle >= finals[event_index][0]:
            first_out, last_out, final, pup_final = finals[event_index]
            for name in DESC.unpack(0):
                if name != "suppressed" and desc_out[name] != final[name]:
                    errors.append(f"cycle {cycle}: desc {name} {desc_out[name]}, expected {final[name]}")
            if cycle == last_out:
                if desc_out["suppressed"] != final["suppressed"]:
                    errors.append(
                        f"cycle {cycle}: suppressed {desc_out['suppressed']}, expected {final['suppressed']}"
                    )
                if pup_suppressed_out != pup_final:
                    errors.append(f"cycle {cycle}: PUPPI suppressed {pup_suppressed_out}, expected {pup_final}")
                held_desc = desc_out
                held_pup_suppressed = pup_suppressed_out
        elif held_desc is not None and (desc_out, pup_suppressed_out) != (held_desc, held_pup_suppressed):
            errors.append(f"cycle {cycle}: descriptor or PUPPI suppressed count not held after the last slot")

        # Histogram record
        record_out = dut.hist_record_o.value.to_unsigned()
        if cycle in records:
            want_record = record_word(records[cycle])
            if record_out != want_record:
                errors.append(f"cycle {cycle}: record {record_out:#x}, expected {want_record:#x}")
            checked_records.append(records[cycle])
        elif record_out != 0:
            errors.append(f"cycle {cycle}: record {record_out:#x} outside the cycle after a last slot")

        await FallingEdge(dut.clk_i)
        step = drive.get(cycle, {})
        if "slot" in step:
            dut.slot_i.value = SLOT.pack(step["slot"])
            dut.lane_i.value = pack_lanes(step["lanes"], LANE)
        else:
            dut.slot_i.value = 0
            dut.lane_i.value = pack_lanes([random_cand(rng, 1, 0, 0.5) for _ in range(NUM_LANES)], LANE)
        if step.get("desc") is not None:
            dut.desc_i.value = DESC.pack(step["desc"])
        if "cfg" in step:
            dut.cfg_i.value = CFG.pack(step["cfg"])
            dut.pup_cfg_i.value = pup_cfg_value(step["cfg"])
        dut.commit_now_i.value = int(step.get("commit_now", False))

        if len(errors) > 20:
            break

    assert not errors, "\n".join(errors[:20])
    assert checked_items > 1000, f"only {checked_items} candidates checked"
    assert checked_pup > 200, f"only {checked_pup} PUPPI survivors checked"
    assert len(checked_records) == len(events), f"{len(checked_records)} records checked for {len(events)} events"
    for h in range(NUM_HIST):
        spread = {values[h] for values in checked_records}
        assert len(spread) >= 3, f"histogram {h} value takes only {sorted(spread)} in the records"
    coverage.check(corners)
    dut._log.info(
        "checked %d candidates (%d PUPPI survivors) in %d events, coverage %s",
        checked_items,
        checked_pup,
        len(events),
        dict(coverage.bins),
    )


@cocotb.test()
async def packer_corner_values(dut):
    await run_events(dut, seed=11, corner_share=0.6, count=24, corners=True)


@cocotb.test()
async def packer_random_values(dut):
    await run_events(dut, seed=12, corner_share=0.1, count=24, corners=False)


def test_packer():
    run_cocotb(
        name="mid/unit_packer",
        toplevel="gpf_packer",
        test_module="test_packer",
        filelist=None,
        sources=["rtl/gpf_pkg.sv", "rtl/gpf_packer.sv"],
    )
