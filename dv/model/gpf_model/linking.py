from dataclasses import dataclass

import numpy as np

NO_MATCH = np.int64(1) << 40     # above every dR2, marks a pair that misses its limit


@dataclass(frozen=True)
class TrackLink:
    had: int | None       # hadronic cluster slot
    em: int | None        # EM cluster slot, after the claim step
    mu: int | None        # muon slot, after the claim step
    muon: bool = False
    electron: bool = False


@dataclass(frozen=True)
class Linking:
    tracks: list          # TrackLink per track slot
    em_track: list        # track slot or None per EM cluster
    mu_track: list        # track slot or None per muon
    electron: list        # electron tag per EM cluster


def positions(stored):
    eta = np.fromiter((item.placement.local_eta for item in stored), dtype=np.int64, count=len(stored))
    phi = np.fromiter((item.placement.local_phi for item in stored), dtype=np.int64, count=len(stored))
    return eta, phi


def dr2_matrix(rows, columns):
    """dR2 of every (row, column) pair of region-local positions, no wrap."""
    row_eta, row_phi = rows
    column_eta, column_phi = columns
    delta_eta = row_eta[:, None] - column_eta[None, :]
    delta_phi = row_phi[:, None] - column_phi[None, :]
    return delta_eta * delta_eta + delta_phi * delta_phi


def nearest(distances, limit):
    """Per row, the lowest column with the smallest dR2 below the limit, and that dR2."""
    rows, columns = distances.shape
    if rows == 0:
        return [], []
    if columns == 0:
        return [None] * rows, [None] * rows
    masked = np.where(distances < limit, distances, NO_MATCH)
    best = masked.argmin(axis=1)
    best_dr2 = masked[np.arange(rows), best]
    choice = [int(column) if dr2 < NO_MATCH else None for column, dr2 in zip(best, best_dr2)]
    return choice, [int(dr2) if dr2 < NO_MATCH else None for dr2 in best_dr2]


def claim(choice, choice_dr2):
    """Two objects on one track: the smaller dR2 keeps it, then the lower object slot."""
    owner = {}
    for slot, (track, dr2) in enumerate(zip(choice, choice_dr2)):
        if track is None:
            continue
        if track not in owner or dr2 < owner[track][0]:
            owner[track] = (dr2, slot)
    kept = [None] * len(choice)
    for track, (_dr2, slot) in owner.items():
        kept[slot] = track
    return kept


# LINKING
def link_objects(tracks, hadronic, em, muons, config):
    track_position = positions(tracks)

    # HADRONIC
    had_of_track, _ = nearest(dr2_matrix(track_position, positions(hadronic)), config["had_dr2_max"])

    # EM AND MUON CLAIMS
    em_track = claim(*nearest(dr2_matrix(positions(em), track_position), config["em_dr2_max"]))
    mu_track = claim(*nearest(dr2_matrix(positions(muons), track_position), config["mu_dr2_max"]))

    em_of_track = [None] * len(tracks)
    for slot, track in enumerate(em_track):
        if track is not None:
            em_of_track[track] = slot
    mu_of_track = [None] * len(tracks)
    for slot, track in enumerate(mu_track):
        if track is not None:
            mu_of_track[track] = slot

    # TAGS
    electron = []
    for slot, track in enumerate(em_track):
        cluster = em[slot]
        tagged = (track is not None and cluster.placement.core and mu_of_track[track] is None
                  and cluster.obj.quality >= config["ele_quality_min"]
                  and abs(cluster.obj.pt - tracks[track].obj.pt) * 16
                  <= tracks[track].obj.pt * config["ele_ep_tolerance"])
        electron.append(tagged)

    links = []
    for slot in range(len(tracks)):
        em_slot = em_of_track[slot]
        links.append(TrackLink(had=had_of_track[slot], em=em_slot, mu=mu_of_track[slot],
                               muon=mu_of_track[slot] is not None,
                               electron=em_slot is not None and electron[em_slot]))
    return Linking(tracks=links, em_track=em_track, mu_track=mu_track, electron=electron)
