"""Hadronic taus of one event, built from the slots of its PUPPI frame.

Entry points:

- run_taus(slot_words, emitted, config) returns a TauOutcome with the seeds,
  blocked and lost seed slots and one Tau per seed, in seed order.
- build_tau_frame(bx, outcome, emitted, link_flags, vtx_missing, dropped,
  halo_flags) returns the 10 words of the tau frame, CRC included.
- unpack_tau_header, unpack_tau_word and unpack_tau_trailer decode frame words.
"""

import struct
import zlib
from dataclasses import dataclass, field

from .formats import (FLAG_NAMES, ID_EMINUS, ID_EPLUS, ID_HMINUS, ID_HPLUS, ID_PHOTON, TAU_FRAME_WORDS,
                      TAU_HEADER_TAG, TAU_SLOTS, TAU_TRAILER_TAG, get_field, get_signed, put_field, put_signed,
                      unpack_candidate)
from .jets import delta_r2

TAU_PT_MAX = 0xFFFF
TAU_ISO_MAX = 0x1FFF
COUNT_FIELD_MAX = 7
CHARGE_MIN, CHARGE_MAX = -4, 3
REL_ISO_ONE = 256

CHARGED_HADRONS = (ID_HMINUS, ID_HPLUS)
STRIP_IDS = (ID_PHOTON, ID_EMINUS, ID_EPLUS)
SIGNAL_IDS = CHARGED_HADRONS + STRIP_IDS

MODE_ONE_PRONG = 0
MODE_ONE_PRONG_STRIP = 1
MODE_THREE_PRONG = 2
MODE_OTHER = 3


# INPUT
@dataclass(frozen=True)
class TauInput:
    slot: int
    pt: int
    eta: int
    phi: int
    pid: int


def tau_inputs(slot_words, emitted):
    """Valid slots of a PUPPI frame, which are the first emitted ones."""
    inputs = []
    for slot, word in enumerate(list(slot_words)[:emitted]):
        fields = unpack_candidate(word)
        inputs.append(TauInput(slot, fields.pt, fields.eta, fields.phi, fields.pid))
    return inputs


def in_signal_cone(item, seed, config):
    return delta_r2(item.eta, item.phi, seed.eta, seed.phi) <= config["signal_dr2"]


def in_isolation_cone(item, seed, config):
    return delta_r2(item.eta, item.phi, seed.eta, seed.phi) <= config["iso_dr2"]


# SEEDS
def find_seeds(inputs, config):
    """Pass 1: (seeds, blocked, lost), each a list of TauInput in slot order."""
    seeds, blocked, lost = [], [], []
    for item in inputs:
        if item.pid not in CHARGED_HADRONS or item.pt < config["tau_seed_threshold"]:
            continue
        if any(in_signal_cone(item, seed, config) for seed in seeds):
            blocked.append(item)
        elif len(seeds) < TAU_SLOTS:
            seeds.append(item)
        else:
            lost.append(item)
    return seeds, blocked, lost


# TAUS
def decay_mode(prongs, strips):
    if prongs == 1:
        return MODE_ONE_PRONG if strips == 0 else MODE_ONE_PRONG_STRIP
    if prongs == 3:
        return MODE_THREE_PRONG
    return MODE_OTHER


def passes_isolation(pt, iso, rel_iso):
    return iso * REL_ISO_ONE <= pt * rel_iso


@dataclass
class Tau:
    seed: int                     # slot of the seed
    eta: int
    phi: int
    members: list = field(default_factory=list)    # signal slots in slot order, the seed among them
    total: int = 0                # signal pt sum before saturation
    prongs: int = 0               # exact counts
    charge: int = 0
    strips: int = 0
    iso_total: int = 0            # isolation sum before saturation
    isolated: bool = False

    @property
    def pt(self):
        return min(self.total, TAU_PT_MAX)

    @property
    def iso(self):
        return min(self.iso_total, TAU_ISO_MAX)

    @property
    def mode(self):
        return decay_mode(self.prongs, self.strips)


@dataclass
class TauOutcome:
    taus: list                    # Tau per seed, in seed order
    blocked: list                 # slots of blocked seed candidates
    lost_seeds: list              # slots

    @property
    def seeds(self):
        return [tau.seed for tau in self.taus]

    @property
    def isolated_count(self):
        return sum(tau.isolated for tau in self.taus)


def build_taus(inputs, seeds, config):
    """Pass 2: one Tau per seed over every valid slot."""
    taus = [Tau(seed=seed.slot, eta=seed.eta, phi=seed.phi) for seed in seeds]
    owner = {}
    for item in inputs:
        if item.pid not in SIGNAL_IDS:
            continue
        index = next((index for index, seed in enumerate(seeds) if in_signal_cone(item, seed, config)), None)
        if index is None:
            continue
        tau = taus[index]
        owner[item.slot] = index
        tau.members.append(item.slot)
        tau.total += item.pt
        if item.pid in CHARGED_HADRONS:
            tau.prongs += 1
            tau.charge += 1 if item.pid == ID_HPLUS else -1
        else:
            tau.strips += 1

    for index, (tau, seed) in enumerate(zip(taus, seeds)):
        tau.iso_total = sum(item.pt for item in inputs
                            if owner.get(item.slot) != index and in_isolation_cone(item, seed, config))
        tau.isolated = passes_isolation(tau.pt, tau.iso, config["rel_iso"])
    return taus


def run_taus(slot_words, emitted, config):
    """Seeds, taus and counts of one event from its PUPPI slots."""
    inputs = tau_inputs(slot_words, emitted)
    seeds, blocked, lost = find_seeds(inputs, config)
    return TauOutcome(taus=build_taus(inputs, seeds, config), blocked=[item.slot for item in blocked],
                      lost_seeds=[item.slot for item in lost])


# FRAME WORDS
@dataclass(frozen=True)
class TauWord:
    pt: int
    eta: int
    phi: int
    prongs: int
    charge: int
    strips: int
    mode: int
    isolated: int
    iso: int


@dataclass(frozen=True)
class TauHeader:
    bx: int
    taus: int
    isolated: int
    lost_seed: int
    emitted: int              # PUPPI emitted count
    flags: tuple              # per link, five bits in FLAG_NAMES order
    vtx_missing: int
    dropped: int
    halo_minus: int = 0
    halo_plus: int = 0
    tag: int = TAU_HEADER_TAG


@dataclass(frozen=True)
class TauTrailer:
    lost_seeds: int
    crc: int
    tag: int = TAU_TRAILER_TAG


def tau_word(tau):
    """Frame fields of a tau, with the counts saturated and the charge clamped."""
    return TauWord(pt=tau.pt, eta=tau.eta, phi=tau.phi, prongs=min(tau.prongs, COUNT_FIELD_MAX),
                   charge=max(CHARGE_MIN, min(CHARGE_MAX, tau.charge)), strips=min(tau.strips, COUNT_FIELD_MAX),
                   mode=tau.mode, isolated=int(tau.isolated), iso=tau.iso)


def pack_tau_word(word):
    return (put_field(word.pt, 0, 16, "pt") | put_signed(word.eta, 16, 12, "eta") | put_signed(word.phi, 28, 11, "phi")
            | put_field(word.prongs, 39, 3, "prongs") | put_signed(word.charge, 42, 3, "charge")
            | put_field(word.strips, 45, 3, "strips") | put_field(word.mode, 48, 2, "mode")
            | put_field(word.isolated, 50, 1, "isolated") | put_field(word.iso, 51, 13, "iso"))


def unpack_tau_word(word):
    return TauWord(pt=get_field(word, 0, 16), eta=get_signed(word, 16, 12), phi=get_signed(word, 28, 11),
                   prongs=get_field(word, 39, 3), charge=get_signed(word, 42, 3), strips=get_field(word, 45, 3),
                   mode=get_field(word, 48, 2), isolated=get_field(word, 50, 1), iso=get_field(word, 51, 13))


def pack_tau_header(header):
    word = (put_field(header.bx, 0, 12, "bx") | put_field(header.taus, 12, 4, "taus")
            | put_field(header.isolated, 16, 4, "isolated") | put_field(header.lost_seed, 23, 1, "lost_seed")
            | put_field(header.emitted, 24, 7, "emitted") | put_field(header.vtx_missing, 52, 1, "vtx_missing")
            | put_field(header.dropped, 53, 1, "dropped") | put_field(header.halo_minus, 54, 1, "halo_minus")
            | put_field(header.halo_plus, 55, 1, "halo_plus") | put_field(header.tag, 56, 8, "tag"))
    for link, bits in enumerate(header.flags):
        for position, bit in enumerate(bits):
            word |= put_field(bit, 32 + 5 * link + position, 1, FLAG_NAMES[position])
    return word


def unpack_tau_header(word):
    flags = tuple(tuple(get_field(word, 32 + 5 * link + position, 1) for position in range(5)) for link in range(4))
    return TauHeader(bx=get_field(word, 0, 12), taus=get_field(word, 12, 4), isolated=get_field(word, 16, 4),
                     lost_seed=get_field(word, 23, 1), emitted=get_field(word, 24, 7), flags=flags,
                     vtx_missing=get_field(word, 52, 1), dropped=get_field(word, 53, 1),
                     halo_minus=get_field(word, 54, 1), halo_plus=get_field(word, 55, 1), tag=get_field(word, 56, 8))


def pack_tau_trailer(trailer):
    return (put_field(trailer.lost_seeds, 0, 8, "lost_seeds") | put_field(trailer.tag, 24, 8, "tag")
            | put_field(trailer.crc, 32, 32, "crc"))


def unpack_tau_trailer(word):
    return TauTrailer(lost_seeds=get_field(word, 0, 8), crc=get_field(word, 32, 32), tag=get_field(word, 24, 8))


# FRAME
def tau_frame_crc(words):
    data = b"".join(struct.pack("<Q", word) for word in words[:TAU_FRAME_WORDS - 1])
    return zlib.crc32(data + struct.pack("<I", words[TAU_FRAME_WORDS - 1] & 0xFFFFFFFF))


def build_tau_frame(bx, outcome, emitted, link_flags, vtx_missing, dropped, halo_flags=None):
    """The 10 words of a tau frame. emitted is the PUPPI emitted count of the event."""
    flags = tuple(tuple(int(link_flags[link][name]) for name in FLAG_NAMES) for link in range(4))
    halo_flags = halo_flags or {}
    header = pack_tau_header(TauHeader(bx=bx, taus=len(outcome.taus), isolated=outcome.isolated_count,
                                       lost_seed=int(bool(outcome.lost_seeds)), emitted=emitted, flags=flags,
                                       vtx_missing=int(vtx_missing), dropped=int(dropped),
                                       halo_minus=int(halo_flags.get("minus", False)),
                                       halo_plus=int(halo_flags.get("plus", False))))
    taus = [pack_tau_word(tau_word(tau)) for tau in outcome.taus]
    taus += [0] * (TAU_SLOTS - len(taus))
    trailer = pack_tau_trailer(TauTrailer(lost_seeds=len(outcome.lost_seeds), crc=0))
    words = [header] + taus + [trailer]
    words[-1] |= tau_frame_crc(words) << 32
    return words
