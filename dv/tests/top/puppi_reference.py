import math
from dataclasses import dataclass

import numpy as np

# Input units of the links
PT_GEV = 0.125
ANGLE_RAD = math.pi / 720
ALPHA_UNIT = 1 / 256
WEIGHT_ONE = 256


@dataclass(frozen=True)
class Lane:
    eta: int          # region-local, pi/720
    phi: int
    pt: int           # 0.125 GeV


@dataclass(frozen=True)
class Reference:
    sum: float        # GeV^2 / rad^2
    alpha: float | None
    weight: float     # 0 to 1


def band_of(global_eta, band_edges):
    magnitude = abs(int(global_eta))
    for band, edge in enumerate(band_edges):
        if magnitude < edge:
            return band
    return len(band_edges)


def is_from_pv(track_z0, vertex_z0, global_eta, band_edges, dz_cuts):
    return abs(int(track_z0) - int(vertex_z0)) < dz_cuts[band_of(global_eta, band_edges)]


def cone_sum(eta, phi, lanes, rmin_sq, r0_sq):
    """Sum of (pt / dR)^2 over the lanes inside the cone, in GeV^2 / rad^2."""
    if not lanes:
        return 0.0
    lane_eta = np.array([lane.eta for lane in lanes], dtype=np.int64)
    lane_phi = np.array([lane.phi for lane in lanes], dtype=np.int64)
    lane_pt = np.array([lane.pt for lane in lanes], dtype=np.float64)

    # Integer distance exactly as the hardware forms it
    dr2 = (lane_eta - int(eta)) ** 2 + (lane_phi - int(phi)) ** 2
    inside = (dr2 >= max(int(rmin_sq), 1)) & (dr2 <= int(r0_sq))
    if not inside.any():
        return 0.0
    pt_gev = lane_pt[inside] * PT_GEV
    dr2_rad = dr2[inside].astype(np.float64) * ANGLE_RAD**2
    return float(np.sum(pt_gev**2 / dr2_rad))


def weight_of_sum(total, median, rms):
    """Weight from the cone sum and the band's median and RMS in 1/256 units."""
    if total <= 0.0:
        return Reference(total, None, 0.0)
    alpha = math.log(total)
    centre = median * ALPHA_UNIT
    if alpha <= centre:
        return Reference(total, alpha, 0.0)
    if rms == 0:
        return Reference(total, alpha, 1.0)
    x = (alpha - centre) / (rms * ALPHA_UNIT)
    return Reference(total, alpha, math.erf(x / math.sqrt(2.0)))


def neutral_reference(eta, phi, global_eta, lanes, config):
    total = cone_sum(eta, phi, lanes, config["rmin_sq"], config["r0_sq"])
    band = band_of(global_eta, config["band_edge"])
    return weight_of_sum(total, config["puppi_median"][band], config["puppi_rms"][band])


def event_lanes(stored_tracks, vertex_z0, config):
    """PV lanes of one event from the stored tracks (core and halo) of the region."""
    lanes = []
    for stored in stored_tracks:
        local_eta = stored.placement.local_eta
        global_eta = local_eta + config["center_eta"]
        if is_from_pv(stored.obj.z0, vertex_z0, global_eta, config["band_edge"], config["dz_cut"]):
            lanes.append(Lane(local_eta, stored.placement.local_phi, stored.obj.pt))
    return lanes


def within(hardware_weight, reference_weight, tolerance=2):
    """True when a weight in 1/256 units lies within tolerance/256 of the float64 weight."""
    return abs(hardware_weight / WEIGHT_ONE - reference_weight) <= tolerance / WEIGHT_ONE
