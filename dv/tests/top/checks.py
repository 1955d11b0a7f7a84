import zlib
from collections import Counter

import numpy as np

from .registers import COUNTERS

FRAME_WORDS = 48
SLOTS = 46
HEADER_TAG = 0xA5
TRAILER_TAG = 0x5A
LATENCY_LIMIT = 320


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


def frame_problems(words):
    """Spec rules every frame must meet on its own, without the model."""
    problems = []
    if len(words) != FRAME_WORDS:
        return [f"frame of {len(words)} words"]
    header = header_fields(words[0])
    trailer = trailer_fields(words[47])

    # HEADER AND TRAILER
    if header["tag"] != HEADER_TAG:
        problems.append(f"header tag 0x{header['tag']:02x}")
    if words[0] & (0xF << 12 | 1 << 23 | 1 << 31 | 0x3 << 54):
        problems.append("header reserved bits set")
    if trailer["tag"] != TRAILER_TAG:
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


def model_index_problems(event):
    """Match the model's emitted words to its built candidates and check the input index breaks ties upward."""
    if event.words is None:
        return []
    by_signature = {}
    for candidate in sorted(event.candidates, key=lambda c: c.index):
        by_signature.setdefault(candidate_signature(candidate, event.config), []).append(candidate.index)
    keys = []
    for word in event.words[1:1 + event.emitted]:
        signature = word_signature(word)
        indices = by_signature.get(signature)
        if not indices:
            return [f"emitted word 0x{word:016x} matches no built candidate"]
        keys.append((-signature[0], signature[1], indices.pop(0)))
    if keys != sorted(keys) or len(set(keys)) != len(keys):
        return ["emitted candidates not in (pt, id, input index) order"]
    return []


# SEGMENT CHECKS

def check_segment(segment, result, final, lane_ready, errors):
    frames, partial = split_frames(segment.out, errors, final)
    observed = [[data for _, data in frame] for frame in frames]

    for number, words in enumerate(observed):
        for problem in frame_problems(words):
            errors(f"frame {number} (cycle {frames[number][0][0]}): {problem}")

    # BIT-EXACT AGAINST THE MODEL
    expected = [list(words) for words in result.frames]
    if final and len(observed) != len(expected):
        errors(f"{len(observed)} frames observed, model writes {len(expected)}")
    if not final and len(observed) > len(expected):
        errors(f"{len(observed)} frames observed before reset, model writes only {len(expected)}")
    for number, (got, want) in enumerate(zip(observed, expected)):
        if got != want:
            bad = [index for index in range(FRAME_WORDS) if index >= len(got) or got[index] != want[index]]
            index = bad[0]
            errors(f"frame {number} differs from the model in {len(bad)} word(s), first word {index}: "
                   f"0x{got[index]:016x}, model 0x{want[index]:016x}")
    if partial and len(expected) > len(observed):
        want = expected[len(observed)]
        if [data for _, data in partial] != want[:len(partial)]:
            errors("partial frame cut by reset differs from the model")

    written = [event for event in result.events if event.words is not None]
    if [list(event.words) for event in written] != expected:
        errors("model frames and model events disagree")
    for event in written:
        for problem in model_index_problems(event):
            errors(f"model event at phase 0 {event.phase0}: {problem}")

    # LATENCY AND CADENCE
    latencies, gaps = [], []
    if lane_ready:
        for number, (frame, event) in enumerate(zip(frames, written)):
            cycles = [cycle for cycle, _ in frame]
            if cycles != list(range(cycles[0], cycles[0] + len(cycles))):
                errors(f"frame {number} words not on consecutive cycles with the lane ready")
            latency = cycles[0] - event.phase0
            latencies.append(latency)
            if cycles[0] != event.header_cycle:
                errors(f"frame {number} header at cycle {cycles[0]}, expected {event.header_cycle} "
                       f"(phase 0 at {event.phase0})")
        if len(set(latencies)) > 1:
            errors(f"latency varies between events: {sorted(set(latencies))}")
        if latencies and max(latencies) > LATENCY_LIMIT:
            errors(f"latency {max(latencies)} above the limit of {LATENCY_LIMIT}")
        starts = [frame[0][0] for frame in frames]
        gaps = [b - a for a, b in zip(starts, starts[1:])]
        if gaps and min(gaps) < FRAME_WORDS:
            errors(f"two frames {min(gaps)} cycles apart")

    cadence = Counter(gaps).most_common(1)[0][0] if gaps else None
    latency = latencies[0] if len(set(latencies)) == 1 else (sorted(set(latencies)) or None)
    return {
        "events": len(result.events),
        "frames": len(observed),
        "dropped": sum(1 for event in result.events if event.dropped),
        "latency": latency,
        "cadence": cadence,
        "out_stalls": segment.out_stalls,
        "lock_lost": result.counters.get("LOCK_LOST", 0),
    }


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


def observed_frames(segment):
    """Complete frames carried by the lane in one segment, as word lists."""
    problems = []
    frames, _ = split_frames(segment.out, problems.append, final=False)
    return [[data for _, data in frame] for frame in frames]


def frames_by_bx(segment):
    return {words[0] & 0xFFF: words for words in observed_frames(segment)}
