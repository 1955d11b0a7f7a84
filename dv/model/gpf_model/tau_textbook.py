import zlib
from dataclasses import dataclass, field

import numpy as np

MAX_TAUS = 8
CLAMP = 256
PHI_TURN = 1440
PT_LIMIT = 65535
ISO_LIMIT = 8191
COUNT_LIMIT = 7
CHARGE_LOW, CHARGE_HIGH = -4, 3
FRAME_WORDS = 10
HEADER_TAG = 0xE1
TRAILER_TAG = 0x1E

PHOTON, H_MINUS, H_PLUS, E_MINUS, E_PLUS = 1, 2, 3, 4, 5
SIGNAL_IDS = (PHOTON, H_MINUS, H_PLUS, E_MINUS, E_PLUS)
PRONG_IDS = (H_MINUS, H_PLUS)
STRIP_IDS = (PHOTON, E_MINUS, E_PLUS)

ONE_PRONG, ONE_PRONG_STRIP, THREE_PRONGS, OTHER_MODE = range(4)

# Reset values of TAU_SEED, TAU_CONE and TAU_ISO
RESET_SETTINGS = {"seed_threshold": 20, "signal_dr2": 525, "iso_dr2": 8404, "rel_iso": 64}

# Names of the tau settings in a model event's configuration, by the register field they hold
CONFIG_NAMES = {"seed_threshold": "tau_seed_threshold", "signal_dr2": "signal_dr2", "iso_dr2": "iso_dr2",
                "rel_iso": "rel_iso"}


@dataclass
class TextbookTau:
    seed: int                 # slot
    eta: int
    phi: int
    members: tuple            # signal slots in slot order, the seed among them
    isolation: tuple          # slots counted in iso
    pt: int                   # saturated
    iso: int                  # saturated
    prongs: int               # exact counts
    charge: int
    strips: int
    mode: int
    isolated: bool

    def word(self):
        """The tau word with its fields saturated or clamped as the lane carries them."""
        prongs = min(self.prongs, COUNT_LIMIT)
        charge = max(CHARGE_LOW, min(CHARGE_HIGH, self.charge))
        strips = min(self.strips, COUNT_LIMIT)
        return (self.pt | (self.eta & 0xFFF) << 16 | (self.phi & 0x7FF) << 28 | prongs << 39 | (charge & 0x7) << 42
                | strips << 45 | self.mode << 48 | int(self.isolated) << 50 | self.iso << 51)


@dataclass
class TextbookTaus:
    taus: list
    blocked: tuple            # slots
    lost_seeds: tuple         # slots
    problems: list = field(default_factory=list)

    @property
    def isolated(self):
        return sum(tau.isolated for tau in self.taus)


# INPUT
def slot_arrays(slot_words, emitted):
    """pt, eta, phi and id of the valid slots as int64 arrays."""
    words = np.array([int(word) for word in list(slot_words)[:emitted]], dtype=np.uint64).reshape(-1)
    pt = (words & np.uint64(0x3FFF)).astype(np.int64)
    eta = ((words >> np.uint64(14)) & np.uint64(0xFFF)).astype(np.int64)
    phi = ((words >> np.uint64(26)) & np.uint64(0x7FF)).astype(np.int64)
    pid = ((words >> np.uint64(37)) & np.uint64(0x7)).astype(np.int64)
    return pt, np.where(eta >= 2048, eta - 4096, eta), np.where(phi >= 1024, phi - 2048, phi), pid


def settings_of(config):
    """The four tau settings from a model event's configuration."""
    return {name: config[key] for name, key in CONFIG_NAMES.items()}


def distances(eta, phi):
    """dR2 of every slot to every other, rows by reference slot."""
    deta = np.clip(eta[None, :] - eta[:, None], -CLAMP, CLAMP)
    dphi = (phi[None, :] - phi[:, None] + PHI_TURN // 2) % PHI_TURN - PHI_TURN // 2
    dphi = np.clip(dphi, -CLAMP, CLAMP)
    return deta * deta + dphi * dphi


# LOOP
def textbook_taus_from_arrays(pt, eta, phi, pid, settings):
    """Taus of the valid slots given as arrays in slot order.

    The highest open charged hadron over the threshold becomes a seed and
    closes every candidate in its signal cone. Candidates still open once
    eight seeds exist are lost. Each seed then takes the signal slots of the
    whole event that no earlier seed's signal cone holds.
    """
    pt, eta, phi, pid = (np.asarray(values, dtype=np.int64).reshape(-1) for values in (pt, eta, phi, pid))
    slots = np.arange(pt.size)
    problems = []
    order = np.lexsort((slots, pid, -pt))
    if not np.array_equal(order, slots):
        problems.append("PUPPI slots are not in (pt, id) order")
    dr2 = distances(eta, phi)

    # SEEDS
    candidates = np.isin(pid, PRONG_IDS) & (pt >= settings["seed_threshold"])
    open_slots = candidates.copy()
    seeds = []
    while open_slots.any() and len(seeds) < MAX_TAUS:
        seed = int(order[open_slots[order]][0])
        seeds.append(seed)
        open_slots &= dr2[seed] > settings["signal_dr2"]
    seeded = np.isin(slots, seeds)
    lost = open_slots
    blocked = candidates & ~seeded & ~lost

    # SIGNAL AND ISOLATION
    taus = []
    if seeds:
        near = dr2[seeds]
        in_signal = (near <= settings["signal_dr2"]) & np.isin(pid, SIGNAL_IDS)[None, :]
        owner = np.where(in_signal.any(axis=0), in_signal.argmax(axis=0), -1)
        members = owner[None, :] == np.arange(len(seeds))[:, None]
        counted = (near <= settings["iso_dr2"]) & ~members
        totals = members @ pt
        iso_totals = counted @ pt
        prongs = (members & np.isin(pid, PRONG_IDS)).sum(axis=1)
        charges = (members & (pid == H_PLUS)).sum(axis=1) - (members & (pid == H_MINUS)).sum(axis=1)
        strips = (members & np.isin(pid, STRIP_IDS)).sum(axis=1)
        for number, seed in enumerate(seeds):
            if not members[number, seed]:
                problems.append(f"seed slot {seed} is not in its own tau")
            tau_pt = min(int(totals[number]), PT_LIMIT)
            iso = min(int(iso_totals[number]), ISO_LIMIT)
            count, strip_count = int(prongs[number]), int(strips[number])
            if count == 1:
                mode = ONE_PRONG_STRIP if strip_count else ONE_PRONG
            else:
                mode = THREE_PRONGS if count == 3 else OTHER_MODE
            taus.append(TextbookTau(seed=seed, eta=int(eta[seed]), phi=int(phi[seed]),
                                    members=tuple(int(slot) for slot in slots[members[number]]),
                                    isolation=tuple(int(slot) for slot in slots[counted[number]]),
                                    pt=tau_pt, iso=iso, prongs=count, charge=int(charges[number]),
                                    strips=strip_count, mode=mode,
                                    isolated=iso * 256 <= tau_pt * settings["rel_iso"]))
    return TextbookTaus(taus=taus, blocked=tuple(int(slot) for slot in slots[blocked]),
                        lost_seeds=tuple(int(slot) for slot in slots[lost]), problems=problems)


def textbook_taus(slot_words, emitted, settings):
    """Taus of a PUPPI frame's slots, of which the first emitted are valid."""
    return textbook_taus_from_arrays(*slot_arrays(slot_words, emitted), settings)


# FRAME
def tau_frame_crc(words):
    data = b"".join(int(word).to_bytes(8, "little") for word in words[:FRAME_WORDS - 1])
    return zlib.crc32(data + (int(words[FRAME_WORDS - 1]) & 0xFFFF_FFFF).to_bytes(4, "little"))


def check_tau_frame(tau_words, slot_words, emitted, settings, pup_header=None):
    """Problems of a 10-word tau frame against the textbook loop over the PUPPI slots it was made from.

    With the header of the event's PUPPI frame, the crossing number, link,
    vertex and exchange flags are compared with it too.
    """
    expected = textbook_taus(slot_words, emitted, settings)
    problems = list(expected.problems)
    if len(tau_words) != FRAME_WORDS:
        return problems + [f"tau frame of {len(tau_words)} words"]
    header, trailer = int(tau_words[0]), int(tau_words[-1])

    # HEADER AND TRAILER
    if header >> 56 != HEADER_TAG or (trailer >> 24) & 0xFF != TRAILER_TAG:
        problems.append(f"tags 0x{header >> 56:02x} and 0x{(trailer >> 24) & 0xFF:02x}")
    if header & (0x7 << 20 | 1 << 31) or trailer & (0xFFFF << 8):
        problems.append("reserved bits set in the header or trailer")
    counts = ((header >> 12) & 0xF, (header >> 16) & 0xF, (header >> 23) & 1, (header >> 24) & 0x7F, trailer & 0xFF)
    want = (len(expected.taus), expected.isolated, int(bool(expected.lost_seeds)), emitted, len(expected.lost_seeds))
    if counts != want:
        problems.append(f"taus, isolated, lost-seed bit, emitted and lost seeds {counts}, textbook {want}")
    if pup_header is not None:
        shared = 0xFFF | 0xFFFFF << 32 | 1 << 52 | 0x3 << 54
        if header & shared != int(pup_header) & shared:
            problems.append(f"header 0x{header:016x} does not share the PUPPI header 0x{int(pup_header):016x}")
    crc = tau_frame_crc(tau_words)
    if trailer >> 32 != crc:
        problems.append(f"CRC 0x{trailer >> 32:08x}, zlib 0x{crc:08x}")

    # TAU WORDS
    for number in range(MAX_TAUS):
        word = int(tau_words[1 + number])
        if number >= len(expected.taus):
            if word:
                problems.append(f"tau slot {number} holds 0x{word:016x}, textbook has {len(expected.taus)} taus")
            continue
        tau = expected.taus[number]
        if word != tau.word():
            problems.append(f"tau {number} is 0x{word:016x}, textbook 0x{tau.word():016x} (seed slot {tau.seed})")
    return problems


def check_taus_against_textbook(event):
    """Problems of a model event's taus, and of its tau frame when written, against the textbook loop."""
    settings = settings_of(event.config)
    expected = textbook_taus(event.pup_emitted_words, event.pup_emitted, settings)
    problems = list(expected.problems)
    outcome = event.tau
    got = [(tau.seed, tuple(sorted(tau.members)), tau.eta, tau.phi, tau.pt, tau.iso, tau.prongs, tau.charge,
            tau.strips, tau.mode, bool(tau.isolated)) for tau in outcome.taus]
    want = [(tau.seed, tau.members, tau.eta, tau.phi, tau.pt, tau.iso, tau.prongs, tau.charge, tau.strips, tau.mode,
             tau.isolated) for tau in expected.taus]
    if got != want:
        problems.append(f"taus {got} differ from the textbook {want}")
    if tuple(sorted(outcome.blocked)) != expected.blocked:
        problems.append(f"blocked slots {list(outcome.blocked)}, textbook {list(expected.blocked)}")
    if tuple(sorted(outcome.lost_seeds)) != expected.lost_seeds:
        problems.append(f"lost seeds {list(outcome.lost_seeds)}, textbook {list(expected.lost_seeds)}")
    if event.tau_words is not None:
        problems += check_tau_frame(event.tau_words, event.pup_emitted_words, event.pup_emitted, settings,
                                    event.pup_words[0] if event.pup_words else None)
        if int(event.tau_words[0]) & 0xFFF != event.bx:
            problems.append(f"tau header crossing {int(event.tau_words[0]) & 0xFFF}, event {event.bx}")
    return problems
