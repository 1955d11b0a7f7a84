from dataclasses import dataclass

import numpy as np

MAX_SEEDS = 16
CLAMP = 256
PT_LIMIT = 65535


@dataclass
class TextbookJet:
    seed: int                 # slot
    eta: int
    phi: int
    constituents: tuple       # slots in slot order
    pt: int
    saturated: bool

    @property
    def count(self):
        return len(self.constituents)


@dataclass
class TextbookResult:
    jets: list
    unclustered: tuple        # slots
    lost_seeds: tuple         # slots
    problems: list            # input that breaks the premise of the loop


# INPUT
def slot_arrays(slot_words, emitted):
    """pt, eta, phi and id of the valid slots as int64 arrays."""
    words = np.array([int(word) for word in list(slot_words)[:emitted]], dtype=np.uint64)
    pt = (words & np.uint64(0x3FFF)).astype(np.int64)
    eta = ((words >> np.uint64(14)) & np.uint64(0xFFF)).astype(np.int64)
    phi = ((words >> np.uint64(26)) & np.uint64(0x7FF)).astype(np.int64)
    pid = ((words >> np.uint64(37)) & np.uint64(0x7)).astype(np.int64)
    eta = np.where(eta >= 2048, eta - 4096, eta)
    phi = np.where(phi >= 1024, phi - 2048, phi)
    return pt, eta, phi, pid


# LOOP
def textbook_jets(slot_words, emitted, config):
    """Highest remaining candidate as a seed, its whole cone removed, at most 16 seeds."""
    pt, eta, phi, pid = slot_arrays(slot_words, emitted)
    slots = np.arange(pt.size)
    problems = []

    # The input index is not in the word, so the slot number stands in for it
    order = np.lexsort((slots, pid, -pt))
    if not np.array_equal(order, slots):
        problems.append("PUPPI slots are not in (pt, id) order")

    remaining = np.ones(pt.size, dtype=bool)
    jets = []
    while len(jets) < MAX_SEEDS and remaining.any():
        seed = order[remaining[order]][0]
        if pt[seed] < config["seed_threshold"]:
            break
        deta = np.clip(eta - eta[seed], -CLAMP, CLAMP)
        dphi = np.clip((phi - phi[seed] + 720) % 1440 - 720, -CLAMP, CLAMP)
        members = remaining & (deta * deta + dphi * dphi <= config["cone_dr2"])
        total = int(pt[members].sum())
        jets.append(TextbookJet(seed=int(seed), eta=int(eta[seed]), phi=int(phi[seed]),
                                constituents=tuple(int(slot) for slot in slots[members]),
                                pt=min(total, PT_LIMIT), saturated=total > PT_LIMIT))
        remaining &= ~members

    lost = remaining & (pt >= config["seed_threshold"])
    return TextbookResult(jets=jets, unclustered=tuple(int(slot) for slot in slots[remaining]),
                          lost_seeds=tuple(int(slot) for slot in slots[lost]), problems=problems)


def textbook_ht(jets, config):
    """HT flags of the jets, and HT and the HT jet count."""
    flags = [jet.pt >= config["ht_threshold"] and abs(jet.eta) <= config["ht_eta"] for jet in jets]
    return flags, sum(jet.pt for jet, flag in zip(jets, flags) if flag), sum(flags)


# CHECKS
def check_jet_frame(jet_words, slot_words, emitted, config):
    """Problems of a 20-word jet frame against the textbook loop over the PUPPI slots it was made from."""
    expected = textbook_jets(slot_words, emitted, config)
    problems = list(expected.problems)
    if len(jet_words) != 20:
        return problems + [f"jet frame of {len(jet_words)} words"]
    header, trailer = jet_words[0], jet_words[19]

    count = (header >> 16) & 0x1F
    if count != len(expected.jets):
        problems.append(f"{count} jets in the header, textbook {len(expected.jets)}")
    if (header >> 23) & 1 != int(bool(expected.lost_seeds)):
        problems.append(f"lost-seed bit {(header >> 23) & 1}, textbook {len(expected.lost_seeds)} lost seeds")
    if (header >> 24) & 0x7F != emitted:
        problems.append(f"PUPPI emitted count {(header >> 24) & 0x7F} in the header, slots give {emitted}")
    if (trailer & 0xFF, (trailer >> 8) & 0xFF) != (len(expected.unclustered), len(expected.lost_seeds)):
        problems.append(f"trailer counts {trailer & 0xFF} unclustered, {(trailer >> 8) & 0xFF} lost seeds, "
                        f"textbook {len(expected.unclustered)}, {len(expected.lost_seeds)}")

    flags, ht, ht_jets = textbook_ht(expected.jets, config)
    for number in range(16):
        word = jet_words[1 + number]
        if number >= len(expected.jets):
            if word:
                problems.append(f"jet slot {number} holds 0x{word:016x}, textbook has {len(expected.jets)} jets")
            continue
        jet = expected.jets[number]
        want = (jet.pt | (jet.eta & 0xFFF) << 16 | (jet.phi & 0x7FF) << 28 | jet.count << 39
                | int(jet.saturated) << 45 | int(flags[number]) << 46)
        if word != want:
            problems.append(f"jet {number} is 0x{word:016x}, textbook 0x{want:016x} (seed slot {jet.seed})")

    sums = jet_words[17]
    if (sums & 0xFFFFF, (sums >> 51) & 0x1F) != (ht, ht_jets):
        problems.append(f"HT {sums & 0xFFFFF} over {(sums >> 51) & 0x1F} jets, textbook {ht} over {ht_jets}")
    return problems


def check_jets_against_textbook(event):
    """Problems of a model event's jets, and of its jet frame when written, against the textbook loop."""
    expected = textbook_jets(event.pup_emitted_words, event.pup_emitted, event.config)
    problems = list(expected.problems)
    outcome = event.jet
    got = [(tuple(jet.constituents), jet.eta, jet.phi, jet.pt, jet.saturated) for jet in outcome.jets]
    want = [(jet.constituents, jet.eta, jet.phi, jet.pt, jet.saturated) for jet in expected.jets]
    if got != want:
        problems.append(f"jets {got} differ from the textbook {want}")
    if tuple(outcome.unclustered) != expected.unclustered:
        problems.append(f"unclustered slots {outcome.unclustered}, textbook {list(expected.unclustered)}")
    if tuple(outcome.lost_seeds) != expected.lost_seeds:
        problems.append(f"lost seeds {outcome.lost_seeds}, textbook {list(expected.lost_seeds)}")
    if event.jet_words is not None:
        problems += check_jet_frame(event.jet_words, event.pup_emitted_words, event.pup_emitted, event.config)
    return problems
