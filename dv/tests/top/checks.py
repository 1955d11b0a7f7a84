import math
import zlib
from collections import Counter
from dataclasses import dataclass

import numpy as np

from gpf_model.hist import NAMES as HIST_NAMES
from gpf_model.hist import window_position

from .registers import COUNTERS, HIST_BINS, HIST_PENDING, HIST_SWAP, HISTOGRAMS, REG, hist_window, is_hist_address

FRAME_WORDS = 48
SLOTS = 46
HEADER_TAG = 0xA5
TRAILER_TAG = 0x5A
LATENCY = 256
LATENCY_LIMIT = 320
EVENT_CYCLES = 48

JET_FRAME_WORDS = 20
JET_SLOTS = 16
JET_LATENCY = 364
JET_PT_MAX = 0xFFFF
MHT_MAX = (1 << 20) - 1
EMPTY_MHT_PHI = 399  # MHT phi of an event without HT jets

TAU_FRAME_WORDS = 10
TAU_SLOTS = 8
TAU_LATENCY = 381
# Keys of the tau settings in the model's event configuration
TAU_CONFIG_FIELDS = ("tau_seed_threshold", "signal_dr2", "rel_iso")
TAU_MODES = {"one prong": 0, "one prong with strip": 1, "three prongs": 2, "other": 3}


@dataclass(frozen=True)
class Lane:
    """One output lane: its port prefix, tags, frame length, latency, and where its results sit.

    The segment keeps the lane's transfers in the attribute named like the
    prefix (segment.out, segment.pup, segment.jet, segment.tau) and its
    stalled cycles in <prefix>_stalls. The model keeps the lane's frames in
    result.frames, result.pup_frames, result.jet_frames or result.tau_frames
    and, per event, words, emitted and dropped with the field prefix in front
    (event.tau_words, event.tau_dropped).
    """

    prefix: str
    label: str
    header_tag: int
    trailer_tag: int
    field_prefix: str
    frame_words: int = FRAME_WORDS
    latency: int = LATENCY
    latency_limit: int | None = LATENCY_LIMIT
    header_attr: str = "header_cycle"

    def transfers(self, segment):
        return getattr(segment, self.prefix)

    def stalls(self, segment):
        return getattr(segment, f"{self.prefix}_stalls")

    def model_frames(self, result):
        return getattr(result, f"{self.field_prefix}frames")

    def words(self, event):
        return getattr(event, f"{self.field_prefix}words")

    def emitted(self, event):
        return getattr(event, f"{self.field_prefix}emitted")

    def dropped(self, event):
        return getattr(event, f"{self.field_prefix}dropped")

    def header_cycle(self, event):
        return getattr(event, self.header_attr)


OUT = Lane("out", "frame", HEADER_TAG, TRAILER_TAG, "")
PUP = Lane("pup", "PUPPI frame", 0xC3, 0x3C, "pup_")
JET = Lane("jet", "jet frame", 0x96, 0x69, "jet_", JET_FRAME_WORDS, JET_LATENCY, None, "jet_header_cycle")
TAU = Lane("tau", "tau frame", 0xE1, 0x1E, "tau_", TAU_FRAME_WORDS, TAU_LATENCY, None, "tau_header_cycle")
LANES = (OUT, PUP, JET, TAU)
CANDIDATE_LANES = (OUT, PUP)

# Header fields that the PUPPI frame shares with the main frame of the event
SHARED_HEADER = 0xFFF | 0x7F << 16 | 0xFFFFF << 32 | 1 << 52 | 0x3 << 54
# Header fields of the jet and the tau frame taken from the PUPPI frame, its emitted count included
JET_SHARED_HEADER = 0xFFF | 0x7F << 24 | 0xFFFFF << 32 | 1 << 52 | 0x3 << 54
HALO_FLAG_BITS = {"minus": 54, "plus": 55}
HALO_ACTIVE_CYCLES = 40
PUP_THRESHOLD = {0: "pup_thr_neutral", 1: "pup_thr_photon", 2: "pup_thr_hadron", 3: "pup_thr_hadron",
                 4: "pup_thr_electron", 5: "pup_thr_electron", 6: "pup_thr_muon", 7: "pup_thr_muon"}


# FRAME FIELDS

def header_fields(word):
    return {
        "bx": word & 0xFFF,
        "built": (word >> 16) & 0x7F,
        "emitted": (word >> 24) & 0x7F,
        "flags": (word >> 32) & 0xFFFFF,
        "vertex_missing": (word >> 52) & 1,
        "dropped": (word >> 53) & 1,
        "tag": word >> 56,
    }


def trailer_fields(word):
    return {
        "suppressed": word & 0xFF,
        "truncated": (word >> 8) & 0xFF,
        "tag": (word >> 24) & 0xFF,
        "crc": word >> 32,
    }


def frame_crc(words):
    data = b"".join(word.to_bytes(8, "little") for word in words[:47])
    return zlib.crc32(data + (words[47] & 0xFFFF_FFFF).to_bytes(4, "little"))


def candidate_keys(word):
    pt = word & 0x3FFF
    phi = (word >> 26) & 0x7FF
    phi = phi - 0x800 if phi & 0x400 else phi
    return pt, (word >> 37) & 7, phi


def frame_problems(words, lane=OUT):
    """Spec rules every frame of the lane must meet on its own, without the model."""
    problems = []
    if len(words) != FRAME_WORDS:
        return [f"frame of {len(words)} words"]
    header = header_fields(words[0])
    trailer = trailer_fields(words[47])

    # HEADER AND TRAILER
    if header["tag"] != lane.header_tag:
        problems.append(f"header tag 0x{header['tag']:02x}")
    if words[0] & (0xF << 12 | 1 << 23 | 1 << 31):
        problems.append("header reserved bits set")
    if trailer["tag"] != lane.trailer_tag:
        problems.append(f"trailer tag 0x{trailer['tag']:02x}")
    if words[47] & (0xFF << 16):
        problems.append("trailer reserved bits set")
    crc = frame_crc(words)
    if trailer["crc"] != crc:
        problems.append(f"CRC 0x{trailer['crc']:08x}, computed 0x{crc:08x}")

    # CONSERVATION
    built, emitted = header["built"], header["emitted"]
    if built != emitted + trailer["truncated"] + trailer["suppressed"]:
        problems.append(f"built {built} != emitted {emitted} + truncated {trailer['truncated']}"
                        f" + suppressed {trailer['suppressed']}")
    if emitted > SLOTS:
        problems.append(f"emitted {emitted} > {SLOTS}")
    if trailer["truncated"] and emitted != SLOTS:
        problems.append(f"truncated {trailer['truncated']} with only {emitted} emitted")

    # SLOTS
    slots = words[1:47]
    emitted = min(emitted, SLOTS)
    for index, word in enumerate(slots):
        if index < emitted:
            pt, pid, phi = candidate_keys(word)
            if pt == 0:
                problems.append(f"slot {index + 1} emitted with pt 0")
            if not -720 <= phi < 720:
                problems.append(f"slot {index + 1} phi {phi} outside [-720, 720)")
            if pid >= 2 and word >> 63:
                problems.append(f"slot {index + 1} charged word with bit 63 set")
        elif word != 0:
            problems.append(f"idle slot {index + 1} is 0x{word:016x}")

    # ORDER
    if emitted > 1:
        keys = np.array([candidate_keys(word)[:2] for word in slots[:emitted]], dtype=np.int64)
        order = np.lexsort((keys[:, 1], -keys[:, 0]))
        if not np.array_equal(keys[order], keys):
            problems.append("emitted candidates not in (pt descending, id ascending) order")
    return problems


def split_frames(transfers, errors, final, frame_words=FRAME_WORDS):
    """Group lane transfers into frames at tlast."""
    frames, current = [], []
    for cycle, data, last in transfers:
        current.append((cycle, data))
        if last:
            if len(current) != frame_words:
                errors(f"tlast on word {len(current) - 1} of a frame at cycle {cycle}")
            frames.append(current)
            current = []
        elif len(current) == frame_words:
            errors(f"no tlast on word {frame_words - 1} at cycle {cycle}")
            frames.append(current)
            current = []
    if current and final:
        errors(f"{len(current)} words after the last complete frame")
    return frames, current


def _signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) & 1 else value


def _wrap(phi):
    return phi - 1440 if phi >= 720 else phi + 1440 if phi < -720 else phi


def word_signature(word):
    common = (word & 0x3FFF, (word >> 37) & 7, _signed((word >> 14) & 0xFFF, 12), _signed((word >> 26) & 0x7FF, 11))
    if common[1] < 2:
        return common + ((word >> 40) & 0xFF, (word >> 48) & 0xF, word >> 52)
    return common + (_signed((word >> 40) & 0x3FF, 10), (word >> 50) & 0xFF, (word >> 58) & 0xF, (word >> 62) & 1)


def candidate_signature(candidate, config):
    common = (min(16383, (candidate.pt + 1) >> 1), candidate.pid,
              max(-2048, min(2047, candidate.local_eta + config["center_eta"])),
              _wrap(candidate.local_phi + config["center_phi"]))
    if candidate.pid < 2:
        return common + (min(255, candidate.weight), candidate.quality, 0)
    return common + (max(-512, min(511, (candidate.z0 + 1) >> 1)), candidate.d0 & 0xFF, candidate.quality,
                     int(candidate.pv))


def model_index_problems(event, lane=OUT):
    """Match the model's emitted words to its built candidates and check the input index breaks ties upward."""
    words = lane.words(event)
    if words is None:
        return []
    by_signature = {}
    for candidate in sorted(event.candidates, key=lambda c: c.index):
        by_signature.setdefault(candidate_signature(candidate, event.config), []).append(candidate.index)
    keys = []
    for word in words[1:1 + lane.emitted(event)]:
        signature = word_signature(word)
        indices = by_signature.get(signature)
        if not indices:
            return [f"emitted word 0x{word:016x} matches no built candidate"]
        keys.append((-signature[0], signature[1], indices.pop(0)))
    if keys != sorted(keys) or len(set(keys)) != len(keys):
        return ["emitted candidates not in (pt, id, input index) order"]
    return []


# JET FRAME FIELDS

def jet_header_fields(word):
    return {
        "bx": word & 0xFFF,
        "jets": (word >> 16) & 0x1F,
        "lost_seed": (word >> 23) & 1,
        "emitted": (word >> 24) & 0x7F,
        "flags": (word >> 32) & 0xFFFFF,
        "vertex_missing": (word >> 52) & 1,
        "dropped": (word >> 53) & 1,
        "tag": word >> 56,
    }


def jet_word_fields(word):
    return {
        "pt": word & 0xFFFF,
        "eta": _signed((word >> 16) & 0xFFF, 12),
        "phi": _signed((word >> 28) & 0x7FF, 11),
        "count": (word >> 39) & 0x3F,
        "saturated": (word >> 45) & 1,
        "ht": (word >> 46) & 1,
    }


def jet_sums_fields(first, second):
    return {
        "ht": first & 0xFFFFF,
        "mht": (first >> 20) & 0xFFFFF,
        "mht_phi": _signed((first >> 40) & 0x7FF, 11),
        "ht_jets": (first >> 51) & 0x1F,
        "mhx": _signed(second & 0xFFFF_FFFF, 32),
        "mhy": _signed(second >> 32, 32),
    }


def jet_trailer_fields(word):
    return {
        "unclustered": word & 0xFF,
        "lost_seeds": (word >> 8) & 0xFF,
        "tag": (word >> 24) & 0xFF,
        "crc": word >> 32,
    }


def jet_frame_crc(words):
    data = b"".join(word.to_bytes(8, "little") for word in words[:JET_FRAME_WORDS - 1])
    return zlib.crc32(data + (words[JET_FRAME_WORDS - 1] & 0xFFFF_FFFF).to_bytes(4, "little"))


# Quarter-wave table, rounded half away from zero
QUARTER_WAVE = [math.floor(abs(16384 * math.cos(n * math.pi / 720)) + 0.5) for n in range(361)]


def jet_trig(phi):
    """Cosine and sine of a jet phi in 1/16384."""
    magnitude = abs(phi)
    cosine = QUARTER_WAVE[magnitude] if magnitude <= 360 else -QUARTER_WAVE[720 - magnitude]
    sine = QUARTER_WAVE[abs(360 - magnitude)]
    return cosine, -sine if phi < 0 else sine


def jet_sums_problems(jets, sums):
    """HT, the HT jet count and MHX, MHY from the jet words, and the CORDIC outputs against floating point."""
    problems = []
    ht_jets = [jet for jet in jets if jet["ht"]]
    if sums["ht_jets"] != len(ht_jets):
        problems.append(f"{sums['ht_jets']} HT jets in the sums word, {len(ht_jets)} jet words with the ht bit")
    ht = sum(jet["pt"] for jet in ht_jets)
    if sums["ht"] != ht:
        problems.append(f"HT {sums['ht']}, the HT jets add up to {ht}")

    sx = sum(jet["pt"] * jet_trig(jet["phi"])[0] for jet in ht_jets)
    sy = sum(jet["pt"] * jet_trig(jet["phi"])[1] for jet in ht_jets)
    mhx, mhy = (-sx) >> 6, (-sy) >> 6
    if (sums["mhx"], sums["mhy"]) != (mhx, mhy):
        problems.append(f"MHX, MHY ({sums['mhx']}, {sums['mhy']}), the HT jets give ({mhx}, {mhy})")
    if mhx == 0 and mhy == 0:
        if (sums["mht"], sums["mht_phi"]) != (0, EMPTY_MHT_PHI):
            problems.append(f"MHT {sums['mht']} phi {sums['mht_phi']} for MHX = MHY = 0")
        return problems

    # Twelve CORDIC steps leave well under one unit of error in both outputs
    magnitude = math.hypot(sums["mhx"], sums["mhy"]) / 256
    if abs(sums["mht"] - min(magnitude, MHT_MAX)) > 1 + magnitude / 1024:
        problems.append(f"MHT {sums['mht']}, |(MHX, MHY)| / 256 is {magnitude:.2f}")
    if magnitude >= 16:
        angle = math.atan2(sums["mhy"], sums["mhx"]) * 720 / math.pi
        error = (sums["mht_phi"] - angle + 720) % 1440 - 720
        if abs(error) > 2:
            problems.append(f"MHT phi {sums['mht_phi']}, atan2 gives {angle:.2f}")
    return problems


def jet_frame_problems(words):
    """Spec rules every jet frame must meet on its own, without the model."""
    if len(words) != JET_FRAME_WORDS:
        return [f"jet frame of {len(words)} words"]
    problems = []
    header = jet_header_fields(words[0])
    trailer = jet_trailer_fields(words[-1])

    # HEADER AND TRAILER
    if header["tag"] != JET.header_tag:
        problems.append(f"header tag 0x{header['tag']:02x}")
    if words[0] & (0xF << 12 | 0x3 << 21 | 1 << 31):
        problems.append("header reserved bits set")
    if trailer["tag"] != JET.trailer_tag:
        problems.append(f"trailer tag 0x{trailer['tag']:02x}")
    if words[-1] & (0xFF << 16):
        problems.append("trailer reserved bits set")
    if words[17] >> 56:
        problems.append("sums word 0 reserved bits set")
    crc = jet_frame_crc(words)
    if trailer["crc"] != crc:
        problems.append(f"CRC 0x{trailer['crc']:08x}, computed 0x{crc:08x}")

    # JET WORDS
    count = header["jets"]
    if count > JET_SLOTS:
        problems.append(f"jet count {count} > {JET_SLOTS}")
        count = JET_SLOTS
    jets = []
    for index, word in enumerate(words[1:1 + JET_SLOTS]):
        if index >= count:
            if word:
                problems.append(f"idle jet slot {index + 1} is 0x{word:016x}")
            continue
        fields = jet_word_fields(word)
        jets.append(fields)
        if word >> 47:
            problems.append(f"jet slot {index + 1} reserved bits set")
        if not 1 <= fields["count"] <= SLOTS:
            problems.append(f"jet slot {index + 1} count {fields['count']}")
        if not -720 <= fields["phi"] < 720:
            problems.append(f"jet slot {index + 1} phi {fields['phi']} outside [-720, 720)")
        if fields["saturated"] and fields["pt"] != JET_PT_MAX:
            problems.append(f"jet slot {index + 1} saturated with pt {fields['pt']}")

    # CONSERVATION
    constituents = sum(jet["count"] for jet in jets)
    if constituents + trailer["unclustered"] != header["emitted"]:
        problems.append(f"jet constituents {constituents} + unclustered {trailer['unclustered']} != "
                        f"PUPPI emitted {header['emitted']}")
    if header["emitted"] > SLOTS:
        problems.append(f"PUPPI emitted {header['emitted']} > {SLOTS}")
    if header["lost_seed"] != int(trailer["lost_seeds"] > 0):
        problems.append(f"lost-seed flag {header['lost_seed']} with {trailer['lost_seeds']} lost seeds")
    if trailer["lost_seeds"] > trailer["unclustered"]:
        problems.append(f"{trailer['lost_seeds']} lost seeds but {trailer['unclustered']} unclustered")
    if trailer["lost_seeds"] and count != JET_SLOTS:
        problems.append(f"{trailer['lost_seeds']} lost seeds with only {count} jets")

    # SUMS
    sums = jet_sums_fields(words[17], words[18])
    if not -720 <= sums["mht_phi"] < 720:
        problems.append(f"MHT phi {sums['mht_phi']} outside [-720, 720)")
    problems += jet_sums_problems(jets, sums)
    return problems


# TAU FRAME FIELDS

def tau_header_fields(word):
    return {
        "bx": word & 0xFFF,
        "taus": (word >> 12) & 0xF,
        "isolated": (word >> 16) & 0xF,
        "lost_seed": (word >> 23) & 1,
        "emitted": (word >> 24) & 0x7F,
        "flags": (word >> 32) & 0xFFFFF,
        "vertex_missing": (word >> 52) & 1,
        "dropped": (word >> 53) & 1,
        "tag": word >> 56,
    }


def tau_word_fields(word):
    return {
        "pt": word & 0xFFFF,
        "eta": _signed((word >> 16) & 0xFFF, 12),
        "phi": _signed((word >> 28) & 0x7FF, 11),
        "prongs": (word >> 39) & 0x7,
        "charge": _signed((word >> 42) & 0x7, 3),
        "strips": (word >> 45) & 0x7,
        "mode": (word >> 48) & 0x3,
        "isolated": (word >> 50) & 1,
        "iso": word >> 51,
    }


def tau_trailer_fields(word):
    return {
        "lost_seeds": word & 0xFF,
        "tag": (word >> 24) & 0xFF,
        "crc": word >> 32,
    }


def tau_frame_crc(words):
    data = b"".join(word.to_bytes(8, "little") for word in words[:TAU_FRAME_WORDS - 1])
    return zlib.crc32(data + (words[TAU_FRAME_WORDS - 1] & 0xFFFF_FFFF).to_bytes(4, "little"))


def tau_mode(prongs, strips):
    """Decay mode from the prong and strip counts, which give the same mode saturated at 7 as exact."""
    if prongs == 1:
        return TAU_MODES["one prong with strip"] if strips else TAU_MODES["one prong"]
    return TAU_MODES["three prongs"] if prongs == 3 else TAU_MODES["other"]


def tau_dr2(first, second):
    """dR squared between two (eta, phi) points, as the jet and the tau stage compute it."""
    deta = max(-256, min(256, first[0] - second[0]))
    dphi = max(-256, min(256, _wrap(first[1] - second[1])))
    return deta * deta + dphi * dphi


def tau_frame_problems(words):
    """Spec rules every tau frame must meet on its own, without the model or the settings."""
    if len(words) != TAU_FRAME_WORDS:
        return [f"tau frame of {len(words)} words"]
    problems = []
    header = tau_header_fields(words[0])
    trailer = tau_trailer_fields(words[-1])

    # HEADER AND TRAILER
    if header["tag"] != TAU.header_tag:
        problems.append(f"header tag 0x{header['tag']:02x}")
    if words[0] & (0x7 << 20 | 1 << 31):
        problems.append("header reserved bits set")
    if trailer["tag"] != TAU.trailer_tag:
        problems.append(f"trailer tag 0x{trailer['tag']:02x}")
    if words[-1] & (0xFFFF << 8):
        problems.append("trailer reserved bits set")
    crc = tau_frame_crc(words)
    if trailer["crc"] != crc:
        problems.append(f"CRC 0x{trailer['crc']:08x}, computed 0x{crc:08x}")

    # TAU WORDS
    count = header["taus"]
    if count > TAU_SLOTS:
        problems.append(f"tau count {count} > {TAU_SLOTS}")
        count = TAU_SLOTS
    taus = []
    for index, word in enumerate(words[1:1 + TAU_SLOTS]):
        if index >= count:
            if word:
                problems.append(f"idle tau slot {index + 1} is 0x{word:016x}")
            continue
        fields = tau_word_fields(word)
        taus.append(fields)
        if not fields["prongs"]:
            problems.append(f"tau slot {index + 1} has no prong")
        if not -720 <= fields["phi"] < 720:
            problems.append(f"tau slot {index + 1} phi {fields['phi']} outside [-720, 720)")
        if fields["mode"] != tau_mode(fields["prongs"], fields["strips"]):
            problems.append(f"tau slot {index + 1} mode {fields['mode']} with {fields['prongs']} prongs and "
                            f"{fields['strips']} strips")

        # Below every saturation and clamp the charge is a sum of prongs of charge one
        prongs, charge = fields["prongs"], fields["charge"]
        if prongs < 7 and -4 < charge < 3 and (abs(charge) > prongs or (prongs - charge) % 2):
            problems.append(f"tau slot {index + 1} charge {charge} from {prongs} prongs")

    # COUNTS
    isolated = sum(tau["isolated"] for tau in taus)
    if header["isolated"] != isolated:
        problems.append(f"isolated count {header['isolated']}, {isolated} tau words isolated")
    if header["lost_seed"] != int(trailer["lost_seeds"] > 0):
        problems.append(f"lost-seed flag {header['lost_seed']} with {trailer['lost_seeds']} lost seeds")
    if trailer["lost_seeds"] and count != TAU_SLOTS:
        problems.append(f"{trailer['lost_seeds']} lost seeds with only {count} taus")
    if header["emitted"] > SLOTS:
        problems.append(f"PUPPI emitted {header['emitted']} > {SLOTS}")
    members = sum(tau["prongs"] + tau["strips"] for tau in taus)
    if members > header["emitted"]:
        problems.append(f"{members} signal members in the taus, PUPPI emitted {header['emitted']}")
    positions = [(tau["eta"], tau["phi"]) for tau in taus]
    if len(set(positions)) != len(positions):
        problems.append("two taus share a seed position")
    return problems


def tau_config_problems(words, config):
    """Rules of a tau frame that need the event's tau settings: seed threshold, seed spacing and isolation."""
    problems = []
    count = min(tau_header_fields(words[0])["taus"], TAU_SLOTS)
    taus = [tau_word_fields(word) for word in words[1:1 + count]]
    threshold, signal, rel_iso = (config[name] for name in TAU_CONFIG_FIELDS)
    for index, tau in enumerate(taus):
        if tau["pt"] < threshold:
            problems.append(f"tau slot {index + 1} pt {tau['pt']} below the seed threshold {threshold}")
        isolated = tau["iso"] * 256 <= tau["pt"] * rel_iso
        if tau["isolated"] != int(isolated):
            problems.append(f"tau slot {index + 1} (pt {tau['pt']}, iso {tau['iso']}) has isolated bit "
                            f"{tau['isolated']} at rel_iso {rel_iso}")
        for earlier, other in enumerate(taus[:index]):
            if tau_dr2((tau["eta"], tau["phi"]), (other["eta"], other["phi"])) <= signal:
                problems.append(f"tau slot {index + 1} seeded in the signal cone of tau slot {earlier + 1}")
    return problems


def lane_frame_problems(words, lane):
    if lane is JET:
        return jet_frame_problems(words)
    if lane is TAU:
        return tau_frame_problems(words)
    return frame_problems(words, lane)


# SEGMENT CHECKS

def check_segment(segment, result, final, lane_ready, errors, lane=OUT):
    """Check one lane of a segment against the model and the rules of a frame.

    lane_ready says that the lane was always ready, so that the model ran
    with nominal transfers and the latency and cadence can be checked.
    """
    name = lane.label
    frames, partial = split_frames(lane.transfers(segment), errors, final, lane.frame_words)
    observed = [[data for _, data in frame] for frame in frames]

    for number, words in enumerate(observed):
        for problem in lane_frame_problems(words, lane):
            errors(f"{name} {number} (cycle {frames[number][0][0]}): {problem}")

    # BIT-EXACT AGAINST THE MODEL
    expected = [list(words) for words in lane.model_frames(result)]
    if final and len(observed) != len(expected):
        errors(f"{len(observed)} {name}s observed, model writes {len(expected)}")
    if not final and len(observed) > len(expected):
        errors(f"{len(observed)} {name}s observed before reset, model writes only {len(expected)}")
    for number, (got, want) in enumerate(zip(observed, expected)):
        if got != want:
            bad = [index for index in range(lane.frame_words) if index >= len(got) or got[index] != want[index]]
            index = bad[0]
            seen = f"0x{got[index]:016x}" if index < len(got) else "missing"
            errors(f"{name} {number} differs from the model in {len(bad)} word(s), first word {index}: "
                   f"{seen}, model 0x{want[index]:016x}")
    if partial and len(expected) > len(observed):
        want = expected[len(observed)]
        if [data for _, data in partial] != want[:len(partial)]:
            errors(f"partial {name} cut by reset differs from the model")

    written = [event for event in result.events if lane.words(event) is not None]
    if [list(lane.words(event)) for event in written] != expected:
        errors(f"model {name}s and model events disagree")
    if lane in CANDIDATE_LANES:
        for event in written:
            for problem in model_index_problems(event, lane):
                errors(f"model event at phase 0 {event.phase0}, {name}: {problem}")

    # LATENCY AND CADENCE
    latencies, gaps = [], []
    if lane_ready:
        for number, (frame, event) in enumerate(zip(frames, written)):
            cycles = [cycle for cycle, _ in frame]
            if cycles != list(range(cycles[0], cycles[0] + len(cycles))):
                errors(f"{name} {number} words not on consecutive cycles with the lane ready")
            latency = cycles[0] - event.phase0
            latencies.append(latency)
            if cycles[0] != lane.header_cycle(event) or latency != lane.latency:
                errors(f"{name} {number} header at cycle {cycles[0]}, expected {lane.header_cycle(event)} "
                       f"(phase 0 at {event.phase0}, latency {lane.latency})")
        if len(set(latencies)) > 1:
            errors(f"{name} latency varies between events: {sorted(set(latencies))}")
        if latencies and lane.latency_limit is not None and max(latencies) > lane.latency_limit:
            errors(f"{name} latency {max(latencies)} above the limit of {lane.latency_limit}")
        starts = [frame[0][0] for frame in frames]
        gaps = [b - a for a, b in zip(starts, starts[1:])]
        if gaps and min(gaps) < EVENT_CYCLES:
            errors(f"two {name}s {min(gaps)} cycles apart")

    cadence = Counter(gaps).most_common(1)[0][0] if gaps else None
    latency = latencies[0] if len(set(latencies)) == 1 else (sorted(set(latencies)) or None)
    return {
        "events": len(result.events),
        "frames": len(observed),
        "dropped": sum(1 for event in result.events if lane.dropped(event)),
        "latency": latency,
        "cadence": cadence,
        "out_stalls": lane.stalls(segment),
        "lock_lost": result.counters.get("LOCK_LOST", 0),
    }


def paired_frames(segment, result, lane):
    """Observed frames of the lane by the phase 0 of the model event written in the same place."""
    problems = []
    frames, _ = split_frames(lane.transfers(segment), problems.append, False, lane.frame_words)
    written = [event for event in result.events if lane.words(event) is not None]
    return {event.phase0: (event, [data for _, data in frame]) for event, frame in zip(written, frames)}


def pup_word_problems(word, config):
    """The PUPPI selection, checked on one emitted word of the PUPPI lane."""
    pt, pid = word & 0x3FFF, (word >> 37) & 7
    problems = []
    if pt < config[PUP_THRESHOLD[pid]]:
        problems.append(f"pt {pt} below {PUP_THRESHOLD[pid]} {config[PUP_THRESHOLD[pid]]}")
    if pid >= 2:
        if not (word >> 62) & 1:
            problems.append("charged candidate not from the PV")
        return problems

    # The weight field holds min(255, w), so 255 stands for 255 and 256
    weight, threshold = (word >> 40) & 0xFF, config["pup_weight_threshold"]
    if weight < min(threshold, 255) or threshold > 256:
        problems.append(f"neutral weight field {weight} against pup_weight_threshold {threshold}")
    return problems


def check_pairing(segment, result, errors):
    """Header fields shared by the frames of an event, and the PUPPI selection on every PUPPI word."""
    main = paired_frames(segment, result, OUT)
    pup = paired_frames(segment, result, PUP)
    for phase0, (event, words) in pup.items():
        emitted = min(header_fields(words[0])["emitted"], SLOTS)
        for slot, word in enumerate(words[1:1 + emitted]):
            for problem in pup_word_problems(word, event.config):
                errors(f"PUPPI frame of phase 0 {phase0}, slot {slot + 1}: {problem}")
        if phase0 in main:
            header, other = words[0], main[phase0][1][0]
            if header & SHARED_HEADER != other & SHARED_HEADER:
                errors(f"PUPPI header 0x{header:016x} and main header 0x{other:016x} of phase 0 {phase0} "
                       "differ in crossing, built count or flags")

    # The jet and tau headers take their fields from the PUPPI frame, or from the main frame when the PUPPI frame
    # was dropped
    for lane in (JET, TAU):
        name = lane.label.split()[0]
        for phase0, (event, words) in paired_frames(segment, result, lane).items():
            header = words[0]
            if phase0 in pup:
                other, mask, label = pup[phase0][1][0], JET_SHARED_HEADER, "PUPPI"
            elif phase0 in main:
                other, mask, label = main[phase0][1][0], JET_SHARED_HEADER & SHARED_HEADER, "main"
            else:
                continue
            if header & mask != other & mask:
                errors(f"{name} header 0x{header:016x} and {label} header 0x{other:016x} of phase 0 {phase0} "
                       "differ in crossing, PUPPI emitted count or flags")

    # The tau words against the settings their event ran with
    for phase0, (event, words) in paired_frames(segment, result, TAU).items():
        for problem in tau_config_problems(words, event.config):
            errors(f"tau frame of phase 0 {phase0}: {problem}")


def check_jet_textbook(segment, result, errors):
    """Every event's jets against the textbook loop, on the observed PUPPI slots where the lane carried them.

    An observed jet frame is checked on its own words. An event whose jet
    frame was dropped or not decided is checked on the model's jets, so the
    loop runs on every event of the segment.
    """
    try:
        from gpf_model import textbook
    except ImportError as error:
        errors(f"textbook jet check cannot run: {error}")
        return 0
    pup = paired_frames(segment, result, PUP)
    jets = paired_frames(segment, result, JET)
    checked = 0
    for event in result.events:
        if event.phase0 in jets:
            words = jets[event.phase0][1]
            if event.phase0 in pup:
                pup_words = pup[event.phase0][1]
                slots, emitted = pup_words[1:1 + SLOTS], min(header_fields(pup_words[0])["emitted"], SLOTS)
            else:
                slots, emitted = event.pup_emitted_words, event.pup_emitted
            problems = textbook.check_jet_frame(words, slots, emitted, event.config)
            where = "jet frame"
        else:
            problems = textbook.check_jets_against_textbook(event)
            where = "model jets"
        checked += 1
        for problem in problems:
            errors(f"{where} of phase 0 {event.phase0} against the textbook loop: {problem}")
    return checked


def check_tau_textbook(segment, result, errors):
    """Every event's taus against the independent NumPy loop, as check_jet_textbook does for the jets.

    An observed tau frame is checked on its own words, over the observed
    PUPPI slots and against the observed PUPPI header where the PUPPI frame
    was written, else over the model's slots. An event whose tau frame was
    dropped or not decided is checked on the frame the model builds from its
    taus, so the loop runs on every event of the segment.
    """
    try:
        from gpf_model import tau_textbook
        from gpf_model.taus import build_tau_frame
    except ImportError as error:
        errors(f"textbook tau check cannot run: {error}")
        return 0
    pup = paired_frames(segment, result, PUP)
    taus = paired_frames(segment, result, TAU)
    checked = 0
    for event in result.events:
        if event.phase0 in pup:
            pup_words = pup[event.phase0][1]
            slots, emitted = pup_words[1:1 + SLOTS], min(header_fields(pup_words[0])["emitted"], SLOTS)
            pup_header = pup_words[0]
        else:
            slots, emitted, pup_header = event.pup_emitted_words, event.pup_emitted, None
        if event.phase0 in taus:
            words, where = taus[event.phase0][1], "tau frame"
        else:
            words = build_tau_frame(event.bx, event.tau, event.pup_emitted, event.flags, event.vtx_missing, False,
                                    event.halo_flags)
            where = "model taus"
        settings = tau_textbook.settings_of(event.config)
        checked += 1
        for problem in tau_textbook.check_tau_frame(words, slots, emitted, settings, pup_header):
            errors(f"{where} of phase 0 {event.phase0} against the textbook loop: {problem}")
    return checked


def check_lanes(segment, result, final, out_ready, pup_ready, errors, jet_ready=True, tau_ready=True):
    """Every lane against the model and each other.

    The report is the main lane's, with the PUPPI lane's figures under pup_,
    the jet lane's under jet_ and the tau lane's under tau_.
    """
    report = check_segment(segment, result, final, out_ready, errors, OUT)
    pup_report = check_segment(segment, result, final, pup_ready, errors, PUP)
    jet_report = check_segment(segment, result, final, jet_ready, errors, JET)
    tau_report = check_segment(segment, result, final, tau_ready, errors, TAU)
    check_pairing(segment, result, errors)
    report["textbook_events"] = check_jet_textbook(segment, result, errors)
    report["tau_textbook_events"] = check_tau_textbook(segment, result, errors)
    for prefix, lane_report in (("pup", pup_report), ("jet", jet_report), ("tau", tau_report)):
        for key in ("frames", "dropped", "latency", "cadence"):
            report[f"{prefix}_{key}"] = lane_report[key]
        report[f"{prefix}_stalls"] = lane_report["out_stalls"]
    return report


def check_apb(segment, result, errors):
    """Every access answered as the model predicts, where it can predict."""
    responses = getattr(result, "apb_responses", None)
    if responses is None or len(responses) != len(segment.apb):
        errors(f"model answers {len(responses or [])} accesses, {len(segment.apb)} observed")
        return
    for access, expected in zip(segment.apb, responses):
        if expected is None:
            continue
        cycle, write, addr, _, _, prdata, pslverr = access
        # check_histograms compares these with the frozen bank named in its message
        if is_hist_address(addr):
            continue
        want_data, want_error = expected
        kind = "write" if write else "read"
        if want_error is not None and bool(pslverr) != bool(want_error):
            errors(f"{kind} of 0x{addr:03x} at cycle {cycle} answered pslverr {int(pslverr)}, model {want_error}")
        if not write and want_data is not None and prdata != want_data:
            errors(f"read of 0x{addr:03x} at cycle {cycle} returned 0x{prdata:08x}, model 0x{want_data:08x}")


# EXCHANGE

def halo_beats(beats, first, last):
    """Beats of one exchange group that are not all zero, by cycle, within first..last."""
    by_cycle = {}
    for beat in beats:
        cycle, active, bx, lanes = beat if isinstance(beat, tuple) else (beat.cycle, beat.active, beat.bx, beat.lanes)
        lanes = tuple(lanes)
        if first <= cycle <= last and (active or bx or any(word is not None for word in lanes)):
            by_cycle[cycle] = (bool(active), bx, lanes)
    return by_cycle


def halo_runs(by_cycle):
    """(first cycle, length, crossing numbers) of every run of the active bit."""
    runs = []
    for cycle in sorted(cycle for cycle, beat in by_cycle.items() if beat[0]):
        if runs and runs[-1][0] + runs[-1][1] == cycle:
            runs[-1][1] += 1
            runs[-1][2].add(by_cycle[cycle][1])
        else:
            runs.append([cycle, 1, {by_cycle[cycle][1]}])
    return runs


def describe_halo(beat):
    if beat is None:
        return "all zero"
    active, bx, lanes = beat
    words = ", ".join("-" if word is None else f"0x{word:016x}" for word in lanes)
    return f"active {int(active)} bx {bx} lanes [{words}]"


def check_halo(segment, result, errors):
    """The output group against the model's halo_out, its runs, and the exchange flags of every lane's frames."""
    model = getattr(result, "halo_out", None)
    if model is None:
        errors("model gives no halo_out")
        return
    first, last = segment.ready_cycle, segment.end_cycle
    early = [beat[0] for beat in segment.halo_out if beat[0] < first]
    if early:
        errors(f"halo output group not zero before the first ready cycle, at cycle {early[0]}")

    # BIT-EXACT AGAINST THE MODEL
    observed, expected = halo_beats(segment.halo_out, first, last), halo_beats(model, first, last)
    differing = sorted(cycle for cycle in set(observed) | set(expected) if observed.get(cycle) != expected.get(cycle))
    if differing:
        cycle = differing[0]
        errors(f"halo output group differs from the model in {len(differing)} cycle(s), first at cycle {cycle}: "
               f"{describe_halo(observed.get(cycle))}, model {describe_halo(expected.get(cycle))}")

    # RUNS OF THE ACTIVE BIT
    for start, length, crossings in halo_runs(observed):
        if len(crossings) != 1:
            errors(f"halo_bx_o changes within the active run from cycle {start}")
        if length != HALO_ACTIVE_CYCLES and start + length - 1 < last:
            errors(f"halo_active_o high for {length} cycles from cycle {start}")

    # FLAGS IN EVERY LANE
    for lane in LANES:
        for phase0, (event, words) in paired_frames(segment, result, lane).items():
            flags = getattr(event, "halo_flags", None)
            if flags is None:
                errors(f"model event at phase 0 {phase0} has no halo_flags")
                return
            for side, bit in HALO_FLAG_BITS.items():
                if (words[0] >> bit) & 1 != int(bool(flags[side])):
                    errors(f"{lane.label} of phase 0 {phase0}: {side} exchange flag {(words[0] >> bit) & 1}, "
                           f"model event {int(bool(flags[side]))}")


def check_counters(readback, result, errors):
    for name in COUNTERS:
        if name not in result.counters:
            errors(f"model has no counter {name}")
        elif name in getattr(result, "unsettled", ()):
            errors(f"model cannot settle counter {name} at the end of the run")
        elif readback[name] != result.counters[name]:
            errors(f"counter {name} reads {readback[name]}, model {result.counters[name]}")


# CANDIDATE CLASSES

CLASS_IDS = {"neutral hadron": (0,), "photon": (1,), "hadron": (2, 3), "electron": (4, 5), "muon": (6, 7)}


def emitted_ids(words):
    """Particle ids of the emitted slots of one frame, in slot order."""
    emitted = min(header_fields(words[0])["emitted"], SLOTS)
    return [candidate_keys(word)[1] for word in words[1:1 + emitted]]


def class_of(pid):
    return next(name for name, ids in CLASS_IDS.items() if pid in ids)


def observed_frames(segment, lane=OUT):
    """Complete frames carried by the lane (OUT, PUP, JET or TAU) in one segment, as word lists."""
    problems = []
    frames, _ = split_frames(lane.transfers(segment), problems.append, False, lane.frame_words)
    return [[data for _, data in frame] for frame in frames]


def frames_by_bx(segment, lane=OUT):
    """Observed frames of the lane by crossing number, the later frame where a number repeats."""
    return {words[0] & 0xFFF: words for words in observed_frames(segment, lane)}


# HISTOGRAMS

READOUT_ADDRESSES = ([REG["HIST_STATUS"], REG["HIST_EVENTS"]]
                     + [hist_window(histogram, bin_index) for histogram in range(HISTOGRAMS)
                        for bin_index in range(HIST_BINS)])
COUNT_MAX = 0xFFFFFFFF


@dataclass
class HistogramReadout:
    """HIST_STATUS, HIST_EVENTS and the 256 window words of one readout, read in that order.

    bins[h][b] is bin b of histogram h. cycles holds the first cycle of the
    access phase of every read, in read order (status, events, then h = 0,
    b = 0 upward), or is empty before the monitor has logged them.
    """

    status: int
    events: int
    bins: list
    cycles: list

    @property
    def pending(self):
        return self.status & HIST_PENDING

    @property
    def widths(self):
        return tuple((self.status >> (16 + 2 * histogram)) & 0x3 for histogram in range(HISTOGRAMS))


def find_readouts(segment):
    """Every run of reads in the segment's APB log that follows READOUT_ADDRESSES exactly."""
    readouts = []
    accesses = segment.apb
    count = len(READOUT_ADDRESSES)
    index = 0
    while index + count <= len(accesses):
        run = accesses[index:index + count]
        if all(not access[1] and access[2] & 0xFFC == address for access, address in zip(run, READOUT_ADDRESSES)):
            values = [access[5] for access in run]
            bins = [values[2 + HIST_BINS * histogram:2 + HIST_BINS * (histogram + 1)] for histogram in range(HISTOGRAMS)]
            readouts.append(HistogramReadout(values[0], values[1], bins, [access[0] for access in run]))
            index += count
        else:
            index += 1
    return readouts


def readout_problems(readout):
    """Bins of each histogram against the event count, which must agree while nothing has saturated."""
    problems = []
    if readout.events == COUNT_MAX:
        return problems
    for histogram, row in enumerate(readout.bins):
        if COUNT_MAX in row:
            continue
        if sum(row) != readout.events:
            problems.append(f"histogram {histogram} ({HIST_NAMES[histogram]}) bins sum to {sum(row)}, "
                            f"HIST_EVENTS reads {readout.events}")
    return problems


def hist_label(address):
    position = window_position(address)
    if position is not None:
        histogram, bin_index = position
        return f"HIST_WINDOW histogram {histogram} ({HIST_NAMES[histogram]}) bin {bin_index}"
    names = {REG[name]: name for name in ("HIST_CTRL", "HIST_WIDTHS", "HIST_STATUS", "HIST_EVENTS")}
    return names.get(address & 0xFFC, f"0x{address:03x}")


def describe_frozen(histograms, cycle):
    """Which bank the model has frozen in a cycle, and how it got there."""
    bank = histograms.bank_at(cycle)
    swap = histograms.swap_before(cycle)
    origin = "since reset" if swap is None else f"by the swap in cycle {swap.cycle} (SWAP written in {swap.request})"
    counted = f", events at phase 0 {bank.phase0s[0]} to {bank.phase0s[-1]}" if bank.phase0s else ""
    return f"{bank.describe()} frozen {origin}{counted}"


def check_histograms(segment, result, errors, limit=10, readout_from=None):
    """Every histogram access against the model's frozen bank, and every readout's bins against its event count.

    With readout_from, a full readout must start at or after that cycle and
    lie wholly within one frozen bank. Returns how many histogram reads and
    readouts were checked, and the readouts whose bin sums could not be
    checked because the model puts a swap between their first and last read.
    """
    report = {"reads": 0, "readouts": 0, "straddled": 0}
    histograms = getattr(result, "histograms", None)
    if histograms is None:
        errors("model gives no histograms")
        return report
    responses = result.apb_responses
    if len(responses) != len(segment.apb):
        errors(f"model answers {len(responses)} accesses, {len(segment.apb)} observed")
        return report

    # EVERY ACCESS
    mismatches = []
    for access, expected in zip(segment.apb, responses):
        cycle, write, address, _, _, prdata, pslverr = access
        if not is_hist_address(address):
            continue
        want_error = expected[1] if expected else None
        if want_error is not None and bool(pslverr) != bool(want_error):
            mismatches.append(f"{'write' if write else 'read'} of {hist_label(address)} at cycle {cycle} answered "
                              f"pslverr {int(pslverr)}, model {int(want_error)}")
        if write:
            continue
        report["reads"] += 1
        want = histograms.read(address, cycle)
        if prdata != want:
            mismatches.append(f"{hist_label(address)} read at cycle {cycle} returned 0x{prdata:08x} ({prdata}), "
                              f"model 0x{want:08x} ({want}) from {describe_frozen(histograms, cycle)}")
    for message in mismatches[:limit]:
        errors(message)
    if len(mismatches) > limit:
        errors(f"{len(mismatches) - limit} more histogram accesses differ from the model")

    # BIN SUMS
    closing = None
    for readout in find_readouts(segment):
        report["readouts"] += 1
        if readout_from is not None and readout.cycles[0] >= readout_from:
            closing = readout
        if histograms.bank_at(readout.cycles[0]) is not histograms.bank_at(readout.cycles[-1]):
            report["straddled"] += 1
            continue
        for problem in readout_problems(readout):
            errors(f"readout from cycle {readout.cycles[0]}: {problem}")

    # CLOSING READOUT
    if readout_from is not None:
        if closing is None:
            errors(f"no full readout of the frozen bank from cycle {readout_from} on, "
                   f"{len(READOUT_ADDRESSES)} reads in a row expected")
        elif histograms.bank_at(closing.cycles[0]) is not histograms.bank_at(closing.cycles[-1]):
            errors(f"the closing readout spans a swap (cycles {closing.cycles[0]} to {closing.cycles[-1]}), "
                   "so its bins cannot be summed")
    return report


def every_event_frozen(readout, started, at_least=0):
    """The closing readout of a run swapped once after its last update, which must hold every started event."""
    if readout is None:
        return ["no closing readout of the frozen bank"]
    problems = []
    if readout.pending:
        problems.append(f"HIST_STATUS reads 0x{readout.status:08x} with PENDING set at the closing readout")
    if started is None or readout.events != started or started < at_least:
        problems.append(f"the frozen bank holds {readout.events} events, EVENTS reads {started}, "
                        f"at least {at_least} expected")
    return problems


def check_wait_states(segment, result, errors):
    """Wait states of every access: two for a window read, none for any other access."""
    observed = getattr(segment, "apb_waits", None)
    expected = getattr(result, "apb_waits", None)
    if observed is None or expected is None or len(observed) != len(segment.apb) or len(expected) != len(observed):
        errors("wait states not logged for every access or not given by the model")
        return
    for access, seen, want in zip(segment.apb, observed, expected):
        if seen != want:
            kind = "write" if access[1] else "read"
            errors(f"{kind} of 0x{access[2]:03x} at cycle {access[0]} had {seen} wait state(s), model {want}")


def swap_writes(segment):
    """Access cycles of the SWAP writes in a segment's APB log."""
    return [access[0] for access in segment.apb
            if access[1] and access[2] & 0xFFC == REG["HIST_CTRL"] and access[3] & HIST_SWAP and access[4] & 1]
