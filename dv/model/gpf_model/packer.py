from .formats import (ETA_OUT_MAX, ETA_OUT_MIN, PT_OUT_MAX, PUP_THRESHOLD_CLASS, THRESHOLD_CLASS, Z0_OUT_MAX, Z0_OUT_MIN,
                      OutputCandidate, is_charged, pack_candidate)
from .region import wrap_phi


def saturate(value, low, high):
    return max(low, min(high, value))


def output_pt(pt):
    return min(PT_OUT_MAX, (pt + 1) >> 1)


def output_z0(z0):
    return saturate((z0 + 1) >> 1, Z0_OUT_MIN, Z0_OUT_MAX)


def output_fields(candidate, config):
    common = dict(pt=output_pt(candidate.pt),
                  eta=saturate(candidate.local_eta + config["center_eta"], ETA_OUT_MIN, ETA_OUT_MAX),
                  phi=wrap_phi(candidate.local_phi + config["center_phi"]), pid=candidate.pid,
                  quality=candidate.quality)
    if is_charged(candidate.pid):
        return OutputCandidate(**common, z0=output_z0(candidate.z0), d0=candidate.d0, pv=int(candidate.pv))
    return OutputCandidate(**common, weight=min(255, candidate.weight))


def is_suppressed(candidate, fields, config):
    if fields.pt == 0 or fields.pt < config[THRESHOLD_CLASS[fields.pid]]:
        return True
    if is_charged(fields.pid):
        return bool(config["chs_enable"]) and not candidate.pv
    return candidate.weight < config["weight_threshold"]


def in_puppi_stream(candidate, fields, config):
    if fields.pt == 0 or fields.pt < config[PUP_THRESHOLD_CLASS[fields.pid]]:
        return False
    if is_charged(fields.pid):
        return bool(candidate.pv)
    return candidate.weight >= config["pup_weight_threshold"]


def select(candidates, config, keep):
    """Return the candidates that keep passes as (key, word) pairs, and the count of the others."""
    survivors, suppressed = [], 0
    for candidate in candidates:
        fields = output_fields(candidate, config)
        if not keep(candidate, fields, config):
            suppressed += 1
            continue
        survivors.append(((-fields.pt, fields.pid, candidate.index), pack_candidate(fields)))
    return survivors, suppressed


def pack(candidates, config):
    """Survivors of zero suppression as (key, word) pairs, and the suppressed count."""
    return select(candidates, config, lambda *arguments: not is_suppressed(*arguments))


def pack_puppi(candidates, config):
    """Candidates of the PUPPI stream as (key, word) pairs, and the count this stream suppresses."""
    return select(candidates, config, in_puppi_stream)
