import zlib
from collections import Counter
from dataclasses import dataclass

import numpy as np

from .registers import COUNTERS

FRAME_WORDS = 48
SLOTS = 46
HEADER_TAG = 0xA5
TRAILER_TAG = 0x5A
LATENCY_LIMIT = 320


@dataclass(frozen=True)
class Lane:
    """One output lane: its port prefix, tags, and where its results sit.

    The segment keeps the lane's transfers in the attribute named like the
    prefix (segment.out, segment.pup) and its stalled cycles in
    <prefix>_stalls. The model keeps the lane's frames in result.frames or
    result.pup_frames and, per event, words, emitted and dropped with the
    field prefix in front (event.pup_words, event.pup_dropped).
    """

    prefix: str
    label: str
    header_tag: int
    trailer_tag: int
    field_prefix: str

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


OUT = Lane("out", "frame", HEADER_TAG, TRAILER_TAG, "")
PUP = Lane("pup", "PUPPI frame", 0xC3, 0x3C, "pup_")
LANES = (OUT, PUP)

# Header fields that the PUPPI frame shares with the main frame of the event
SHARED_HEADER = 0xFFF | 0x7F << 16 | 0xFFFFF << 32 | 1 << 52 | 0x3 << 54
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


def split_frames(transfers, errors, final):
    """Group lane transfers into frames at tlast."""
    frames, current = [], []
    for cycle, data, last in transfers:
        current.append((cycle, data))
        if last:
            if len(current) != FRAME_WORDS:
                errors(f"tlast on word {len(current) - 1} of a frame at cycle {cycle}")
            frames.append(current)
            current = []
        elif len(current) == FRAME_WORDS:
            errors(f"no tlast on word 47 at cycle {cycle}")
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


# SEGMENT CHECKS

def check_segment(segment, result, final, lane_ready, errors, lane=OUT):
    """Check one lane of a segment against the model and the rules of a frame.

    lane_ready says that the lane was always ready, so that the model ran
    with nominal transfers and the latency and cadence can be checked.
    """
    name = lane.label
    frames, partial = split_frames(lane.transfers(segment), errors, final)
    observed = [[data for _, data in frame] for frame in frames]

    for number, words in enumerate(observed):
        for problem in frame_problems(words, lane):
            errors(f"{name} {number} (cycle {frames[number][0][0]}): {problem}")

    # BIT-EXACT AGAINST THE MODEL
    expected = [list(words) for words in lane.model_frames(result)]
    if final and len(observed) != len(expected):
        errors(f"{len(observed)} {name}s observed, model writes {len(expected)}")
    if not final and len(observed) > len(expected):
        errors(f"{len(observed)} {name}s observed before reset, model writes only {len(expected)}")
    for number, (got, want) in enumerate(zip(observed, expected)):
        if got != want:
            bad = [index for index in range(FRAME_WORDS) if index >= len(got) or got[index] != want[index]]
            index = bad[0]
            errors(f"{name} {number} differs from the model in {len(bad)} word(s), first word {index}: "
                   f"0x{got[index]:016x}, model 0x{want[index]:016x}")
    if partial and len(expected) > len(observed):
        want = expected[len(observed)]
        if [data for _, data in partial] != want[:len(partial)]:
            errors(f"partial {name} cut by reset differs from the model")

    written = [event for event in result.events if lane.words(event) is not None]
    if [list(lane.words(event)) for event in written] != expected:
        errors(f"model {name}s and model events disagree")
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
            if cycles[0] != event.header_cycle:
                errors(f"{name} {number} header at cycle {cycles[0]}, expected {event.header_cycle} "
                       f"(phase 0 at {event.phase0})")
        if len(set(latencies)) > 1:
            errors(f"{name} latency varies between events: {sorted(set(latencies))}")
        if latencies and max(latencies) > LATENCY_LIMIT:
            errors(f"{name} latency {max(latencies)} above the limit of {LATENCY_LIMIT}")
        starts = [frame[0][0] for frame in frames]
        gaps = [b - a for a, b in zip(starts, starts[1:])]
        if gaps and min(gaps) < FRAME_WORDS:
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
    frames, _ = split_frames(lane.transfers(segment), problems.append, final=False)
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
    """Header fields shared by the two frames of an event, and the PUPPI selection on every PUPPI word."""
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


def check_lanes(segment, result, final, out_ready, pup_ready, errors):
    """Both lanes against the model and each other, with the main lane's report and the PUPPI lane's under pup_."""
    report = check_segment(segment, result, final, out_ready, errors, OUT)
    pup_report = check_segment(segment, result, final, pup_ready, errors, PUP)
    check_pairing(segment, result, errors)
    for key in ("frames", "dropped", "latency", "cadence"):
        report[f"pup_{key}"] = pup_report[key]
    report["pup_stalls"] = pup_report["out_stalls"]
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
    """The output group against the model's halo_out, its runs, and the exchange flags of both lanes' frames."""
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

    # FLAGS IN BOTH LANES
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
    """Complete frames carried by the lane (OUT or PUP) in one segment, as word lists."""
    problems = []
    frames, _ = split_frames(lane.transfers(segment), problems.append, final=False)
    return [[data for _, data in frame] for frame in frames]


def frames_by_bx(segment, lane=OUT):
    """Observed frames of the lane by crossing number, the later frame where a number repeats."""
    return {words[0] & 0xFFF: words for words in observed_frames(segment, lane)}
