import cocotb
import numpy as np
import pytest
from gpf_model import Model, generator
from gpf_model.formats import Cluster, Muon, Track
from gpf_model.tau_textbook import check_taus_against_textbook, settings_of, textbook_taus

from . import checks
from . import lane_runs as lr
from . import stimulus as st
from .helpers import table_test
from .lane_runs import (LONG_STALLS, PLAIN_STREAM, VERTEX_Z0, commit_settings, decided, dr2, drops,
                        latency_problems, link_pt, signed, stalls_at, token_problems, wrap, write_settings)
from .registers import COUNTERS, REG, region_center, tau_cone, tau_iso, tau_seed
from .traffic import LEAD_IN, event_list, first_phase0, rng_for, run_module, start, wait_not_busy

LATENCY = 256
JET_LATENCY = 364
TAU_LATENCY = 381
TAU_BUFFER_LIMIT = 10
TAU_SLOTS = 8
PUP_SLOTS = 46
PASS_TWO = (255 + 49, 255 + 49 + PUP_SLOTS - 1)  # phases of pass 2
TAU_PT_MAX = 0xFFFF
TAU_ISO_MAX = 8191
PILEUP_Z0 = VERTEX_Z0 + 400
TAU_FIELDS = ("tau_seed_threshold", "signal_dr2", "iso_dr2", "rel_iso")

NEUTRAL, PHOTON, H_MINUS, H_PLUS, E_MINUS, E_PLUS, MU_MINUS, MU_PLUS = range(8)

# A muon or an EM cluster links only to a track at its own place, so leptons can be built on purpose
LEPTON_LINKS = {"EM_DR2": 2, "MU_DR2": 2}


# OBJECTS
# Positions are global and the region is centred at the origin unless a case says otherwise, so a candidate word
# carries the eta and phi of its object. Each helper gives (link list, object) pairs.

def track(eta, phi, out_pt, charge, z0=VERTEX_Z0):
    return Track(pt=link_pt(out_pt), eta=eta, phi=phi, z0=z0, d0=0, quality=5, charge=charge)


def h_plus(eta, phi, out_pt):
    return [("tracks", track(eta, phi, out_pt, 1))]


def h_minus(eta, phi, out_pt):
    return [("tracks", track(eta, phi, out_pt, 0))]


def pileup_hadron(eta, phi, out_pt):
    return [("tracks", track(eta, phi, out_pt, 1, PILEUP_Z0))]


def photon(eta, phi, out_pt):
    return [("em", Cluster(pt=link_pt(out_pt), eta=eta, phi=phi, quality=3))]


def neutral(eta, phi, out_pt):
    return [("hadronic", Cluster(pt=link_pt(out_pt), eta=eta, phi=phi, quality=3))]


def muon(eta, phi, out_pt, charge=0):
    """A PV track with a muon on top of it, so a mu- (or mu+) candidate."""
    return [("tracks", track(eta, phi, out_pt, charge)),
            ("muons", Muon(pt=link_pt(out_pt), eta=eta, phi=phi, charge=charge, quality=12))]


def electron(eta, phi, out_pt, charge=1):
    """A PV track with an EM cluster of the same pt on top of it, so an e+ (or e-) candidate."""
    return [("tracks", track(eta, phi, out_pt, charge)),
            ("em", Cluster(pt=link_pt(out_pt), eta=eta, phi=phi, quality=12))]


def content(*groups):
    """Link lists of one event from object groups."""
    lists = {"tracks": [], "hadronic": [], "em": [], "muons": []}
    for group in groups:
        for kind, item in group:
            lists[kind].append(item)
    return {kind: items for kind, items in lists.items() if items}


# SLOTS AND TAUS

def candidate(word):
    """(pt, eta, phi, id) of a PUPPI candidate word."""
    return word & 0x3FFF, signed(word >> 14, 12), signed(word >> 26, 11), (word >> 37) & 7


def slot_of(event, eta, phi, pid=None):
    """The PUPPI slot of the only candidate at (eta, phi), of the id when one is given."""
    slots = [slot for slot, word in enumerate(event.pup_emitted_words)
             if candidate(word)[1:3] == (eta, phi) and (pid is None or candidate(word)[3] == pid)]
    assert len(slots) == 1, f"crossing {event.bx}: {len(slots)} PUPPI candidates at ({eta}, {phi})"
    return slots[0]


def tau_at(event, eta, phi):
    """Number of the tau seeded at (eta, phi)."""
    numbers = [number for number, tau in enumerate(event.tau.taus) if (tau.eta, tau.phi) == (eta, phi)]
    assert len(numbers) == 1, f"crossing {event.bx}: {len(numbers)} taus at ({eta}, {phi})"
    return numbers[0]


def owner(event, slot):
    """Number of the tau whose signal holds the slot, or None."""
    return next((number for number, tau in enumerate(event.tau.taus) if slot in tau.members), None)


def summary(tau):
    return (tau.pt, tau.prongs, tau.charge, tau.strips, tau.mode, tau.iso, bool(tau.isolated))


def tau_words_of(words):
    header = checks.tau_header_fields(words[0])
    return header, [checks.tau_word_fields(word) for word in words[1:1 + min(header["taus"], TAU_SLOTS)]]


# PHOTON ABOVE THE SEED

def photon_above_seed_contents():
    """Photons of higher pt than the seed inside its signal cone, and a neutral hadron above it in the isolation
    cone, so that the tau needs slots that pass before its seed."""
    return [
        content(h_plus(10, 10, 40), photon(15, 20, 120), photon(0, 0, 90), neutral(40, 40, 200)),
        content(h_minus(-100, -40, 60), photon(-95, -35, 300), h_plus(100, 40, 30), photon(105, 45, 35),
                photon(100, 70, 250)),
    ]


def check_photon_above_seed(records):
    (first, _), (second, _) = records
    tau, = first.tau.taus
    seed = slot_of(first, 10, 10)
    ahead = [slot_of(first, 15, 20), slot_of(first, 0, 0)]
    assert tau.seed == seed and all(slot < seed for slot in ahead), f"crossing {first.bx}: {first.tau}"
    assert sorted(tau.members) == sorted([seed] + ahead), f"crossing {first.bx}: members {tau.members}"
    assert summary(tau) == (250, 1, 1, 2, 1, 200, False), f"crossing {first.bx}: {summary(tau)}"

    assert len(second.tau.taus) == 2, f"crossing {second.bx}: {second.tau}"
    for seed_place, ahead_place in (((-100, -40), (-95, -35)), ((100, 40), (105, 45))):
        tau = second.tau.taus[tau_at(second, *seed_place)]
        slot = slot_of(second, *ahead_place)
        assert slot < tau.seed and slot in tau.members and tau.mode == 1, f"crossing {second.bx}: {tau}"
    assert owner(second, slot_of(second, 100, 70)) is None


# BLOCKED SEEDS

def blocked_contents():
    """Charged hadrons over the threshold in the signal cone of an earlier seed, one of them in the cones of two
    seeds, and after eight seeds one blocked hadron and one lost one."""
    first = content(h_plus(0, 0, 100), h_minus(10, 10, 80), h_minus(0, 40, 50), h_plus(0, 20, 45),
                    h_plus(0, 55, 40))
    places = [(-120 + 40 * (index % 4), -40 + 60 * (index // 4)) for index in range(8)]
    seeds = [(h_minus if index % 2 else h_plus)(eta, phi, 200 - 10 * index) for index, (eta, phi) in
             enumerate(places)]
    second = content(*seeds, h_minus(places[3][0] + 5, places[3][1] + 5, 25), h_plus(150, 0, 22))
    return [first, second]


def check_blocked(records):
    (first, words), (second, second_words) = records
    assert [(tau.eta, tau.phi) for tau in first.tau.taus] == [(0, 0), (0, 40)], f"crossing {first.bx}: {first.tau}"
    blocked = sorted(slot_of(first, *place) for place in ((10, 10), (0, 20), (0, 55)))
    assert sorted(first.tau.blocked) == blocked and not first.tau.lost_seeds, f"crossing {first.bx}: {first.tau}"

    # (0, 20) lies 400 from both seeds, so it joins the first and counts in the isolation of the second
    both = slot_of(first, 0, 20)
    assert dr2((0, 20), (0, 0)) == dr2((0, 20), (0, 40)) == 400
    assert owner(first, both) == 0 and owner(first, slot_of(first, 0, 55)) == 1
    assert summary(first.tau.taus[0]) == (225, 3, 1, 0, 2, 90, False), f"{summary(first.tau.taus[0])}"
    assert summary(first.tau.taus[1]) == (90, 2, 0, 0, 3, 225, False), f"{summary(first.tau.taus[1])}"
    header, _ = tau_words_of(words)
    assert header["lost_seed"] == 0 and words[-1] & 0xFF == 0

    late, lost = slot_of(second, 5, -35), slot_of(second, 150, 0)
    assert len(second.tau.taus) == TAU_SLOTS and late > max(tau.seed for tau in second.tau.taus)
    assert list(second.tau.blocked) == [late] and owner(second, late) == 3, f"crossing {second.bx}: {second.tau}"
    assert list(second.tau.lost_seeds) == [lost] and owner(second, lost) is None
    header, _ = tau_words_of(second_words)
    assert header["lost_seed"] == 1 and second_words[-1] & 0xFF == 1


# SHARED ISOLATION

def shared_isolation_contents():
    """Two taus 40 apart with overlapping isolation cones, a photon in both signal cones, and slots of each tau in
    the isolation cone of the other."""
    return [content(h_plus(0, 0, 200), h_minus(40, 0, 150), photon(10, 0, 60), h_plus(30, 5, 30),
                    neutral(20, 30, 20), photon(20, 0, 25))]


def check_shared_isolation(records):
    (event, _), = records
    assert [(tau.eta, tau.phi) for tau in event.tau.taus] == [(0, 0), (40, 0)], f"crossing {event.bx}: {event.tau}"
    signal, iso = event.config["signal_dr2"], event.config["iso_dr2"]
    assert dr2((20, 0), (0, 0)) <= signal and dr2((20, 0), (40, 0)) <= signal
    homes = {place: owner(event, slot_of(event, *place)) for place in ((10, 0), (30, 5), (20, 30), (20, 0))}
    assert homes == {(10, 0): 0, (30, 5): 1, (20, 30): None, (20, 0): 0}, f"crossing {event.bx}: {homes}"
    assert dr2((0, 0), (40, 0)) <= iso
    first, second = event.tau.taus
    assert summary(first) == (285, 1, 1, 2, 1, 200, False), f"{summary(first)}"
    assert summary(second) == (180, 2, 0, 0, 3, 305, False), f"{summary(second)}"


# CONE LIMITS

SIGNAL_LIMIT = 625  # 25 squared, 24^2 + 7^2 and 25^2 + 1 is one past it
ISO_LIMIT = 4225    # 65 squared and 39^2 + 52^2


def cone_limit_contents():
    """Slots exactly on the signal and the isolation limit and one unit outside each, and charged hadrons over the
    threshold on the signal limit of a seed and one past it."""
    return [
        content(h_plus(0, 0, 300), photon(25, 0, 50), h_minus(-7, 24, 15), photon(25, 1, 45), neutral(65, 0, 30),
                h_plus(-39, 52, 10), neutral(65, 1, 25), neutral(-65, -1, 24)),
        content(h_plus(0, 0, 200), h_minus(24, 7, 100), h_plus(-25, -1, 90)),
    ]


def check_cone_limits(records):
    (event, _), (seeds, _) = records
    assert (event.config["signal_dr2"], event.config["iso_dr2"]) == (SIGNAL_LIMIT, ISO_LIMIT), f"{event.config}"
    expected = {(25, 0): SIGNAL_LIMIT, (-7, 24): SIGNAL_LIMIT, (25, 1): SIGNAL_LIMIT + 1, (65, 0): ISO_LIMIT,
                (-39, 52): ISO_LIMIT, (65, 1): ISO_LIMIT + 1, (-65, -1): ISO_LIMIT + 1}
    assert {place: dr2(place, (0, 0)) for place in expected} == expected
    tau, = event.tau.taus
    members = sorted(slot_of(event, *place) for place in ((0, 0), (25, 0), (-7, 24)))
    assert sorted(tau.members) == members, f"crossing {event.bx}: members {tau.members}, expected {members}"
    assert summary(tau) == (365, 2, 0, 1, 3, 85, True), f"crossing {event.bx}: {summary(tau)}"

    assert dr2((24, 7), (0, 0)) == SIGNAL_LIMIT and dr2((-25, -1), (0, 0)) == SIGNAL_LIMIT + 1
    assert [(tau.eta, tau.phi) for tau in seeds.tau.taus] == [(0, 0), (-25, -1)], f"{seeds.tau}"
    assert list(seeds.tau.blocked) == [slot_of(seeds, 24, 7)] and owner(seeds, slot_of(seeds, 24, 7)) == 0


# NINE SEEDS, NO SEED, LEPTONS IN THE CONE

def nine_seed_contents():
    """Nine and then ten charged hadrons over the threshold, each outside the others' signal cones."""
    places = [(40 * (index % 4) - 60, 30 * (index // 4) - 30) for index in range(10)]
    hadrons = [(h_minus if index % 2 else h_plus)(eta, phi, 300 - 10 * index) for index, (eta, phi) in
               enumerate(places)]
    return [content(*hadrons[:9], photon(places[0][0] + 5, places[0][1], 50)), content(*hadrons)]


def check_nine_seeds(records):
    (nine, nine_words), (ten, ten_words) = records
    places = [(40 * (index % 4) - 60, 30 * (index // 4) - 30) for index in range(10)]
    assert min(dr2(a, b) for a in places for b in places if a != b) > nine.config["signal_dr2"]
    for event, words, lost in ((nine, nine_words, places[8:9]), (ten, ten_words, places[8:10])):
        assert [(tau.eta, tau.phi) for tau in event.tau.taus] == places[:8], f"crossing {event.bx}: {event.tau}"
        assert list(event.tau.lost_seeds) == [slot_of(event, *place) for place in lost], f"{event.tau}"
        header, _ = tau_words_of(words)
        assert (header["taus"], header["lost_seed"], words[-1] & 0xFF) == (8, 1, len(lost)), f"{header}"
    assert owner(nine, slot_of(nine, places[0][0] + 5, places[0][1])) == 0


def no_seed_contents():
    """Charged hadrons just under the threshold, a hard hadron off the primary vertex and hard neutrals, then a
    hadron exactly at the threshold."""
    return [
        content(h_plus(0, 0, 19), h_minus(50, 50, 19), pileup_hadron(-60, 10, 200), photon(5, 5, 100),
                neutral(-5, 8, 80), photon(-60, 12, 150)),
        content(h_plus(0, 0, 20), h_minus(3, 3, 19), photon(60, 0, 70)),
    ]


def check_no_seed(records):
    (quiet, words), (edge, _) = records
    threshold = quiet.config["tau_seed_threshold"]
    rows = [candidate(word) for word in quiet.pup_emitted_words]
    assert quiet.pup_emitted == 5 and all(pt < threshold for pt, _, _, pid in rows if pid in (H_MINUS, H_PLUS))
    assert not quiet.tau.taus and not quiet.tau.lost_seeds and not quiet.tau.blocked, f"{quiet.tau}"
    assert not any(row[1:3] == (-60, 10) for row in rows), "the hadron off the primary vertex is in the stream"
    header, _ = tau_words_of(words)
    assert header["taus"] == 0 and words[1:9] == [0] * 8
    assert [(tau.eta, tau.phi, tau.pt) for tau in edge.tau.taus] == [(0, 0, 39)], f"crossing {edge.bx}: {edge.tau}"
    assert edge.tau.taus[0].prongs == 2 and not edge.tau.blocked


def lepton_contents():
    """A mu- and a neutral hadron inside the signal cone, which count in the isolation only, and an e+ that joins
    the signal as a strip."""
    return [content(h_plus(0, 0, 100), muon(5, 5, 70), neutral(-5, 8, 40), electron(-8, -3, 30)),
            content(h_minus(50, -30, 60), muon(52, -28, 90, 1), electron(48, -33, 25, 0), photon(46, -30, 12))]


def check_leptons(records):
    (event, _), (second, _) = records
    ids = {candidate(word)[1:3]: candidate(word)[3] for word in event.pup_emitted_words}
    assert ids == {(0, 0): H_PLUS, (5, 5): MU_MINUS, (-5, 8): NEUTRAL, (-8, -3): E_PLUS}, f"ids {ids}"
    tau, = event.tau.taus
    signal = event.config["signal_dr2"]
    assert all(dr2(place, (0, 0)) <= signal for place in ids)
    assert sorted(tau.members) == sorted([slot_of(event, 0, 0), slot_of(event, -8, -3)]), f"{tau.members}"
    assert summary(tau) == (130, 1, 1, 1, 1, 110, False), f"crossing {event.bx}: {summary(tau)}"

    ids = {candidate(word)[1:3]: candidate(word)[3] for word in second.pup_emitted_words}
    assert ids[(52, -28)] == MU_PLUS and ids[(48, -33)] == E_MINUS, f"ids {ids}"
    tau, = second.tau.taus
    assert (tau.prongs, tau.strips, tau.charge, tau.iso) == (1, 2, -1, 90), f"crossing {second.bx}: {tau}"


# PHI WRAP

def phi_wrap_contents():
    """Taus whose slots lie on both sides of phi = pi, in a region centred on it."""
    return [content(h_plus(0, 715, 100), photon(3, -716, 50), h_minus(0, -717, 40), neutral(0, 700, 30),
                    neutral(10, -700, 20), h_minus(60, -710, 80), photon(62, 718, 25))]


def check_phi_wrap(records):
    (event, _), = records
    assert [(tau.eta, tau.phi) for tau in event.tau.taus] == [(0, 715), (60, -710)], f"{event.tau}"
    assert list(event.tau.blocked) == [slot_of(event, 0, -717)], f"crossing {event.bx}: {event.tau}"
    assert (-717 - 715, wrap(-717 - 715)) == (-1432, 8) and wrap(718 + 710) == -12
    homes = {place: owner(event, slot_of(event, *place)) for place in ((3, -716), (0, -717), (62, 718), (0, 700))}
    assert homes == {(3, -716): 0, (0, -717): 0, (62, 718): 1, (0, 700): None}, f"crossing {event.bx}: {homes}"
    assert summary(event.tau.taus[0]) == (190, 2, 0, 1, 3, 155, False), f"{summary(event.tau.taus[0])}"


# SATURATION AND THE ISOLATION CUT

def saturation_contents():
    """pt and isolation past their limits, eight prongs, eight strips and charges past both ends of the clamp, two
    of them with a prong count of the other parity, so that the clamp shows in the tau word."""
    hot = [photon(-101, 0, 16383), photon(-99, 0, 16383), photon(-100, 1, 16383), photon(-100, -1, 16383)]
    first = content(h_plus(-100, 0, 16383), *hot, neutral(-100, 40, 16383), h_minus(100, 0, 100),
                    neutral(100, 30, 16383))
    positive = [h_plus(-100 + 5 * (index % 3), 5 * (index // 3), 300 - index) for index in range(8)]
    strips = [photon(-97 + 2 * (index % 4), 2 + 2 * (index // 4), 10 + index) for index in range(8)]
    negative = [h_minus(100 + 4 * index, 0, 150 - index) for index in range(5)]
    four = [h_plus(4 * index, -40, 120 - index) for index in range(4)]
    return [first, content(*positive, *strips, *negative, *four)]


def check_saturation(records):
    (first, first_words), (second, second_words) = records
    hot, cold = (first.tau.taus[tau_at(first, *place)] for place in ((-100, 0), (100, 0)))
    assert (hot.pt, hot.strips, hot.iso, hot.isolated) == (TAU_PT_MAX, 4, TAU_ISO_MAX, True), f"{hot}"
    assert (cold.pt, cold.iso, cold.isolated) == (100, TAU_ISO_MAX, False), f"{cold}"
    total = sum(candidate(first.pup_emitted_words[slot])[0] for slot in hot.members)
    assert total == 5 * 16383 > TAU_PT_MAX
    _, words = tau_words_of(first_words)
    assert {(word["pt"], word["iso"]) for word in words} == {(TAU_PT_MAX, TAU_ISO_MAX), (100, TAU_ISO_MAX)}

    wide, narrow, four = (second.tau.taus[tau_at(second, *place)] for place in ((-100, 0), (100, 0), (0, -40)))
    assert (wide.prongs, wide.charge, wide.strips, wide.mode) == (8, 8, 8, 3), f"crossing {second.bx}: {wide}"
    assert (narrow.prongs, narrow.charge, narrow.strips, narrow.mode) == (5, -5, 0, 3), f"{narrow}"
    assert (four.prongs, four.charge, four.strips, four.mode) == (4, 4, 0, 3), f"{four}"
    _, words = tau_words_of(second_words)
    fields = {(word["eta"], word["phi"]): (word["prongs"], word["charge"], word["strips"]) for word in words}
    assert fields == {(-100, 0): (7, 3, 7), (100, 0): (5, -4, 0), (0, -40): (4, 3, 0)}, f"tau words {fields}"


def isolation_cut_contents():
    """Isolation sums exactly at the relative cut and one unit above it."""
    return [content(h_plus(-140, 0, 200), neutral(-140, 30, 50), h_minus(140, 0, 200), neutral(140, 30, 51),
                    h_plus(0, -40, 36), photon(4, -40, 4), neutral(0, 0, 10))]


def check_isolation_cut(records):
    (event, words), = records
    rel_iso = event.config["rel_iso"]
    at_cut, above, small = (event.tau.taus[tau_at(event, *place)] for place in ((-140, 0), (140, 0), (0, -40)))
    assert at_cut.iso * 256 == at_cut.pt * rel_iso and at_cut.isolated, f"{at_cut}"
    assert above.iso * 256 == above.pt * rel_iso + 256 and not above.isolated, f"{above}"
    assert (small.pt, small.iso) == (40, 10) and small.iso * 256 == small.pt * rel_iso and small.isolated
    header, taus = tau_words_of(words)
    assert header["isolated"] == 2 and sorted(tau["isolated"] for tau in taus) == [0, 1, 1]


# BACK TO BACK

EIGHT_PLACES = [(-150 + 100 * (index % 4), -50 + 100 * (index // 4)) for index in range(8)]


def eight_taus(rng, fill=True):
    """Eight seeds far apart with members and neutrals around each, every link full when fill is set."""
    groups = [(h_plus if index % 2 else h_minus)(eta, phi, 400 - 20 * index)
              for index, (eta, phi) in enumerate(EIGHT_PLACES)]
    tracks, clusters, photons = (24, 24, 16) if fill else (8, 8, 8)
    offsets = rng.integers(-12, 13, size=(tracks + clusters + photons, 2))
    places = [(EIGHT_PLACES[index % 8][0] + int(de), EIGHT_PLACES[index % 8][1] + int(dp))
              for index, (de, dp) in enumerate(offsets)]
    pts = rng.integers(1, 19, size=len(places))
    groups += [(h_plus if index % 2 else h_minus)(*place, int(pt))
               for index, (place, pt) in enumerate(zip(places[:tracks], pts))]
    groups += [neutral(*place, int(pt)) for place, pt in zip(places[tracks:tracks + clusters], pts[tracks:])]
    groups += [photon(*place, int(pt)) for place, pt in zip(places[tracks + clusters:], pts[tracks + clusters:])]
    return content(*groups)


def back_to_back_contents():
    """Full events of eight taus back to back, so pass 2 of each runs beside pass 1 of the next, then an empty event,
    an eight-tau event after it, and more back to back."""
    rng = np.random.default_rng(404)
    full = [eight_taus(rng) for _ in range(6)]
    return [*full[:3], {}, eight_taus(rng, fill=False), *full[3:]]


def check_back_to_back(records):
    counts = [(event.pup_emitted, len(event.tau.taus)) for event, _ in records]
    assert counts[3] == (0, 0), f"the empty event gives {counts[3]}"
    assert counts[4] == (32, TAU_SLOTS), f"the event after the empty one gives {counts[4]}"
    full = counts[:3] + counts[5:]
    assert all(count == (PUP_SLOTS, TAU_SLOTS) for count in full), f"full events give {counts}"
    for event, words in records:
        assert not event.tau.lost_seeds and checks.tau_header_fields(words[0])["taus"] == len(event.tau.taus)
        assert sorted((tau.eta, tau.phi) for tau in event.tau.taus) == (sorted(EIGHT_PLACES) if event.tau.taus
                                                                         else [])
    assert records[0][0].pup_truncated > 0, "the full events do not fill the PUPPI frame"


DIRECTED = {
    "tau_photon_above_seed": (photon_above_seed_contents, {}, check_photon_above_seed),
    "tau_blocked_hadron": (blocked_contents, {}, check_blocked),
    "tau_shared_isolation": (shared_isolation_contents, {}, check_shared_isolation),
    "tau_cone_limits": (cone_limit_contents, {"TAU_CONE": tau_cone(SIGNAL_LIMIT, ISO_LIMIT)}, check_cone_limits),
    "tau_nine_seeds": (nine_seed_contents, {}, check_nine_seeds),
    "tau_no_seed_candidate": (no_seed_contents, {}, check_no_seed),
    "tau_muon_and_neutral_in_signal_cone": (lepton_contents, LEPTON_LINKS, check_leptons),
    "tau_across_phi_pi": (phi_wrap_contents, {"REGION_CENTER": region_center(0, -720)}, check_phi_wrap),
    "tau_saturation": (saturation_contents, {}, check_saturation),
    "tau_isolation_at_cut": (isolation_cut_contents, {}, check_isolation_cut),
    "tau_back_to_back": (back_to_back_contents, {}, check_back_to_back),
}


def settings_of_case(name):
    return {**PLAIN_STREAM, **DIRECTED[name][1]}


def textbook_problems(events):
    """The model's taus of every event against the textbook loop."""
    problems = []
    for event in events:
        problems += [f"crossing {event.bx} phase 0 {event.phase0}: {problem}"
                     for problem in check_taus_against_textbook(event)]
    return problems


def model_only(name):
    """A directed case on the model alone, with the model's tau frames in place of the lane."""
    lr.model_only(DIRECTED[name], settings_of_case(name), checks.TAU,
                  lambda words, event: checks.tau_frame_problems(words), textbook_problems)


# TOP-LEVEL RUNS

def lane_problems(env):
    return [problem for result in env.results for problem in textbook_problems(result.events)]


async def conclude(env, lane_always_ready=True, min_frames=1):
    """The environment's checks of every lane, then the textbook loop on every model event. Every problem is logged
    before a failure."""
    values = await lr.conclude(env, lane_problems, "tau textbook", lane_always_ready, min_frames)
    events = [event for result in env.results for event in result.events]
    env.log.info("MEASURE tau textbook events=%d taus=%d", len(events), sum(len(event.tau.taus) for event in events))
    return values


async def run_directed(dut, name):
    await lr.run_directed(dut, name, DIRECTED[name], settings_of_case(name), checks.TAU, conclude)


for _name in DIRECTED:
    globals()[_name] = table_test(__name__, _name, run_directed, DIRECTED[_name][0].__doc__)


# FIRST EVENTS AFTER RESET AND RELOCK

def tau_event(rng, count=3):
    """count taus far apart, each a seed with a photon, a blocked hadron and a neutral around it."""
    places = [EIGHT_PLACES[int(index)] for index in rng.choice(len(EIGHT_PLACES), size=count, replace=False)]
    groups = []
    for index, (eta, phi) in enumerate(places):
        groups += [h_plus(eta, phi, int(rng.integers(40, 300))), photon(eta + 4, phi + 3, int(rng.integers(5, 100))),
                   h_minus(eta - 6, phi + 5, int(rng.integers(20, 39))), neutral(eta + 20, phi - 15, 30 + index)]
    return content(*groups)


RELOCK_GAP = 6  # event slots without any header, so that the fourth miss drops the lock


@cocotb.test()
async def tau_first_events_after_reset_and_relock(dut):
    """Taus in the first event after reset and in the first after a loss of lock and its regain, with the events in
    flight at the loss giving their tau frames."""
    name = "tau_first_events_after_reset_and_relock"
    rng = rng_for(name)
    before, after = 6, 6
    env = await start(dut, name, before + after + RELOCK_GAP + 4)
    await commit_settings(env, PLAIN_STREAM)
    phase0 = max(first_phase0(env), env.cycle + LEAD_IN)
    first = event_list([tau_event(rng) for _ in range(before)], VERTEX_Z0)
    env.plan(generator.stream(first, phase0), exact=True)

    # The candidate event after the gap is not started, the one that confirms it is the first after the relock
    bxs = generator.bx_sequence(st.bx_advance(first[-1].bx, RELOCK_GAP + 1), after + 1)
    second = [generator.EventObjects(bx=bx, vertex=first[0].vertex, **(tau_event(rng) if index else {}))
              for index, bx in enumerate(bxs)]
    again = phase0 + (len(first) + RELOCK_GAP) * st.PERIOD
    env.plan(generator.stream(second, again), exact=True)
    await conclude(env, min_frames=before + after - 1)

    result = env.results[-1]
    losses = [cycle for cycle, kind in result.lock_log if kind == "loss"]
    locks = [cycle for cycle, kind in result.lock_log if kind == "lock"]
    assert losses and len(locks) == 2 and locks[0] < losses[0] < locks[1], f"lock log {result.lock_log}"
    frames = checks.paired_frames(env.segment, result, checks.TAU)
    first_event = result.events[0]
    relocked = next(event for event in result.events if event.phase0 > losses[0])
    assert first_event.bx == first[1].bx and relocked.bx == second[1].bx, (
        f"first events {first_event.bx} and {relocked.bx}, planned {first[1].bx} and {second[1].bx}")
    for event in (first_event, relocked):
        assert len(event.tau.taus) == 3 and event.phase0 in frames, f"phase 0 {event.phase0}: {event.tau}"
        assert frames[event.phase0][1] == event.tau_words
    # The timer starts three more events on misses before the lock drops
    in_flight = [event for event in result.events if event.phase0 < losses[0]]
    assert len(in_flight) == before + 3 and all(event.phase0 in frames for event in in_flight), (
        f"{len(in_flight)} events before the loss, {sum(event.phase0 in frames for event in in_flight)} tau frames")


# TAU SETTINGS UNDER TRAFFIC

COMMIT_EVENTS = 34
FIRST_TAU_SETTINGS = {"TAU_SEED": tau_seed(60), "TAU_CONE": tau_cone(1600, 3000), "TAU_ISO": tau_iso(128)}
SECOND_TAU_SETTINGS = {"TAU_SEED": tau_seed(25), "TAU_CONE": tau_cone(300, 12000), "TAU_ISO": tau_iso(16)}
LATE_SEED = 45


def varied_event(rng):
    """Four seeds with hadrons, photons and neutrals at spread distances, so that every tau setting moves the
    outcome."""
    places = [EIGHT_PLACES[int(index)] for index in rng.choice(len(EIGHT_PLACES), size=4, replace=False)]
    groups = []
    for eta, phi in places:
        groups.append((h_plus if rng.random() < 0.5 else h_minus)(eta, phi, int(rng.integers(30, 250))))
        for _ in range(3):
            distance = rng.integers(5, 45, size=2) * rng.choice([-1, 1], size=2)
            groups.append((h_plus if rng.random() < 0.5 else h_minus)(eta + int(distance[0]), phi + int(distance[1]),
                                                                      int(rng.integers(10, 120))))
        for _ in range(2):
            distance = rng.integers(3, 30, size=2) * rng.choice([-1, 1], size=2)
            groups.append(photon(eta + int(distance[0]), phi + int(distance[1]), int(rng.integers(5, 80))))
        distance = rng.integers(20, 70, size=2) * rng.choice([-1, 1], size=2)
        groups.append(neutral(eta + int(distance[0]), phi + int(distance[1]), int(rng.integers(5, 60))))
    return content(*groups)


def textbook_key(event, config):
    """The textbook taus of the event's slots under the tau settings of config."""
    result = textbook_taus(event.pup_emitted_words, event.pup_emitted, settings_of(config))
    taus = [(tau.seed, tau.members, tau.pt, tau.iso, tau.isolated) for tau in result.taus]
    return taus, result.blocked, result.lost_seeds


def own_key(event):
    return textbook_key(event, event.config)


def field_matters(events, field, old_value):
    """Events whose taus change when the one field goes back to its old value."""
    return [event.phase0 for event in events if textbook_key(event, {**event.config, field: old_value})
            != own_key(event)]


def passes_problems(events, token):
    """The token event and the one before it, whose pass 2 runs beside the token's pass 1, must each give other
    taus under the other's settings, or the run would not show a mix-up of the two."""
    earlier, later = events[token - 1], events[token]
    if later.phase0 - earlier.phase0 != st.PERIOD:
        return [f"events at phase 0 {earlier.phase0} and {later.phase0} are not back to back"]
    problems = []
    if textbook_key(earlier, later.config) == own_key(earlier):
        problems.append(f"the event at phase 0 {earlier.phase0} gives the same taus with the token's settings")
    if textbook_key(later, earlier.config) == own_key(later):
        problems.append(f"the token event at phase 0 {later.phase0} gives the same taus with the earlier settings")
    if not earlier.tau.taus or not later.tau.taus:
        problems.append("an event beside the token has no tau")
    return problems


@cocotb.test()
async def tau_settings_commit_mid_run(dut):
    """TAU_SEED, TAU_CONE and TAU_ISO rewritten by COMMIT under traffic, inside an event and in a phase-0 cycle, so
    that pass 2 of the event before each token runs beside pass 1 of the token's event with other settings. Shadow
    writes are refused while COMMIT_BUSY, one is accepted in the cycle COMMIT_BUSY clears and applied by a third
    COMMIT. Each setting changes the taus of some event, and the other lanes are untouched."""
    name = "tau_settings_commit_mid_run"
    rng = rng_for(name)
    env = await start(dut, name, COMMIT_EVENTS)
    await commit_settings(env, PLAIN_STREAM)
    phase0 = max(first_phase0(env), env.cycle + LEAD_IN)
    events = event_list([varied_event(rng) for _ in range(COMMIT_EVENTS)], VERTEX_Z0)
    env.plan(generator.stream(events, phase0), exact=True)

    # Token inside an event, then writes while busy
    await env.wait_cycle(phase0 + 6 * st.PERIOD + 23)
    await write_settings(env, FIRST_TAU_SETTINGS)
    await env.write(REG["COMMIT"], 1)
    await env.write(REG["TAU_CONE"], tau_cone(100, 200))
    await env.write(REG["TAU_ISO"], tau_iso(1))
    await wait_not_busy(env)

    # Token in a phase-0 cycle, and a shadow write in the first cycle with COMMIT_BUSY low
    await write_settings(env, SECOND_TAU_SETTINGS)
    second = phase0 + 16 * st.PERIOD
    await env.access_at(second, True, REG["COMMIT"], 1)
    await env.access_at(second + LATENCY - 1, True, REG["TAU_SEED"], tau_seed(LATE_SEED))
    third = phase0 + 24 * st.PERIOD + 17
    await env.access_at(third, True, REG["COMMIT"], 1)
    await env.wait_cycle(third + 4)
    await wait_not_busy(env)
    await conclude(env, min_frames=COMMIT_EVENTS - 4)

    commits, refused, writes = lr.refused_and_commits(env)
    late = [refused for cycle, address, refused in writes if cycle == second + LATENCY - 1]
    assert len(commits) == 4 and commits[2:] == [second, third], f"COMMIT accepted at cycles {commits}"
    assert refused == [REG["TAU_CONE"], REG["TAU_ISO"]], f"refused writes {[hex(item) for item in refused]}"
    assert late == [False], "the TAU_SEED write in the cycle COMMIT_BUSY clears was refused"

    result = env.results[-1]
    events = result.events
    first_values = {"tau_seed_threshold": 60, "signal_dr2": 1600, "iso_dr2": 3000, "rel_iso": 128}
    second_values = {"tau_seed_threshold": 25, "signal_dr2": 300, "iso_dr2": 12000, "rel_iso": 16}
    problems, first_events, first_token = token_problems(events, commits[1], first_values, until=second)
    more, second_events, second_token = token_problems(events, second, second_values, until=third)
    problems += more
    more, _, third_token = token_problems(events, third, {**second_values, "tau_seed_threshold": LATE_SEED})
    problems += more
    if second_token is not None and events[second_token].phase0 != second:
        problems.append(f"the COMMIT in the phase-0 cycle {second} did not give the token to that event")
    for token in (first_token, second_token, third_token):
        if token:
            problems += passes_problems(events, token)

    # Each setting changes some event's taus
    for field in TAU_FIELDS:
        changed = field_matters(first_events, field, events[0].config[field])
        changed += field_matters(second_events, field, first_values[field])
        if not changed:
            problems.append(f"no event changes its taus with {field}")
        dut._log.info("%s changes the taus of %d events", field, len(changed))

    # Against the same traffic without the writes
    trace = env.trace(env.segment, env.segment.end_cycle)
    trace.apb = [access for access in trace.apb if not access[1] or access[2] != REG["COMMIT"] or
                 access[0] < commits[1]]
    plain = Model().run(trace)
    if plain.frames != result.frames or plain.pup_frames != result.pup_frames or plain.jet_frames != result.jet_frames:
        problems.append("the tau settings changed a main, PUPPI or jet frame")
    changed = [event.phase0 for event, other in zip(events, plain.events) if event.tau_words != other.tau_words]
    if len(changed) < 10 or changed[0] < commits[1]:
        problems.append(f"tau frames changed at phase 0 {changed[:5]}, COMMIT at {commits[1]}")
    assert not problems, f"{len(problems)} check(s) failed, first: {problems[0]}"


# BACKPRESSURE

# The first stall starts on a tau header, so the next decision sees exactly 10 words and the one after 11
TAU_STALLS = [(3 * st.PERIOD, 84), (14 * st.PERIOD + 20, 300)]


def tau_decisions(result, transfers):
    return lr.buffer_decisions(result, transfers, checks.TAU)


def tau_flag_problems(env):
    return lr.flag_problems(env, checks.TAU, checks.tau_header_fields)


async def stall_run(dut, name, main=(), pup=(), jet=(), tau=(), tau_pauses=()):
    stalls = {checks.OUT: main, checks.PUP: pup, checks.JET: jet, checks.TAU: tau}
    return await lr.stall_run(dut, name, conclude, stalls, {checks.TAU: tau_pauses})


@cocotb.test()
async def taus_from_dropped_pup_frames(dut):
    """Long stalls on the PUPPI lane drop PUPPI frames, and the tau frames of those events still carry their taus,
    unflagged and at phase 0 plus 381."""
    env, values = await stall_run(dut, "taus_from_dropped_pup_frames", pup=LONG_STALLS)
    result = env.results[-1]
    lost = [event for event in result.events if event.pup_dropped]
    frames = checks.paired_frames(env.segment, result, checks.TAU)
    with_taus = [event for event in lost if event.phase0 in frames and event.tau.taus]
    assert len(with_taus) >= 2, f"{len(with_taus)} events with taus among {len(lost)} dropped PUPPI frames"

    problems = latency_problems(env, checks.TAU, TAU_LATENCY, "tau lane")
    problems += latency_problems(env, checks.JET, JET_LATENCY, "jet lane")
    problems += latency_problems(env, checks.OUT, LATENCY, "main lane")
    for event in lost:
        words = frames[event.phase0][1] if event.phase0 in frames else None
        if words is None or words != event.tau_words:
            problems.append(f"tau frame of phase 0 {event.phase0} missing or not the model's")
        elif checks.tau_header_fields(words[0])["emitted"] != event.pup_emitted:
            problems.append(f"tau header of phase 0 {event.phase0} does not carry the PUPPI emitted count")
    flagged = [cycle for cycle, words in env.frames(checks.TAU) if checks.tau_header_fields(words[0])["dropped"]]
    if flagged:
        problems.append(f"tau headers flagged as dropped at cycles {flagged}")
    counts = (values["PUP_FRAMES_DROPPED"], values["TAU_FRAMES_DROPPED"], values["TAU_FRAMES"])
    if counts != (len(lost), 0, len(decided(result, checks.TAU))):
        problems.append(f"PUP_FRAMES_DROPPED, TAU_FRAMES_DROPPED, TAU_FRAMES read {counts}")
    assert not problems, f"{len(problems)} check(s) failed, first: {problems[0]}"
    dut._log.info("%d PUPPI frames dropped, %d of their tau frames carry taus", len(lost), len(with_taus))


@cocotb.test()
async def tau_lane_stalls_drop_frames(dut):
    """Stalls on the tau lane alone: a decision with exactly 10 words waiting writes its frame, one with 11 drops
    it, drops are flagged in the next tau header and counted, and the other lanes keep their latency."""
    env, values = await stall_run(dut, "tau_lane_stalls_drop_frames", tau=TAU_STALLS)
    result = env.results[-1]
    decisions = tau_decisions(result, [cycle for cycle, _, _ in env.segment.tau])
    model = [not event.tau_dropped for event in decided(result, checks.TAU)]
    assert [written for written, _ in decisions] == model, "the model's tau drops differ from the buffer rule"
    tau_drops = drops(result, checks.TAU)
    assert len(tau_drops) >= 2, f"the tau lane drops {len(tau_drops)} frames"
    waiting = {(written, count) for written, count in decisions}
    assert (True, TAU_BUFFER_LIMIT) in waiting and (False, TAU_BUFFER_LIMIT + 1) in waiting, (
        f"no decision at 10 words written and 11 dropped: {sorted(waiting)}")

    problems = tau_flag_problems(env)
    problems += latency_problems(env, checks.OUT, LATENCY, "main lane")
    problems += latency_problems(env, checks.PUP, LATENCY, "PUPPI lane")
    problems += latency_problems(env, checks.JET, JET_LATENCY, "jet lane")
    counts = (values["FRAMES_DROPPED"], values["PUP_FRAMES_DROPPED"], values["JET_FRAMES_DROPPED"],
              values["TAU_FRAMES_DROPPED"])
    if counts != (0, 0, 0, len(tau_drops)):
        problems.append(f"FRAMES_DROPPED, PUP_FRAMES_DROPPED, JET_FRAMES_DROPPED, TAU_FRAMES_DROPPED read {counts}")
    assert not problems, f"{len(problems)} check(s) failed, first: {problems[0]}"


@cocotb.test()
async def all_four_lanes_stall(dut):
    """Different long stalls on the four lanes and short pauses on the tau lane, each lane dropping, flagging and
    counting its own frames."""
    name = "all_four_lanes_stall"
    pauses = [int(cycle) for cycle in rng_for(name).choice(20 * st.PERIOD, size=40, replace=False)]
    env, values = await stall_run(dut, name, main=[(3 * st.PERIOD + 5, 150), (20 * st.PERIOD, 300)],
                                  pup=[(7 * st.PERIOD + 11, 200), (16 * st.PERIOD + 30, 120)],
                                  jet=[(5 * st.PERIOD, 90), (11 * st.PERIOD + 7, 260)],
                                  tau=[(9 * st.PERIOD + 3, 110), (13 * st.PERIOD + 21, 240)], tau_pauses=pauses)
    result = env.results[-1]
    lanes = {lane.label: drops(result, lane) for lane in (checks.OUT, checks.PUP, checks.JET, checks.TAU)}
    assert all(lanes.values()), f"drops per lane {lanes}"
    sets = {frozenset(phase0s) for phase0s in lanes.values()}
    assert len(sets) == 4, f"two lanes dropped the same events: {lanes}"
    decisions = tau_decisions(result, [cycle for cycle, _, _ in env.segment.tau])
    assert [written for written, _ in decisions] == [not event.tau_dropped for event in decided(result, checks.TAU)]

    problems = tau_flag_problems(env)
    counts = (values["FRAMES_DROPPED"], values["PUP_FRAMES_DROPPED"], values["JET_FRAMES_DROPPED"],
              values["TAU_FRAMES_DROPPED"])
    if counts != tuple(len(phase0s) for phase0s in lanes.values()):
        problems.append(f"FRAMES_DROPPED, PUP_FRAMES_DROPPED, JET_FRAMES_DROPPED, TAU_FRAMES_DROPPED read {counts}")
    assert not problems, f"{len(problems)} check(s) failed, first: {problems[0]}"


# RESET

RESET_EVENTS = 14
RESET_AT_EVENT = 9
RESET_PHASE = 320  # inside pass 2 of the event, and pass 1 of the next
AFTER_RESET_CONE = tau_cone(900, 5000)


@cocotb.test()
async def tau_reset_mid_traffic(dut):
    """Reset during pass 2 of an event while a tau word waits on the stalled tau lane, then a TAU_CONE write and a
    link header in the first cycle after reset, committed, and tau traffic again, bit-exact on every lane."""
    name = "tau_reset_mid_traffic"
    rng = rng_for(name)
    env, watch = lr.reset_env(dut, name, RESET_EVENTS, checks.TAU)
    watch.start()
    await env.start()
    await commit_settings(env, PLAIN_STREAM)
    phase0 = max(first_phase0(env), env.cycle + LEAD_IN)
    env.plan(generator.stream(event_list([tau_event(rng) for _ in range(RESET_EVENTS)], VERTEX_Z0), phase0),
             exact=True)

    moment = phase0 + RESET_AT_EVENT * st.PERIOD + RESET_PHASE
    env.set_tau_pause(stalls_at([(moment - 40, 80)]))
    held, ready = await lr.reset_in_traffic(env, rng, checks.TAU, moment, "TAU_CONE", AFTER_RESET_CONE,
                                            "TAU_FRAMES")
    reset_cycle = env.segments[0].end_cycle

    # PLAIN_STREAM is lost with the reset, so the events after it run from the reset values and the written cone
    later = event_list([tau_event(rng) for _ in range(RESET_EVENTS)], VERTEX_Z0)
    env.plan(generator.stream(later, first_phase0(env)), exact=True)
    await conclude(env, min_frames=10)

    problems = lr.reset_problems(env, watch, checks.TAU, held, ready, "TAU_CONE", AFTER_RESET_CONE)
    before = env.results[0].events
    in_pass_two = [event.phase0 for event in before
                   if event.phase0 + PASS_TWO[0] <= reset_cycle <= event.phase0 + PASS_TWO[1]]
    if not in_pass_two:
        problems.append(f"no event was in pass 2 at the reset in cycle {reset_cycle}")
    after = env.results[-1].events
    if any((event.config["signal_dr2"], event.config["iso_dr2"]) != (900, 5000) for event in after):
        problems.append("the model does not run every event after the reset with the written cone")
    if not any(event.tau.taus for event in after[:2]):
        problems.append("the first events after the reset have no tau")
    assert not problems, f"{len(problems)} check(s) failed, first: {problems[0]}"


@cocotb.test()
async def tau_random_initial_state(dut):
    """Every flop and memory starts from a random value, the tau settings and counters are read back and physics
    traffic follows, bit-exact on every lane."""
    addresses = (REG["TAU_SEED"], REG["TAU_CONE"], REG["TAU_ISO"], COUNTERS["TAU_FRAMES"], COUNTERS["TAU_TAUS"],
                 COUNTERS["TAU_LOST_SEEDS"])
    env = await lr.random_initial_state(dut, "tau_random_initial_state", addresses, conclude)
    taus = sum(len(event.tau.taus) for event in env.results[-1].events)
    assert taus >= 10, f"the physics events give {taus} taus"


CASES = [*DIRECTED, "tau_first_events_after_reset_and_relock", "tau_settings_commit_mid_run",
         "taus_from_dropped_pup_frames", "tau_lane_stalls_drop_frames", "all_four_lanes_stall",
         "tau_reset_mid_traffic"]


@pytest.mark.parametrize("case", list(DIRECTED))
def test_tau_case_on_model(case):
    """The directed cases and their checks on the model alone."""
    model_only(case)


@pytest.mark.parametrize("case", CASES)
def test_top_tau(case):
    run_module(__name__, case)


def test_top_tau_xrand():
    run_module(__name__, "tau_random_initial_state", build="sim_xrand", random_init=True)
