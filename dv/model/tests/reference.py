import math

# Reset values typed in from the register map of the interface specification
SPEC_RESET = dict(
    center_eta=0, center_phi=0, core_eta_half=172, core_phi_half=80, halo_eta=72, halo_phi=72,
    chs_enable=1, weight_threshold=26, thr_hadron=4, thr_electron=4, thr_muon=4, thr_neutral=4, thr_photon=4,
    band_edge=(344, 573, 688), dz_cut=(8, 12, 16, 24), had_dr2_max=2101, em_dr2_max=525, mu_dr2_max=132,
    ele_quality_min=8, ele_ep_tolerance=8, res_k=0x20, rmin_sq=5, r0_sq=4727,
    puppi_median=(1024,) * 4, puppi_rms=(512,) * 4,
    had_res=tuple(16 + 8 * i for i in range(16)), em_res=tuple(8 + 4 * i for i in range(16)),
    pup_weight_threshold=16, pup_thr_hadron=4, pup_thr_electron=4, pup_thr_muon=4, pup_thr_neutral=4,
    pup_thr_photon=4, send_enable=0, rx_minus_enable=0, rx_plus_enable=0,
    seed_threshold=20, cone_dr2=8404, ht_threshold=120, ht_eta=550,
    tau_seed_threshold=20, signal_dr2=525, iso_dr2=8404, rel_iso=64,
)

THRESHOLD = {0: "thr_neutral", 1: "thr_photon", 2: "thr_hadron", 3: "thr_hadron", 4: "thr_electron",
             5: "thr_electron", 6: "thr_muon", 7: "thr_muon"}

PUP_THRESHOLD = {0: "pup_thr_neutral", 1: "pup_thr_photon", 2: "pup_thr_hadron", 3: "pup_thr_hadron",
                 4: "pup_thr_electron", 5: "pup_thr_electron", 6: "pup_thr_muon", 7: "pup_thr_muon"}

RECIP = [math.floor(2 ** 20 / (1025 + 2 * m) + 0.5) for m in range(512)]
LN = [math.floor(65536 * math.log((1025 + 2 * q) / 1024) + 0.5) for q in range(512)]
PROB = [math.floor(256 * math.erf(i / (128 * math.sqrt(2))) + 0.5) for i in range(512)]


def wrap(delta):
    return delta - 1440 if delta >= 720 else delta + 1440 if delta < -720 else delta


def inside_objects(objects, config):
    """(object, local eta, local phi, core) of the objects kept by the region, in arrival order."""
    kept = []
    eta_half = config["core_eta_half"] + config["halo_eta"]
    phi_half = config["core_phi_half"] + config["halo_phi"]
    for obj in objects:
        local_eta = obj.eta - config["center_eta"]
        local_phi = wrap(obj.phi - config["center_phi"])
        if not (-eta_half <= local_eta < eta_half and -phi_half <= local_phi < phi_half
                and -512 <= local_eta <= 511 and -512 <= local_phi <= 511):
            continue
        core = (-config["core_eta_half"] <= local_eta < config["core_eta_half"]
                and -config["core_phi_half"] <= local_phi < config["core_phi_half"])
        kept.append((obj, local_eta, local_phi, core))
    return kept


def eta_band(global_eta, config):
    for index, edge in enumerate(config["band_edge"]):
        if abs(global_eta) < edge:
            return index
    return 3


def distance(a, b):
    return (a[1] - b[1]) ** 2 + (a[2] - b[2]) ** 2


def closest(item, others, limit):
    best, best_dr2 = None, None
    for slot, other in enumerate(others):
        dr2 = distance(item, other)
        if dr2 < limit and (best is None or dr2 < best_dr2):
            best, best_dr2 = slot, dr2
    return best, best_dr2


def claimed(objects, tracks, limit):
    picks = [closest(item, tracks, limit) for item in objects]
    owner = [None] * len(objects)
    for track in range(len(tracks)):
        claims = sorted((dr2, slot) for slot, (pick, dr2) in enumerate(picks) if pick == track)
        if claims:
            owner[claims[0][1]] = track
    return owner


def puppi_weight(neutral, lanes, config):
    total = 0
    for lane in lanes:
        dr2 = distance(neutral, lane)
        pt = lane[0].pt
        if not (max(config["rmin_sq"], 1) <= dr2 <= config["r0_sq"]) or pt == 0:
            continue
        e = dr2.bit_length() - 1
        m = (dr2 * 512 >> e) - 512
        p = pt * pt
        pe = p.bit_length() - 1
        pm = p * 2048 >> pe
        shift = pe - e - 5
        total += (pm * RECIP[m]) * 2 ** shift if shift >= 0 else (pm * RECIP[m]) // 2 ** -shift
    if total == 0:
        return 0
    exponent = total.bit_length() - 1
    q = (total * 512 >> exponent) - 512
    alpha = (exponent * 45426 + LN[q] - 287060 + 128) // 256
    band = eta_band(neutral[1] + config["center_eta"], config)
    d = alpha - config["puppi_median"][band]
    rms = config["puppi_rms"][band]
    if d <= 0:
        return 0
    if rms == 0:
        return 256
    shift = rms.bit_length() - 1
    index = (d * (2 ** (shift + 16) // rms) + 2 ** (shift + 8)) // 2 ** (shift + 9)
    return 256 if index >= 512 else PROB[index]


def reference_event(event, config=SPEC_RESET):
    """Built candidates, built, suppressed and the emitted rows of one generated event."""
    tracks = inside_objects(event.tracks, config)
    hadronic = inside_objects(event.hadronic, config)
    em = inside_objects(event.em, config)
    muons = inside_objects(event.muons, config)
    vertex = event.vertex.z0 if event.vertex is not None else 0
    pv = [abs(item[0].z0 - vertex) < config["dz_cut"][eta_band(item[0].eta, config)] for item in tracks]

    # LINKS AND TAGS
    had_of = [closest(track, hadronic, config["had_dr2_max"])[0] for track in tracks]
    em_owner = claimed(em, tracks, config["em_dr2_max"])
    mu_owner = claimed(muons, tracks, config["mu_dr2_max"])
    muon_track = [track in mu_owner for track in range(len(tracks))]
    electron = []
    for slot, track in enumerate(em_owner):
        cluster = em[slot][0]
        electron.append(track is not None and em[slot][3] and not muon_track[track]
                        and cluster.quality >= config["ele_quality_min"]
                        and abs(cluster.pt - tracks[track][0].pt) * 16
                        <= tracks[track][0].pt * config["ele_ep_tolerance"])
    electron_track = [any(electron[slot] and em_owner[slot] == track for slot in range(len(em)))
                      for track in range(len(tracks))]

    # SUMS AND REMAINDERS
    sums = [0] * len(hadronic)
    em_left = [item[0].pt for item in em]
    for track, item in enumerate(tracks):
        pt = item[0].pt
        em_slot = em_owner.index(track) if track in em_owner else None
        if muon_track[track]:
            share = 0
        elif em_slot is not None:
            taken = min(pt, em[em_slot][0].pt)
            em_left[em_slot] -= taken
            share = 0 if electron_track[track] else pt - taken
        else:
            share = pt
        if had_of[track] is not None:
            sums[had_of[track]] += share
    had_left = [max(0, item[0].pt - min(65535, total)) for item, total in zip(hadronic, sums)]

    # CANDIDATES
    rows = []
    for track, (obj, local_eta, local_phi, core) in enumerate(tracks):
        if not core:
            continue
        kind = 6 if muon_track[track] else 4 if electron_track[track] else 2
        rows.append(dict(pid=kind + obj.charge, index=track, pt=obj.pt, eta=local_eta, phi=local_phi,
                         z0=obj.z0, d0=obj.d0, quality=obj.quality, pv=pv[track]))
    lanes = [item for item, from_pv in zip(tracks, pv) if from_pv]
    neutral_sources = [(0, 32, hadronic, had_left, "had_res", [False] * len(hadronic)),
                       (1, 56, em, em_left, "em_res", electron)]
    for pid, base, clusters, left, table, excluded in neutral_sources:
        for slot, item in enumerate(clusters):
            obj, local_eta, local_phi, core = item
            cut = config["res_k"] * config[table][min(15, obj.pt // 64)]
            if not core or excluded[slot] or left[slot] * 16 <= cut:
                continue
            weight = puppi_weight(item, lanes, config)
            rows.append(dict(pid=pid, index=base + slot, pt=(left[slot] * weight + 128) // 256, eta=local_eta,
                             phi=local_phi, quality=obj.quality, weight=weight, remainder=left[slot]))

    # OUTPUT FIELDS AND SUPPRESSION
    kept = []
    for row in rows:
        row["out_pt"] = min(16383, (row["pt"] + 1) // 2)
        row["out_eta"] = max(-2048, min(2047, row["eta"] + config["center_eta"]))
        row["out_phi"] = wrap(row["phi"] + config["center_phi"])
        if row["pid"] >= 2:
            row["out_z0"] = max(-512, min(511, (row["z0"] + 1) // 2))
            dropped = config["chs_enable"] and not row["pv"]
        else:
            dropped = row["weight"] < config["weight_threshold"]
        if row["out_pt"] == 0 or row["out_pt"] < config[THRESHOLD[row["pid"]]] or dropped:
            continue
        kept.append(row)
    kept.sort(key=lambda row: (-row["out_pt"], row["pid"], row["index"]))
    return rows, len(rows), len(rows) - len(kept), kept[:46]


def word_matches(fields, row):
    common = (fields.pt, fields.pid, fields.eta, fields.phi, fields.quality)
    if row["pid"] >= 2:
        return common + (fields.z0, fields.d0, fields.pv) == (
            row["out_pt"], row["pid"], row["out_eta"], row["out_phi"], row["quality"], row["out_z0"], row["d0"],
            int(row["pv"]))
    return common + (fields.weight,) == (
        row["out_pt"], row["pid"], row["out_eta"], row["out_phi"], row["quality"], min(255, row["weight"]))


def reference_puppi(rows, config):
    """Emitted rows of the PUPPI stream in frame order, with its suppressed and truncated counts.

    rows are the built candidates of reference_event. The order is found by
    picking the greatest remaining key one at a time.
    """
    picked = []
    for row in rows:
        pt_ok = row["out_pt"] != 0 and row["out_pt"] >= config[PUP_THRESHOLD[row["pid"]]]
        if row["pid"] >= 2:
            vertex_ok = bool(row["pv"])
        else:
            vertex_ok = row["weight"] >= config["pup_weight_threshold"]
        if pt_ok and vertex_ok:
            picked.append(row)
    suppressed = len(rows) - len(picked)

    ordered, left = [], list(picked)
    while left:
        best = left[0]
        for row in left[1:]:
            if (row["out_pt"] > best["out_pt"]
                    or (row["out_pt"] == best["out_pt"] and row["pid"] < best["pid"])
                    or (row["out_pt"] == best["out_pt"] and row["pid"] == best["pid"] and row["index"] < best["index"])):
                best = row
        ordered.append(best)
        left.remove(best)
    return ordered[:46], suppressed, len(ordered) - len(ordered[:46])
