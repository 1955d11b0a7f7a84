import math
import struct
import zlib
from dataclasses import dataclass, field

from .formats import (FLAG_NAMES, JET_FRAME_WORDS, JET_HEADER_TAG, JET_SLOTS, JET_TRAILER_TAG, get_field, get_signed,
                      put_field, put_signed, unpack_candidate)
from .region import wrap_phi

DIFF_CLAMP = 256
JET_PT_MAX = 0xFFFF
HT_BITS = 20
MHT_MAX = (1 << 20) - 1
MH_SHIFT = 6              # products of pt and a table entry to MHX and MHY
TRIG_ONE = 16384
QUARTER_TURN = 23040      # pi/2 in pi/720/64
CORDIC_ANGLES = (11520, 6801, 3593, 1824, 916, 458, 229, 115, 57, 29, 14, 7)
CORDIC_GAIN = 39797
CORDIC_GAIN_SHIFT = 24
ANGLE_FRACTION = 6


def round_half_away(value):
    magnitude = math.floor(abs(value) + 0.5)
    return magnitude if value >= 0 else -magnitude


QUARTER_WAVE = tuple(round_half_away(TRIG_ONE * math.cos(n * math.pi / 720)) for n in range(361))


# INPUT
@dataclass(frozen=True)
class JetInput:
    slot: int
    pt: int
    eta: int
    phi: int


def jet_inputs(slot_words, emitted):
    """Valid slots of a PUPPI frame, which are the first emitted ones."""
    inputs = []
    for slot, word in enumerate(list(slot_words)[:emitted]):
        fields = unpack_candidate(word)
        inputs.append(JetInput(slot, fields.pt, fields.eta, fields.phi))
    return inputs


# CONE
def clamp_difference(value):
    return max(-DIFF_CLAMP, min(DIFF_CLAMP, value))


def delta_r2(eta, phi, seed_eta, seed_phi):
    deta = clamp_difference(eta - seed_eta)
    dphi = clamp_difference(wrap_phi(phi - seed_phi))
    return deta * deta + dphi * dphi


# CLUSTERING
@dataclass
class Jet:
    eta: int
    phi: int
    constituents: list = field(default_factory=list)   # slots, the seed first
    total: int = 0                                     # pt sum before saturation
    ht: bool = False

    @property
    def pt(self):
        return min(self.total, JET_PT_MAX)

    @property
    def saturated(self):
        return self.total > JET_PT_MAX

    @property
    def count(self):
        return len(self.constituents)


@dataclass
class JetOutcome:
    jets: list
    unclustered: list             # slots
    lost_seeds: list              # slots, a subset of unclustered
    ht: int = 0
    sx: int = 0
    sy: int = 0
    mhx: int = 0
    mhy: int = 0
    mht: int = 0
    mht_phi: int = 0
    ht_jets: int = 0


def cluster(inputs, config):
    jets, unclustered, lost = [], [], []
    for item in inputs:
        home = next((jet for jet in jets
                     if delta_r2(item.eta, item.phi, jet.eta, jet.phi) <= config["cone_dr2"]), None)
        if home is not None:
            home.constituents.append(item.slot)
            home.total += item.pt
            continue

        if item.pt >= config["seed_threshold"]:
            if len(jets) < JET_SLOTS:
                jets.append(Jet(eta=item.eta, phi=item.phi, constituents=[item.slot], total=item.pt))
                continue
            lost.append(item.slot)
        unclustered.append(item.slot)
    return jets, unclustered, lost


# SUMS
def cos_sin(phi):
    magnitude = abs(phi)
    cosine = QUARTER_WAVE[magnitude] if magnitude <= 360 else -QUARTER_WAVE[720 - magnitude]
    sine = QUARTER_WAVE[abs(360 - magnitude)]
    return cosine, -sine if phi < 0 else sine


def quadrant_fold(mhx, mhy):
    if mhx >= 0:
        return mhx, mhy, 0
    if mhy >= 0:
        return mhy, -mhx, QUARTER_TURN
    return -mhy, mhx, -QUARTER_TURN


def cordic(mhx, mhy):
    """MHT magnitude and phi of (MHX, MHY), and the final x and z."""
    x, y, z = quadrant_fold(mhx, mhy)
    for step, angle in enumerate(CORDIC_ANGLES):
        if y >= 0:
            x, y, z = x + (y >> step), y - (x >> step), z + angle
        else:
            x, y, z = x - (y >> step), y + (x >> step), z - angle
    magnitude = min(MHT_MAX, (x * CORDIC_GAIN + (1 << (CORDIC_GAIN_SHIFT - 1))) >> CORDIC_GAIN_SHIFT)
    phi = wrap_phi((z + (1 << (ANGLE_FRACTION - 1))) >> ANGLE_FRACTION)
    return magnitude, phi, x, z


def is_ht_jet(jet, config):
    return jet.pt >= config["ht_threshold"] and abs(jet.eta) <= config["ht_eta"]


def run_jets(slot_words, emitted, config):
    """Jets, sums and counts of one event from its PUPPI slots."""
    jets, unclustered, lost = cluster(jet_inputs(slot_words, emitted), config)
    outcome = JetOutcome(jets=jets, unclustered=unclustered, lost_seeds=lost)
    for jet in jets:
        jet.ht = is_ht_jet(jet, config)
        if not jet.ht:
            continue
        cosine, sine = cos_sin(jet.phi)
        outcome.ht += jet.pt
        outcome.sx += jet.pt * cosine
        outcome.sy += jet.pt * sine
        outcome.ht_jets += 1
    outcome.mhx = (-outcome.sx) >> MH_SHIFT
    outcome.mhy = (-outcome.sy) >> MH_SHIFT
    outcome.mht, outcome.mht_phi, _x, _z = cordic(outcome.mhx, outcome.mhy)
    return outcome


# FRAME WORDS
@dataclass(frozen=True)
class JetWord:
    pt: int
    eta: int
    phi: int
    count: int
    saturated: int = 0
    ht: int = 0


@dataclass(frozen=True)
class JetHeader:
    bx: int
    jets: int
    lost_seed: int
    emitted: int              # PUPPI emitted count
    flags: tuple              # per link, five bits in FLAG_NAMES order
    vtx_missing: int
    dropped: int
    halo_minus: int = 0
    halo_plus: int = 0
    tag: int = JET_HEADER_TAG


@dataclass(frozen=True)
class JetSums:
    ht: int
    mht: int
    mht_phi: int
    ht_jets: int
    mhx: int
    mhy: int


@dataclass(frozen=True)
class JetTrailer:
    unclustered: int
    lost_seeds: int
    crc: int
    tag: int = JET_TRAILER_TAG


def pack_jet_word(word):
    return (put_field(word.pt, 0, 16, "pt") | put_signed(word.eta, 16, 12, "eta") | put_signed(word.phi, 28, 11, "phi")
            | put_field(word.count, 39, 6, "count") | put_field(int(word.saturated), 45, 1, "saturated")
            | put_field(int(word.ht), 46, 1, "ht"))


def unpack_jet_word(word):
    return JetWord(pt=get_field(word, 0, 16), eta=get_signed(word, 16, 12), phi=get_signed(word, 28, 11),
                   count=get_field(word, 39, 6), saturated=get_field(word, 45, 1), ht=get_field(word, 46, 1))


def pack_jet_header(header):
    word = (put_field(header.bx, 0, 12, "bx") | put_field(header.jets, 16, 5, "jets")
            | put_field(header.lost_seed, 23, 1, "lost_seed") | put_field(header.emitted, 24, 7, "emitted")
            | put_field(header.vtx_missing, 52, 1, "vtx_missing") | put_field(header.dropped, 53, 1, "dropped")
            | put_field(header.halo_minus, 54, 1, "halo_minus") | put_field(header.halo_plus, 55, 1, "halo_plus")
            | put_field(header.tag, 56, 8, "tag"))
    for link, bits in enumerate(header.flags):
        for position, bit in enumerate(bits):
            word |= put_field(bit, 32 + 5 * link + position, 1, FLAG_NAMES[position])
    return word


def unpack_jet_header(word):
    flags = tuple(tuple(get_field(word, 32 + 5 * link + position, 1) for position in range(5)) for link in range(4))
    return JetHeader(bx=get_field(word, 0, 12), jets=get_field(word, 16, 5), lost_seed=get_field(word, 23, 1),
                     emitted=get_field(word, 24, 7), flags=flags, vtx_missing=get_field(word, 52, 1),
                     dropped=get_field(word, 53, 1), halo_minus=get_field(word, 54, 1),
                     halo_plus=get_field(word, 55, 1), tag=get_field(word, 56, 8))


def pack_jet_sums(sums):
    first = (put_field(sums.ht, 0, HT_BITS, "ht") | put_field(sums.mht, 20, 20, "mht")
             | put_signed(sums.mht_phi, 40, 11, "mht_phi") | put_field(sums.ht_jets, 51, 5, "ht_jets"))
    second = put_signed(sums.mhx, 0, 32, "mhx") | put_signed(sums.mhy, 32, 32, "mhy")
    return first, second


def unpack_jet_sums(first, second):
    return JetSums(ht=get_field(first, 0, HT_BITS), mht=get_field(first, 20, 20), mht_phi=get_signed(first, 40, 11),
                   ht_jets=get_field(first, 51, 5), mhx=get_signed(second, 0, 32), mhy=get_signed(second, 32, 32))


def pack_jet_trailer(trailer):
    return (put_field(trailer.unclustered, 0, 8, "unclustered") | put_field(trailer.lost_seeds, 8, 8, "lost_seeds")
            | put_field(trailer.tag, 24, 8, "tag") | put_field(trailer.crc, 32, 32, "crc"))


def unpack_jet_trailer(word):
    return JetTrailer(unclustered=get_field(word, 0, 8), lost_seeds=get_field(word, 8, 8),
                      crc=get_field(word, 32, 32), tag=get_field(word, 24, 8))


# FRAME
def jet_frame_crc(words):
    data = b"".join(struct.pack("<Q", word) for word in words[:JET_FRAME_WORDS - 1])
    return zlib.crc32(data + struct.pack("<I", words[JET_FRAME_WORDS - 1] & 0xFFFFFFFF))


def outcome_sums(outcome):
    return JetSums(ht=outcome.ht, mht=outcome.mht, mht_phi=outcome.mht_phi, ht_jets=outcome.ht_jets,
                   mhx=outcome.mhx, mhy=outcome.mhy)


def build_jet_frame(bx, outcome, emitted, link_flags, vtx_missing, dropped, halo_flags=None):
    """The 20 words of a jet frame. emitted is the PUPPI emitted count of the event."""
    flags = tuple(tuple(int(link_flags[link][name]) for name in FLAG_NAMES) for link in range(4))
    halo_flags = halo_flags or {}
    header = pack_jet_header(JetHeader(bx=bx, jets=len(outcome.jets), lost_seed=int(bool(outcome.lost_seeds)),
                                       emitted=emitted, flags=flags, vtx_missing=int(vtx_missing),
                                       dropped=int(dropped), halo_minus=int(halo_flags.get("minus", False)),
                                       halo_plus=int(halo_flags.get("plus", False))))
    jets = [pack_jet_word(JetWord(pt=jet.pt, eta=jet.eta, phi=jet.phi, count=jet.count,
                                  saturated=int(jet.saturated), ht=int(jet.ht))) for jet in outcome.jets]
    jets += [0] * (JET_SLOTS - len(jets))
    trailer = pack_jet_trailer(JetTrailer(unclustered=len(outcome.unclustered), lost_seeds=len(outcome.lost_seeds),
                                          crc=0))
    words = [header] + jets + list(pack_jet_sums(outcome_sums(outcome))) + [trailer]
    words[-1] |= jet_frame_crc(words) << 32
    return words
