from dataclasses import dataclass

import numpy as np

from .formats import ID_EMINUS, ID_EPLUS, ID_HMINUS, ID_HPLUS, ID_MUMINUS, ID_MUPLUS, ID_NEUTRAL, ID_PHOTON
from .linking import positions
from .puppi import WEIGHT_ONE, alpha, cone_sums, weight, weighted_pt
from .vertex import band, is_from_pv

SUM_MAX = 65535
HAD_INDEX = 32
EM_INDEX = 56
RES_BINS = 16


@dataclass(frozen=True)
class Candidate:
    pid: int
    index: int            # input index, track slot for charged candidates
    pt: int               # input units, 0.125 GeV, the weighted pt for a neutral
    local_eta: int
    local_phi: int
    z0: int = 0
    d0: int = 0
    quality: int = 0
    pv: bool = False
    weight: int = 0
    remainder: int = 0    # neutral, before weighting


@dataclass(frozen=True)
class Subtraction:
    track_sums: list      # per hadronic cluster slot
    had_remainders: list
    em_remainders: list


def pv_flags(tracks, vertex_z0, config):
    return [is_from_pv(item.obj.z0, vertex_z0, item.placement.local_eta + config["center_eta"], config)
            for item in tracks]


# CHARGED
def charged_id(track, link):
    if link.muon:
        return ID_MUPLUS if track.charge else ID_MUMINUS
    if link.electron:
        return ID_EPLUS if track.charge else ID_EMINUS
    return ID_HPLUS if track.charge else ID_HMINUS


def charged_candidates(tracks, links, pv, config):
    candidates = []
    for stored, link, from_pv in zip(tracks, links, pv):
        if not stored.placement.core:
            continue
        track = stored.obj
        candidates.append(Candidate(
            pid=charged_id(track, link), index=stored.slot, pt=track.pt,
            local_eta=stored.placement.local_eta, local_phi=stored.placement.local_phi,
            z0=track.z0, d0=track.d0, quality=track.quality, pv=from_pv,
            weight=WEIGHT_ONE if from_pv else 0))
    return candidates


# TRACK SUBTRACTION
def subtract(tracks, hadronic, em, linking):
    sums = [0] * len(hadronic)
    taken = [0] * len(em)
    for stored, link in zip(tracks, linking.tracks):
        pt = stored.obj.pt
        share = pt
        if link.em is not None and not link.muon:
            taken[link.em] = min(pt, em[link.em].obj.pt)
            share = pt - taken[link.em]
        if link.muon or link.electron:
            share = 0
        if link.had is not None:
            sums[link.had] += share
    sums = [min(SUM_MAX, total) for total in sums]
    had_remainders = [max(0, item.obj.pt - total) for item, total in zip(hadronic, sums)]
    em_remainders = [item.obj.pt - part for item, part in zip(em, taken)]
    return Subtraction(sums, had_remainders, em_remainders)


def above_resolution(remainder, pt, config, table):
    return remainder * 16 > config["res_k"] * config[table][min(RES_BINS - 1, pt >> 6)]


# NEUTRALS
def neutral_seeds(hadronic, em, linking, subtraction, config):
    """(pid, input index, cluster, remainder) of every neutral built, before weighting."""
    seeds = []
    for item, remainder in zip(hadronic, subtraction.had_remainders):
        if item.placement.core and above_resolution(remainder, item.obj.pt, config, "had_res"):
            seeds.append((ID_NEUTRAL, HAD_INDEX + item.slot, item, remainder))
    for item, remainder, electron in zip(em, subtraction.em_remainders, linking.electron):
        if item.placement.core and not electron and above_resolution(remainder, item.obj.pt, config, "em_res"):
            seeds.append((ID_PHOTON, EM_INDEX + item.slot, item, remainder))
    return seeds


def neutral_candidates(seeds, tracks, pv, config):
    """Weighted neutral candidates and one debug record per neutral."""
    lanes = [item for item, from_pv in zip(tracks, pv) if from_pv]
    lane_slots = np.array([item.slot for item in lanes], dtype=np.int64)
    lane_pt = np.array([item.obj.pt for item in lanes], dtype=np.int64)
    clusters = [cluster for _pid, _index, cluster, _remainder in seeds]
    sums, in_cone = cone_sums(positions(clusters), positions(lanes), lane_pt, config["rmin_sq"], config["r0_sq"])

    candidates, records = [], []
    for (pid, index, cluster, remainder), total, cone in zip(seeds, sums, in_cone):
        placement = cluster.placement
        global_eta = placement.local_eta + config["center_eta"]
        neutral_band = band(global_eta, config)
        alpha_value = alpha(total)
        weight_value = weight(alpha_value, config["puppi_median"][neutral_band], config["puppi_rms"][neutral_band])
        pt = weighted_pt(remainder, weight_value)
        candidates.append(Candidate(pid=pid, index=index, pt=pt, local_eta=placement.local_eta,
                                    local_phi=placement.local_phi, quality=cluster.obj.quality,
                                    weight=weight_value, remainder=remainder))
        records.append(dict(index=index, pid=pid, pt=remainder, weighted_pt=pt, weight=weight_value,
                            alpha=alpha_value, sum=total, band=neutral_band, eta=placement.local_eta,
                            phi=placement.local_phi, global_eta=global_eta,
                            lanes=tuple(int(slot) for slot in lane_slots[cone])))
    return candidates, records
