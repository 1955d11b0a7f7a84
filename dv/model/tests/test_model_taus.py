import zlib
from collections import Counter

import numpy as np
import pytest

from gpf_model import Model, Trace
from gpf_model.cases import tau_seed_row
from gpf_model.formats import OutputCandidate, pack_candidate
from gpf_model.generator import TAU_KINDS, EventObjects, Generator, stream
from gpf_model.regs import RESET_CONFIG, config_writes
from gpf_model.taus import (build_tau_frame, decay_mode, pack_tau_word, run_taus, tau_frame_crc, unpack_tau_header,
                            unpack_tau_trailer, unpack_tau_word)

FIRST = 30
LOCK = FIRST + 48           # phase 0 of the first processed event
TAU_SEED, TAU_CONE, TAU_ISO, COMMIT, CTRL = 0x0D4, 0x0D8, 0x0DC, 0x00C, 0x008
TAU_FRAMES, TAU_FRAMES_DROPPED, TAU_TAUS, TAU_ISOLATED, TAU_LOST_SEEDS = 0x374, 0x378, 0x37C, 0x380, 0x384
JET_FRAMES = 0x360
NO_FLAGS = {link: {name: False for name in ("bx_mismatch", "truncated", "overlong", "missing", "framing")}
            for link in range(4)}

# Particle ids of the interface specification
NH, PH, HM, HP, EM, EP, MM, MP = range(8)


def candidate(pt, eta, phi, pid=HP):
    return pack_candidate(OutputCandidate(pt=pt, eta=eta, phi=phi, pid=pid, pv=1))


def taus_of(rows, **settings):
    """run_taus over candidates given as (pt, eta, phi, id), in the order given."""
    words = [candidate(*row) for row in rows]
    return run_taus(words, len(words), dict(RESET_CONFIG, **settings))


def summary(tau):
    return (tau.members, tau.pt, tau.prongs, tau.charge, tau.strips, tau.iso, tau.mode, tau.isolated)


def read(cycle, address):
    return (cycle, False, address, 0, 0)


def write(cycle, address, data, strobes=0xF):
    return (cycle, True, address, data, strobes)


def run_stream(events, settings=None, apb=(), tau=None, jet=None, pup=None, end=None):
    writes = config_writes(dict(RESET_CONFIG, **settings), 1) if settings else []
    end = FIRST + 48 * (len(events) + 4) + 400 if end is None else end
    return Model().run(Trace(ready_cycle=0, beats=stream(events, FIRST), apb=writes + list(apb), end_cycle=end,
                             pup_transfers=pup, jet_transfers=jet, tau_transfers=tau))


def crc32_bitwise(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0xEDB88320 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def bits(word, low, width, signed=False):
    value = (word >> low) & ((1 << width) - 1)
    return value - (1 << width) if signed and value >> (width - 1) else value


# SEEDS
def test_only_charged_hadrons_at_the_threshold_seed():
    rows = [(500, 0, 0, PH), (400, 300, 0, EP), (300, -300, 0, MP), (250, 0, 200, NH), (240, 0, -200, EM),
            (230, 600, 0, MM), (19, 900, 0, HP), (20, -600, 0, HM)]
    outcome = taus_of(rows)
    assert outcome.seeds == [7] and outcome.blocked == [] and outcome.lost_seeds == []

    outcome = taus_of(rows, tau_seed_threshold=19)
    assert outcome.seeds == [6, 7]

    # The jet seed threshold has its own register
    assert taus_of(rows, seed_threshold=1000).seeds == [7]
    assert taus_of(rows, tau_seed_threshold=21).seeds == []


def test_blocked_candidates_block_nothing():
    # Slot 1 is blocked by seed 0. Slot 2 lies in the cone of slot 1 only, so it seeds
    rows = [(100, 0, 0, HP), (60, 20, 0, HM), (50, 40, 0, HP), (10, 30, 0, PH)]
    outcome = taus_of(rows)
    assert outcome.seeds == [0, 2] and outcome.blocked == [1] and outcome.lost_seeds == []
    first, second = outcome.taus
    assert first.members == [0, 1] and (first.prongs, first.charge) == (2, 0)
    assert second.members == [2, 3] and (second.prongs, second.strips) == (1, 1)


def test_signal_cone_limit_is_inclusive():
    # 2500 = 30^2 + 40^2 = 50^2 and 2581 = 30^2 + 41^2
    rows = [(100, 0, 0, HP), (40, 30, 40, HM), (30, -50, 0, PH), (20, 30, 41, HP), (10, 0, -51, EM)]
    outcome = taus_of(rows, signal_dr2=2500)
    assert outcome.seeds == [0, 3] and outcome.blocked == [1]
    first, second = outcome.taus

    # Slots 1 and 2 join the first seed and count in the isolation of the second
    assert summary(first) == ([0, 1, 2], 170, 2, 0, 1, 30, 3, True)
    assert summary(second) == ([3], 20, 1, 1, 0, 170, 0, False)
    assert (first.eta, first.phi, second.eta, second.phi) == (0, 0, 30, 41)


def test_default_signal_cone_around_its_limit():
    # 525 is no sum of two squares, 522 = 21^2 + 9^2 is the largest below it and 529 = 23^2 lies outside
    rows = [(100, 0, 0, HP), (50, 21, 9, HM), (40, -9, -21, PH), (30, 23, 0, HP), (25, 0, -23, PH)]
    outcome = taus_of(rows)
    assert outcome.seeds == [0, 3] and outcome.blocked == [1]
    first, second = outcome.taus
    assert summary(first) == ([0, 1, 2], 190, 2, 0, 1, 55, 3, False)
    assert summary(second) == ([3], 30, 1, 1, 0, 215, 0, False)


def test_isolation_cone_limit_is_inclusive():
    # 8402 = 91^2 + 11^2 lies inside the reset cone of 8404 and 8405 = 41^2 + 82^2 outside
    rows = [(100, 0, 0, HP), (8, 0, 1, MM), (7, 91, 11, NH), (6, 1, 0, NH), (5, -41, -82, MP), (3, 11, -91, PH)]
    outcome = taus_of(rows)
    assert summary(outcome.taus[0]) == ([0], 100, 1, 1, 0, 8 + 7 + 6 + 3, 0, True)

    rows = [(100, 0, 0, HM), (9, 30, 40, NH), (8, -30, -41, NH), (7, 49, 0, MP)]
    assert taus_of(rows, iso_dr2=2500).taus[0].iso == 9 + 7
    assert taus_of(rows, iso_dr2=2499).taus[0].iso == 7


def test_muons_and_neutral_hadrons_never_join():
    rows = [(100, 0, 0, HM), (90, 1, 1, MP), (80, 1, -1, NH), (70, -1, 1, EP), (60, -1, -1, PH)]
    tau = taus_of(rows).taus[0]
    assert summary(tau) == ([0, 3, 4], 230, 1, -1, 2, 170, 1, False)


def test_slots_before_the_seed_join_its_signal():
    # The photon and the positron lead the stream, the seed comes third
    rows = [(300, 5, 5, PH), (200, 3, 0, EP), (160, 0, 2, MP), (100, 0, 0, HP), (90, 505, 0, PH),
            (50, 500, 0, HM)]
    outcome = taus_of(rows)
    assert outcome.seeds == [3, 5]
    first, second = outcome.taus
    assert summary(first) == ([0, 1, 3], 600, 1, 1, 2, 160, 1, False)
    assert summary(second) == ([4, 5], 140, 1, -1, 1, 0, 1, True)


def test_seed_order_not_slot_order_decides_the_signal():
    # Slot 3 is nearer the second seed but joins the first, slot 4 lies in the second cone only
    rows = [(100, 0, 0, HP), (90, 30, 0, HM), (40, 15, 0, PH), (30, 16, 0, PH), (20, 45, 0, EM)]
    outcome = taus_of(rows, signal_dr2=400)
    assert outcome.seeds == [0, 1] and outcome.blocked == []
    first, second = outcome.taus
    assert first.members == [0, 2, 3] and second.members == [1, 4]
    assert first.iso == 90 + 20 and second.iso == 100 + 40 + 30


def test_nine_seeds():
    # Eight seeds 250 apart in eta, a ninth in the isolation cone of the eighth, a tenth blocked by seed 3
    rows = [(200 - index, -2000 + 250 * index, 0, HP if index % 2 else HM) for index in range(8)]
    rows += [(150, -190, 0, HP), (30, -1250, 10, HM), (5, -190, 0, PH)]
    outcome = taus_of(rows)
    assert outcome.seeds == list(range(8))
    assert outcome.lost_seeds == [8] and outcome.blocked == [9]

    # The lost seed joins no signal but counts in an isolation cone, the blocked one joins tau 3
    assert all(8 not in tau.members and 10 not in tau.members for tau in outcome.taus)
    assert outcome.taus[3].members == [3, 9] and outcome.taus[3].prongs == 2
    assert outcome.taus[7].members == [7] and outcome.taus[7].iso == 150 + 5
    assert [tau.iso for tau in outcome.taus[:7]] == [0, 0, 0, 0, 0, 0, 0]

    words = build_tau_frame(6, outcome, len(rows), NO_FLAGS, False, False)
    header, trailer = unpack_tau_header(words[0]), unpack_tau_trailer(words[9])
    assert (header.taus, header.lost_seed, header.emitted, trailer.lost_seeds) == (8, 1, 11, 1)
    assert all(word != 0 for word in words[1:9])


def test_eight_seeds_lose_nothing():
    rows = [(200 - index, 300 * index - 1200, 0, HP) for index in range(8)]
    outcome = taus_of(rows)
    assert len(outcome.taus) == 8 and outcome.lost_seeds == [] and outcome.blocked == []
    header = unpack_tau_header(build_tau_frame(0, outcome, 8, NO_FLAGS, False, False)[0])
    assert (header.taus, header.isolated, header.lost_seed) == (8, 8, 0)


def test_many_lost_seeds_fill_the_trailer_count():
    rows = [(16383 - index, -2040 + 30 * index, 0, HP) for index in range(46)]
    outcome = taus_of(rows, signal_dr2=0, iso_dr2=0)
    assert len(outcome.taus) == 8 and outcome.lost_seeds == list(range(8, 46))
    assert unpack_tau_trailer(build_tau_frame(0, outcome, 46, NO_FLAGS, False, False)[9]).lost_seeds == 38


# ISOLATION
@pytest.mark.parametrize("rel_iso, iso, isolated", [(64, 25, True), (64, 26, False), (0, 0, True), (0, 1, False),
                                                    (255, 99, True), (255, 100, False)])
def test_isolation_at_the_cut(rel_iso, iso, isolated):
    # 100 * 64 = 25 * 256 and 100 * 255 = 25500, which lies between 99 * 256 and 100 * 256
    rows = [(100, 0, 0, HP)] + ([(iso, 40, 0, NH)] if iso else [])
    tau = taus_of(rows, rel_iso=rel_iso).taus[0]
    assert (tau.pt, tau.iso, tau.isolated) == (100, iso, isolated)


def test_isolation_uses_saturated_values():
    # pt 4 * 16383 + 16383 passes 65535 and iso 16383 passes 8191
    rows = [(16383, 0, 0, HP)] + [(16383, index, 1, PH) for index in range(1, 5)] + [(16383, 60, 0, NH)]
    tau = taus_of(rows, rel_iso=32).taus[0]
    assert (tau.total, tau.pt, tau.iso_total, tau.iso) == (5 * 16383, 65535, 16383, 8191)
    assert 8191 * 256 <= 65535 * 32 < 16383 * 256
    assert tau.isolated
    assert not taus_of(rows, rel_iso=31).taus[0].isolated


def test_pt_and_iso_saturation_edges():
    rows = [(16383, 0, 0, HP)] + [(16383, index, 0, PH) for index in (1, 2, 3)]
    exact = taus_of(rows + [(3, 4, 0, PH), (8191, 50, 0, NH)]).taus[0]
    over = taus_of(rows + [(4, 4, 0, PH), (8192, 50, 0, NH)]).taus[0]
    assert (exact.total, exact.pt, exact.iso_total, exact.iso) == (65535, 65535, 8191, 8191)
    assert (over.total, over.pt, over.iso_total, over.iso) == (65536, 65535, 8192, 8191)
    word = unpack_tau_word(pack_tau_word_of(over))
    assert (word.pt, word.iso) == (65535, 8191)


def pack_tau_word_of(tau):
    outcome = taus_of([])
    outcome.taus.append(tau)
    return build_tau_frame(0, outcome, 0, NO_FLAGS, False, False)[1]


# COUNTS AND MODES
def tau_of_members(pids, seed=HP):
    """A seed of pt 100 at the origin and members below the seed threshold along eta."""
    rows = [(100, 0, 0, seed)] + [(10, index + 1, 0, pid) for index, pid in enumerate(pids)]
    outcome = taus_of(rows)
    assert len(outcome.taus) == 1 and outcome.taus[0].members == list(range(len(rows)))
    return outcome.taus[0]


@pytest.mark.parametrize("prongs, strips, mode", [(1, 0, 0), (1, 1, 1), (1, 3, 1), (3, 0, 2), (3, 2, 2), (2, 0, 3),
                                                  (2, 1, 3), (4, 0, 3), (5, 2, 3)])
def test_decay_modes(prongs, strips, mode):
    pids = [HP if index % 2 else HM for index in range(prongs - 1)] + [(PH, EM, EP)[index % 3]
                                                                        for index in range(strips)]
    tau = tau_of_members(pids)
    assert (tau.prongs, tau.strips, tau.mode) == (prongs, strips, mode)
    assert decay_mode(prongs, strips) == mode
    assert unpack_tau_word(pack_tau_word_of(tau)).mode == mode


def test_decay_mode_from_exact_counts():
    # Eight strips saturate to 7 in the word, the mode still sees eight
    tau = tau_of_members([PH] * 8)
    word = unpack_tau_word(pack_tau_word_of(tau))
    assert (tau.strips, word.strips, word.mode) == (8, 7, 1)

    # Seven prongs read 7, nine read 7 too, both are Other
    for extra in (6, 8):
        tau = tau_of_members([HP] * extra)
        word = unpack_tau_word(pack_tau_word_of(tau))
        assert (tau.prongs, word.prongs, word.mode) == (extra + 1, 7, 3)


@pytest.mark.parametrize("plus, minus, field", [(4, 0, 3), (3, 0, 3), (0, 4, -4), (0, 5, -4), (0, 7, -4),
                                                (2, 1, 1), (0, 1, -1)])
def test_charge_is_clamped(plus, minus, field):
    seed = HP if plus else HM
    tau = tau_of_members([HP] * (plus - (seed == HP)) + [HM] * (minus - (seed == HM)), seed)
    assert tau.charge == plus - minus
    assert unpack_tau_word(pack_tau_word_of(tau)).charge == field


# DISTANCES
def test_phi_wraps_across_pi():
    rows = [(100, 0, 715, HP), (50, 0, -715, HM), (40, 0, -720, PH), (30, 0, -640, NH), (20, 0, 630, NH)]
    tau = taus_of(rows).taus[0]
    assert tau.members == [0, 1, 2] and tau.iso == 30 + 20 and tau.phi == 715

    rows = [(100, 0, -720, HM), (50, 0, 719, PH), (40, 0, 700, EP)]
    assert taus_of(rows).taus[0].members == [0, 1, 2]

    # A difference of exactly 720 wraps to -720 and is clamped, so it is outside every cone
    rows = [(100, 0, -360, HP), (50, 0, 360, HP)]
    outcome = taus_of(rows, signal_dr2=65535, iso_dr2=65535)
    assert outcome.seeds == [0, 1] and [tau.iso for tau in outcome.taus] == [0, 0]


def test_clamp_with_the_widest_cones():
    rows = [(100, 0, 0, HP), (10, 255, 0, PH), (9, 181, 181, EM), (8, 256, 0, PH), (7, 0, 256, NH),
            (6, -2000, 0, PH), (5, 0, 700, NH)]
    tau = taus_of(rows, signal_dr2=65535, iso_dr2=65535).taus[0]
    assert tau.members == [0, 1, 2] and tau.iso == 0


def test_only_valid_slots_take_part():
    words = [candidate(100, 0, 0, HP), candidate(30, 5, 0, PH), candidate(90, 300, 0, HP), candidate(80, 5, 5, NH)]
    outcome = run_taus(words, 2, RESET_CONFIG)
    assert outcome.seeds == [0] and outcome.taus[0].members == [0, 1] and outcome.taus[0].iso == 0
    assert run_taus(words, 0, RESET_CONFIG).taus == []


# FRAME
def test_empty_event_frame():
    outcome = run_taus([], 0, RESET_CONFIG)
    words = build_tau_frame(12, outcome, 0, NO_FLAGS, False, False)
    assert len(words) == 10 and words[1:9] == [0] * 8
    assert words[0] == 12 | 0xE1 << 56
    data = b"".join(word.to_bytes(8, "little") for word in words[:9]) + (words[9] & 0xFFFFFFFF).to_bytes(4, "little")
    assert words[9] == 0x1E << 24 | zlib.crc32(data) << 32


def random_rows(rng, count):
    pids = rng.choice(8, size=count, p=[0.1, 0.2, 0.25, 0.25, 0.05, 0.05, 0.05, 0.05])
    rows = [(int(rng.integers(1, 16384)), int(rng.integers(-300, 300)), int(rng.integers(-720, 720)), int(pid))
            for pid in pids]
    return sorted(rows, key=lambda row: -row[0])


def test_frame_layout_and_crc():
    rng = np.random.default_rng(3301)
    for trial in range(40):
        count = int(rng.integers(0, 47))
        rows = random_rows(rng, count)
        outcome = taus_of(rows, signal_dr2=int(rng.integers(0, 3000)), iso_dr2=int(rng.integers(0, 30000)),
                          tau_seed_threshold=int(rng.integers(0, 3000)), rel_iso=int(rng.integers(0, 256)))
        flags = {link: {name: bool(rng.integers(0, 2)) for name in NO_FLAGS[0]} for link in range(4)}
        halo = {"minus": bool(trial % 2), "plus": bool(trial % 3 == 0)}
        bx = int(rng.integers(0, 3564))
        words = build_tau_frame(bx, outcome, count, flags, trial % 4 == 0, trial % 5 == 0, halo)
        assert len(words) == 10

        header = words[0]
        isolated = sum(tau.isolated for tau in outcome.taus)
        assert (bits(header, 0, 12), bits(header, 12, 4), bits(header, 16, 4)) == (bx, len(outcome.taus), isolated)
        assert (bits(header, 23, 1), bits(header, 24, 7)) == (int(bool(outcome.lost_seeds)), count)
        assert (bits(header, 52, 1), bits(header, 53, 1)) == (int(trial % 4 == 0), int(trial % 5 == 0))
        assert (bits(header, 54, 1), bits(header, 55, 1), bits(header, 56, 8)) == (int(halo["minus"]),
                                                                                   int(halo["plus"]), 0xE1)
        for link in range(4):
            for position, name in enumerate(NO_FLAGS[0]):
                assert bits(header, 32 + 5 * link + position, 1) == int(flags[link][name])
        assert bits(header, 20, 3) == 0 and bits(header, 31, 1) == 0

        for tau, word in zip(outcome.taus, words[1:9]):
            assert (bits(word, 0, 16), bits(word, 16, 12, True), bits(word, 28, 11, True)) == (
                min(tau.total, 65535), tau.eta, tau.phi)
            assert (bits(word, 39, 3), bits(word, 42, 3, True), bits(word, 45, 3)) == (
                min(tau.prongs, 7), max(-4, min(3, tau.charge)), min(tau.strips, 7))
            assert (bits(word, 48, 2), bits(word, 50, 1), bits(word, 51, 13)) == (
                tau.mode, int(tau.isolated), min(tau.iso_total, 8191))
            assert word != 0
        assert words[1 + len(outcome.taus):9] == [0] * (8 - len(outcome.taus))

        trailer = words[9]
        assert (bits(trailer, 0, 8), bits(trailer, 8, 16), bits(trailer, 24, 8)) == (len(outcome.lost_seeds), 0, 0x1E)
        data = b"".join(word.to_bytes(8, "little") for word in words[:9]) + (trailer & 0xFFFFFFFF).to_bytes(
            4, "little")
        assert len(data) == 76 and bits(trailer, 32, 32) == zlib.crc32(data) == tau_frame_crc(words)
        if trial < 3:
            assert bits(trailer, 32, 32) == crc32_bitwise(data)


def test_word_extremes_round_trip():
    outcome = taus_of([(16383, -2048, -720, HM)] + [(10, -2048 + index, -720, HM) for index in range(1, 9)]
                      + [(10, -2040, -719, PH)] * 8)
    word = build_tau_frame(0, outcome, 17, NO_FLAGS, False, False)[1]
    fields = unpack_tau_word(word)
    assert (fields.eta, fields.phi, fields.prongs, fields.charge, fields.strips, fields.mode) == (-2048, -720, 7, -4,
                                                                                                  7, 3)
    assert bits(word, 16, 12) == 0x800 and bits(word, 28, 11) == 0x530 and bits(word, 42, 3) == 0b100
    assert pack_tau_word(fields) == word


# GENERATED EVENTS
TAU_SETTINGS = {
    "reset": {},
    "crowded": dict(tau_seed_threshold=2, signal_dr2=30, iso_dr2=900),
    "wide": dict(tau_seed_threshold=8, signal_dr2=4000, iso_dr2=40000, rel_iso=255),
    "strict": dict(tau_seed_threshold=100, signal_dr2=200, rel_iso=10),
}


def rule_problems(event):
    """Properties every outcome must have, checked on the event's own slots."""
    problems = []
    outcome = event.tau
    words = event.pup_emitted_words[:event.pup_emitted]
    pids = [(word >> 37) & 7 for word in words]
    members = [slot for tau in outcome.taus for slot in tau.members]
    if len(members) != len(set(members)):
        problems.append("a slot is in two taus")
    if any(pids[slot] not in (PH, HM, HP, EM, EP) for slot in members):
        problems.append("a muon or neutral hadron joined a signal")
    for tau in outcome.taus:
        if tau.seed not in tau.members or pids[tau.seed] not in (HM, HP) or tau.prongs < 1:
            problems.append(f"seed {tau.seed} is no charged hadron of its own tau")
        if tau.prongs + tau.strips != len(tau.members):
            problems.append(f"tau of seed {tau.seed} counts {tau.prongs + tau.strips} of {len(tau.members)} members")
    kinds = outcome.seeds + outcome.blocked + outcome.lost_seeds
    if len(kinds) != len(set(kinds)):
        problems.append("a slot is two of seed, blocked and lost")
    if outcome.lost_seeds and len(outcome.taus) != 8:
        problems.append("a lost seed with fewer than eight taus")
    if any(slot in members for slot in outcome.lost_seeds):
        problems.append("a lost seed joined a signal")
    if any(slot not in members for slot in outcome.blocked):
        problems.append("a blocked seed joined no signal")
    return problems


@pytest.mark.parametrize("name", list(TAU_SETTINGS))
def test_generated_events_keep_the_rules(name):
    events = Generator("taus").tau_run(0, 60)
    result = run_stream(events, TAU_SETTINGS[name])
    decided = [event for event in result.events if event.tau_decided]
    assert len(decided) >= len(events) - 1
    for event in decided:
        assert event.config == dict(RESET_CONFIG, **TAU_SETTINGS[name])
        assert rule_problems(event) == [], event.bx
        assert event.tau == run_taus(event.pup_emitted_words, event.pup_emitted, event.config)

    taus = [tau for event in decided for tau in event.tau.taus]
    assert taus, "no taus"
    if name == "crowded":
        assert any(event.tau.lost_seeds for event in decided), "no lost seed"
    if name == "reset":
        assert {tau.mode for tau in taus} == {0, 1, 2, 3}
        assert any(tau.isolated for tau in taus) and not all(tau.isolated for tau in taus)
        assert any(event.tau.blocked for event in decided)
        assert any(tau.members[0] != tau.seed for tau in taus), "no member ahead of its seed"


def test_rule_checks_catch_a_wrong_outcome():
    events = Generator("taus").tau_run(0, 12)
    event = next(event for event in run_stream(events).events if event.tau.taus and event.tau.blocked)
    assert rule_problems(event) == []
    event.tau.taus[0].members.append(event.tau.blocked[0])
    event.tau.lost_seeds.append(event.tau.seeds[-1])
    assert len(rule_problems(event)) >= 2


def test_generator_kinds():
    generator = Generator("taus")
    events = [EventObjects(bx=0)]
    for index, kind in enumerate(TAU_KINDS * 8):
        events.append(generator.taus(6 * (index + 1), count=1, kinds=[kind], isolated=[True]))
    result = run_stream(events)
    modes = Counter()
    assert len(result.events) >= 3 * 8
    for event, kind in zip(result.events, TAU_KINDS * 8):
        assert len(event.tau.taus) == 1, kind
        tau = event.tau.taus[0]
        modes[kind, tau.mode] += 1
        if kind == "three_prongs":
            assert tau.charge in (-1, 1)
        else:
            assert tau.iso == 0 and tau.isolated, kind
    assert modes["one_prong", 0] == 8 and modes["one_prong_photons", 1] == 8 and modes["three_prongs", 2] == 8


# MODEL: FRAMES AND TIMING
def test_one_tau_frame_per_event():
    events = Generator("taus").tau_run(0, 30)
    result = run_stream(events)
    assert len(result.tau_frames) == len(result.events)
    assert [event.tau_words for event in result.events] == result.tau_frames
    for event in result.events:
        assert event.tau_decided and not event.tau_dropped
        assert event.tau_decision_cycle == event.phase0 + 378 and event.tau_header_cycle == event.phase0 + 381
        header, pup = event.tau_words[0], event.pup_words[0]
        shared = 0xFFF | 0xFFFFF << 32 | 1 << 52 | 0x3 << 54
        assert header & shared == pup & shared
        assert bits(header, 24, 7) == bits(pup, 24, 7) == event.pup_emitted
        assert bits(header, 53, 1) == 0 and bits(header, 56, 8) == 0xE1
        assert event.tau_emitted == len(event.tau.taus) == bits(header, 12, 4)
        assert bits(header, 16, 4) == event.tau.isolated_count
    assert sum(event.tau_emitted for event in result.events) > len(result.events)


def test_tau_decision_after_the_trace():
    events = Generator("taus").tau_run(0, 6)
    last = LOCK + 48 * 4
    result = run_stream(events, end=last + 370)
    event = next(event for event in result.events if event.phase0 == last)
    assert event.jet_decided and not event.tau_decided and event.tau_words is None
    assert len(result.tau_frames) == sum(event.tau_decided for event in result.events)
    assert result.counters["TAU_FRAMES"] == len(result.tau_frames)
    assert result.counters["JET_FRAMES"] == len(result.tau_frames) + 1


def stalled_tau_lane(sent_before, events):
    """sent_before words leave before the third tau decision, the backlog right after it, later frames on time."""
    third = LOCK + 96 + 378
    transfers = list(range(LOCK + 381, LOCK + 381 + sent_before))
    backlog = 20 - sent_before + (10 if sent_before >= 10 else 0)
    transfers += list(range(third, third + backlog))
    for index in range(3, events):
        header = LOCK + 48 * index + 381
        transfers += list(range(header, header + 10))
    return transfers


@pytest.mark.parametrize("sent_before, written", [(10, True), (9, False)])
def test_tau_buffer_limit_at_10_words(sent_before, written):
    events = Generator("taus").tau_run(0, 8)
    reference = run_stream(events)
    result = run_stream(events, tau=stalled_tau_lane(sent_before, len(reference.events)))
    dropped = [event.tau_dropped for event in result.events]
    assert dropped[:3] == [False, False, not written] and not any(dropped[3:])
    assert all(event.tau_decided for event in result.events)
    assert result.frames == reference.frames and result.pup_frames == reference.pup_frames
    assert result.jet_frames == reference.jet_frames

    third, fourth = result.events[2], result.events[3]
    assert (third.tau_words is None) is not written
    assert bits(fourth.tau_words[0], 53, 1) == int(not written)
    assert fourth.tau_words[0] & ~(1 << 53) == reference.events[3].tau_words[0]
    assert fourth.tau_words[1:9] == reference.events[3].tau_words[1:9]
    assert result.counters["TAU_FRAMES_DROPPED"] == int(not written)
    assert result.counters["TAU_FRAMES"] == len(result.events) - int(not written)
    assert result.counters["TAU_TAUS"] == reference.counters["TAU_TAUS"]
    assert result.counters["JET_FRAMES_DROPPED"] == 0


def test_dropped_flag_goes_to_the_next_written_frame():
    # Nothing leaves until after the fifth decision, so the third, fourth and fifth frames drop
    events = Generator("taus").tau_run(0, 9)
    reference = run_stream(events)
    fifth = LOCK + 48 * 4 + 378
    transfers = list(range(fifth + 1, fifth + 21))
    transfers += [cycle for index in range(5, len(reference.events))
                  for cycle in range(LOCK + 48 * index + 381, LOCK + 48 * index + 391)]
    result = run_stream(events, tau=transfers)
    assert [event.tau_dropped for event in result.events[:7]] == [False, False, True, True, True, False, False]
    assert [bits(event.tau_words[0], 53, 1) for event in result.events[5:7]] == [1, 0]
    assert result.counters["TAU_FRAMES_DROPPED"] == 3
    assert result.tau_frames == [event.tau_words for event in result.events if not event.tau_dropped]


def test_puppi_drop_keeps_the_tau_frame():
    events = Generator("taus").tau_run(0, 8)
    reference = run_stream(events)
    third = LOCK + 96 + 253
    pup = list(range(LOCK + 256, LOCK + 256 + 47)) + list(range(third, third + 48 * len(events) + 400))
    result = run_stream(events, pup=pup)
    event = result.events[2]
    assert event.pup_dropped and event.pup_words is None
    assert event.tau_words == reference.events[2].tau_words and event.tau.taus
    assert result.tau_frames == reference.tau_frames
    assert result.counters["PUP_FRAMES_DROPPED"] == 1 and result.counters["TAU_FRAMES_DROPPED"] == 0


# MODEL: SETTINGS AND COUNTERS
TAU_KEYS = ("tau_seed_threshold", "signal_dr2", "iso_dr2", "rel_iso")


def tau_settings(config):
    return tuple(config[key] for key in TAU_KEYS)


def test_tau_settings_follow_the_commit():
    events = Generator("taus").tau_run(0, 14)
    phase0 = LOCK + 48 * 3
    apb = [write(phase0 - 20, TAU_SEED, 70), write(phase0 - 19, TAU_CONE, (3000 << 16) | 900),
           write(phase0 - 18, TAU_ISO, 10), write(phase0, COMMIT, 1),
           write(phase0 + 1, TAU_SEED, 5), read(phase0 + 2, TAU_SEED), read(phase0 + 3, TAU_CONE),
           read(phase0 + 4, TAU_ISO), write(phase0 + 255, TAU_SEED, 9), read(phase0 + 256, TAU_SEED)]
    result = run_stream(events, apb=apb)
    assert result.apb_responses[4] == (0, 1)
    assert result.apb_responses[5:8] == [(70, 0), ((3000 << 16) | 900, 0), (10, 0)]
    assert result.apb_responses[8] == (0, 0) and result.apb_responses[9] == (9, 0)

    by_phase0 = {event.phase0: event for event in result.events}
    assert tau_settings(by_phase0[phase0 - 48].config) == (20, 525, 8404, 64)
    for later in (phase0, phase0 + 48, phase0 + 480):
        assert tau_settings(by_phase0[later].config) == (70, 900, 3000, 10)

    # Consecutive events with different settings each keep their own
    changed = 0
    for event in result.events:
        own = run_taus(event.pup_emitted_words, event.pup_emitted, event.config)
        other = run_taus(event.pup_emitted_words, event.pup_emitted,
                         RESET_CONFIG if event.phase0 >= phase0 else dict(RESET_CONFIG, tau_seed_threshold=70,
                                                                         signal_dr2=900, iso_dr2=3000, rel_iso=10))
        assert event.tau == own
        changed += own != other
    assert changed >= 4


def test_register_map_of_the_tau_lane():
    apb = [read(1, 0x004), read(2, TAU_SEED), read(3, TAU_CONE), read(4, TAU_ISO),
           write(5, TAU_SEED, 0xFFFFFFFF), write(6, TAU_CONE, 0xFFFFFFFF), write(7, TAU_ISO, 0xFFFFFFFF),
           read(8, TAU_SEED), read(9, TAU_CONE), read(10, TAU_ISO), write(11, TAU_CONE, 0x12345678, 0x4),
           read(12, TAU_CONE), write(13, TAU_FRAMES, 1), write(14, TAU_LOST_SEEDS, 1), read(15, 0x0E0),
           read(16, 0x3A0), read(17, 0x314)]
    result = run_stream([EventObjects(bx=0)], apb=apb)
    assert result.apb_responses[:4] == [(0x00010600, 0), (20, 0), ((8404 << 16) | 525, 0), (64, 0)]
    assert result.apb_responses[7:10] == [(0x3FFF, 0), (0xFFFFFFFF, 0), (0xFF, 0)]
    assert result.apb_responses[11] == (0xFF34FFFF, 0)
    assert result.apb_responses[12:16] == [(0, 1), (0, 1), (0, 1), (0, 1)]
    assert result.apb_responses[16] == (4, 0)


def test_tau_counters_sum_the_events():
    config = dict(RESET_CONFIG, core_eta_half=500, halo_eta=0)
    events = [EventObjects(bx=0), tau_seed_row(config, bx=6)] + Generator("taus").tau_run(12, 20)
    result = run_stream(events, dict(core_eta_half=500, halo_eta=0))
    decided = [event for event in result.events if event.tau_decided]
    counters = result.counters
    assert counters["TAU_FRAMES"] == len(decided) and counters["TAU_FRAMES_DROPPED"] == 0
    assert counters["TAU_TAUS"] == sum(len(event.tau.taus) for event in decided)
    assert counters["TAU_ISOLATED"] == sum(tau.isolated for event in decided for tau in event.tau.taus)
    assert counters["TAU_LOST_SEEDS"] == sum(len(event.tau.lost_seeds) for event in decided) >= 1
    assert 0 < counters["TAU_ISOLATED"] < counters["TAU_TAUS"]


COUNTED = {
    TAU_FRAMES: lambda event: int(not event.tau_dropped),
    TAU_TAUS: lambda event: len(event.tau.taus),
    TAU_ISOLATED: lambda event: event.tau.isolated_count,
    TAU_LOST_SEEDS: lambda event: len(event.tau.lost_seeds),
}


@pytest.mark.parametrize("address", list(COUNTED), ids=["frames", "taus", "isolated", "lost_seeds"])
def test_tau_counters_step_at_the_decision(address):
    events = Generator("taus").tau_run(0, 12) + [tau_seed_row(RESET_CONFIG, bx=72)]
    reference = run_stream(events, dict(tau_seed_threshold=2))
    event = next(event for event in reference.events if COUNTED[address](event) and event.tau_decided)
    decision = event.tau_decision_cycle
    before = sum(COUNTED[address](other) for other in reference.events if other.tau_decision_cycle < decision)
    result = run_stream(events, dict(tau_seed_threshold=2), apb=[read(decision, address), read(decision + 1, address)])
    assert result.apb_responses[-2:] == [(before, 0), (before + COUNTED[address](event), 0)]


def test_tau_counters_count_at_the_decision_and_survive_a_clear():
    events = Generator("taus").tau_run(0, 12)
    reference = run_stream(events)
    decision = LOCK + 48 * 4 + 378
    fifth = reference.events[4]
    assert fifth.tau_decision_cycle == decision
    assert sum(event.tau_decision_cycle < decision for event in reference.events) == 4
    apb = [read(decision - 1, TAU_FRAMES), write(decision, CTRL, 1), read(decision + 1, TAU_FRAMES),
           read(decision + 2, TAU_TAUS), read(decision + 3, TAU_ISOLATED), read(decision + 4, TAU_LOST_SEEDS),
           read(decision + 5, TAU_FRAMES_DROPPED), read(decision + 49, TAU_FRAMES)]
    result = run_stream(events, apb=apb)
    assert result.apb_responses[0] == (4, 0)
    assert result.apb_responses[2] == (1, 0)
    assert result.apb_responses[3] == (len(fifth.tau.taus), 0)
    assert result.apb_responses[4] == (fifth.tau.isolated_count, 0)
    assert result.apb_responses[5] == (len(fifth.tau.lost_seeds), 0)
    assert result.apb_responses[6] == (0, 0) and result.apb_responses[7] == (2, 0)
    assert result.counters["TAU_TAUS"] == sum(len(event.tau.taus) for event in result.events[4:] if event.tau_decided)


def test_clear_at_a_jet_decision_spares_later_tau_decisions():
    # Four tau decisions and five jet decisions come before the clear, one cycle after the fifth jet decision
    events = Generator("taus").tau_run(0, 12)
    clear = LOCK + 48 * 4 + 361 + 1
    result = run_stream(events, apb=[read(clear - 1, TAU_FRAMES), write(clear, CTRL, 1), read(clear + 1, TAU_FRAMES),
                                     read(clear + 2, JET_FRAMES)])
    assert result.apb_responses[0] == (4, 0) and result.apb_responses[2] == (0, 0)
    assert result.apb_responses[3] == (0, 0)
    assert result.counters["TAU_FRAMES"] == sum(event.tau_decided for event in result.events) - 4
    assert result.counters["JET_FRAMES"] == sum(event.jet_decided for event in result.events) - 5


# CASES
def test_tau_seed_row():
    config = dict(RESET_CONFIG, core_eta_half=500, halo_eta=0)
    result = run_stream([EventObjects(bx=0), tau_seed_row(config, bx=6)], dict(core_eta_half=500, halo_eta=0))
    outcome = result.events[0].tau
    assert len(outcome.taus) == 8 and outcome.lost_seeds == [8] and outcome.blocked == [9]
    assert outcome.taus[0].members == [0, 9] and outcome.taus[0].charge == 0
    assert [tau.charge for tau in outcome.taus[1:]] == [-1, 1, -1, 1, -1, 1, -1]
    with pytest.raises(ValueError):
        tau_seed_row(config, count=40)
