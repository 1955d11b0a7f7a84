import numpy as np
import pytest

from gpf_model import Model, Trace
from gpf_model.generator import Generator, stream
from gpf_model.regs import (RESET_CONFIG, CommitTracker, CounterBank, config_for, config_from_shadow, run_apb_writes,
                            shadow_from_config)
from reference import SPEC_RESET

FIRST = 30
LOCK = FIRST + 48           # phase 0 of the first processed event
STATUS, EXPECTED_BX, REGION_CORE, THR_HADRON, COMMIT = 0x010, 0x014, 0x044, 0x050, 0x00C
FRAMES, APB_ERRORS = 0x304, 0x314


def run(apb, event_count=12):
    generator = Generator("mixed")
    events = generator.mixed(0, event_count)
    beats = stream(events, FIRST)
    return Model().run(Trace(ready_cycle=0, beats=beats, apb=apb, end_cycle=FIRST + 48 * (event_count + 4) + 260))


def read(cycle, address):
    return (cycle, False, address, 0, 0)


def write(cycle, address, data, strobes=0xF):
    return (cycle, True, address, data, strobes)


def test_reset_values_and_constants():
    addresses = [0x000, 0x004, 0x008, 0x00C, 0x040, 0x044, 0x048, 0x04C, 0x050, 0x064, 0x068, 0x06C, 0x070,
                 0x074, 0x080, 0x084, 0x088, 0x090, 0x0A0, 0x100, 0x13C, 0x140, 0x17C, 0x0B0, 0x0B4, 0x0B8, 0x0BC,
                 0x0C0, 0x0C4, 0x08C, 0x0C8, 0x0CC, 0x0D0, 0x0D4, 0x0D8, 0x0DC, 0x018, 0x01C, 0x020, 0x024]
    result = run([read(1 + index, address) for index, address in enumerate(addresses)], event_count=1)
    expected = [0x47504643, 0x00010600, 0, 0, 0, (80 << 16) | 172, (72 << 16) | 72, (26 << 16) | 1, 4,
                (573 << 16) | 344, 688, (12 << 16) | 8, (24 << 16) | 16, 2101, (8 << 8) | 8, 0x20,
                (4727 << 16) | 5, 1024, 512, 16, 16 + 8 * 15, 8, 8 + 4 * 15, 16 << 16, 4, 4, 4, 4, 4, 0, 20, 8404,
                (550 << 16) | 120, 20, (8404 << 16) | 525, 64, 0, 0x6A01, 0x6A01 << 16, 0]
    assert result.apb_reads == [(value, 0) for value in expected]


def test_unmapped_and_read_only_accesses():
    apb = [read(1, 0x028), read(2, 0x0E0), read(3, 0x224), write(4, 0x000, 5), write(5, 0x300, 5),
           write(6, 0x3FC, 5), read(7, 0x001), read(8, 0x03C), read(10, APB_ERRORS)]
    result = run(apb, event_count=1)
    assert result.apb_responses[:8] == [(0, 1), (0, 1), (0, 1), (0, 1), (0, 1), (0, 1), (0x47504643, 0), (0, 1)]
    assert result.apb_reads[-1] == (7, 0)
    assert result.counters["APB_ERRORS"] == 7


def test_strobes_and_unlisted_bits():
    apb = [write(1, REGION_CORE, 0xFFFFFFFF, 0x1), read(2, REGION_CORE),
           write(3, 0x040, 0xFFFFFFFF), read(4, 0x040),
           write(5, 0x070, 0x12345678, 0x4), read(6, 0x070)]
    result = run(apb, event_count=1)
    assert result.apb_reads == [(0x005000FF, 0), (0x07FF0FFF, 0), ((0x34 << 16) | 16, 0)]


def test_commit_busy_refuses_writes_and_token_event():
    phase0 = LOCK + 48 * 3
    commit = phase0 - 5
    apb = [write(commit - 10, REGION_CORE, (80 << 16) | 100), write(commit, 0x00C, 1),
           read(commit + 1, STATUS), write(commit + 2, REGION_CORE, 0), write(commit + 3, 0x00C, 1),
           read(phase0 + 20, STATUS), read(phase0 + 254, STATUS), read(phase0 + 255, STATUS),
           write(phase0 + 256, REGION_CORE, 0), read(phase0 + 300, APB_ERRORS)]
    result = run(apb)
    assert result.apb_responses[2] == (7, 0)           # locked, busy, pending
    assert result.apb_responses[3] == (0, 1) and result.apb_responses[4] == (0, 1)
    assert result.apb_responses[5] == (3, 0)           # the token was taken at phase 0
    assert result.apb_responses[6] == (3, 0)
    assert result.apb_responses[7] == (1, 0)
    assert result.apb_responses[8] == (0, 0)
    assert result.apb_responses[9] == (2, 0)
    by_phase0 = {event.phase0: event.config["core_eta_half"] for event in result.events}
    assert by_phase0[phase0 - 48] == 172 and by_phase0[phase0] == 100 and by_phase0[phase0 + 48] == 100
    assert by_phase0[phase0 + 96] == 100


def test_commit_in_phase0_cycle_takes_that_event():
    phase0 = LOCK + 48 * 2
    result = run([write(phase0 - 5, REGION_CORE, (80 << 16) | 50), write(phase0, 0x00C, 1)])
    by_phase0 = {event.phase0: event.config["core_eta_half"] for event in result.events}
    assert by_phase0[phase0 - 48] == 172 and by_phase0[phase0] == 50
    result = run([write(phase0 - 5, REGION_CORE, (80 << 16) | 50), write(phase0 + 1, 0x00C, 1)])
    by_phase0 = {event.phase0: event.config["core_eta_half"] for event in result.events}
    assert by_phase0[phase0] == 172 and by_phase0[phase0 + 48] == 50


@pytest.mark.parametrize("offset", [-2, -1, 0])
def test_commit_next_to_first_phase0(offset):
    commit = LOCK + offset
    apb = [write(commit - 10, REGION_CORE, (80 << 16) | 60), write(commit, 0x00C, 1),
           write(commit + 2, REGION_CORE, (80 << 16) | 90), read(LOCK + 30, STATUS), read(LOCK + 300, APB_ERRORS)]
    result = run(apb)
    by_phase0 = {event.phase0: event.config["core_eta_half"] for event in result.events}
    assert by_phase0[LOCK] == 60 and by_phase0[LOCK + 48] == 60
    assert result.commit_busy.at(commit + 1) == 1

    # Before the phase 0 nothing is in flight, so the commit applies at once
    if offset < 0:
        assert result.commit_pending.at(commit + 1) == 1
        assert result.commit_busy.at(commit + 2) == 0 and result.commit_pending.at(commit + 2) == 0
        assert result.apb_responses[2] == (0, 0)
        assert result.apb_responses[3] == (1, 0)
        assert result.apb_responses[4] == (0, 0)
    else:
        assert result.commit_busy.at(LOCK + 254) == 1 and result.commit_busy.at(LOCK + 255) == 0
        assert result.commit_pending.at(LOCK + 9) == 0
        assert result.apb_responses[2] == (0, 1)
        assert result.apb_responses[3] == (3, 0)
        assert result.apb_responses[4] == (1, 0)


def bits(tracker, cycle):
    return tracker.busy.at(cycle), tracker.pending.at(cycle)


def test_commit_applies_when_the_last_event_leaves():
    # The event at 1000 is in flight up to 1254, and the relock puts the next phase 0 at 1400
    tracker = CommitTracker([1000, 1400])
    tracker.commit(1100)
    for cycle in (1101, 1200, 1254, 1255):
        assert bits(tracker, cycle) == (1, 1), cycle
    for cycle in (1256, 1300, 1399, 1400, 1654, 1655):
        assert bits(tracker, cycle) == (0, 0), cycle

    accesses = [write(1090, THR_HADRON, 30), write(1100, COMMIT, 1), write(1255, THR_HADRON, 9),
                write(1256, THR_HADRON, 9), write(1302, COMMIT, 1)]
    counters = CounterBank()
    outcome = run_apb_writes(accesses, [1000, 1400], counters)
    assert outcome.responses == [(0, 0), (0, 0), (0, 1), (0, 0), (0, 0)]
    assert counters.nominal("APB_ERRORS", 2000) == 1
    assert [cycle for cycle, _ in outcome.commits] == [1100, 1302]
    assert bits(outcome.tracker, 1303) == (1, 1) and bits(outcome.tracker, 1304) == (0, 0)
    assert config_for(1000, outcome.commits)["thr_hadron"] == 4
    assert config_for(1400, outcome.commits)["thr_hadron"] == 9


@pytest.mark.parametrize("relock, token", [(1200, True), (1254, True), (1255, False), (1256, False), (1400, False)])
def test_phase0_next_to_the_last_event_leaving(relock, token):
    tracker = CommitTracker([1000, relock])
    tracker.commit(1100)
    assert tracker.busy.at(1255) == 1
    if token:
        assert tracker.busy.at(1256) == 1 and tracker.pending.at(relock - 1) == 1
        assert tracker.busy.at(relock + 254) == 1 and bits(tracker, relock + 255) == (0, 0)
    else:
        assert tracker.pending.at(1255) == 1 and bits(tracker, 1256) == (0, 0)
    outcome = run_apb_writes([write(1090, THR_HADRON, 30), write(1100, COMMIT, 1)], [1000, relock], CounterBank())
    assert config_for(relock, outcome.commits)["thr_hadron"] == 30


@pytest.mark.parametrize("cycle", [1254, 1255])
def test_commit_as_the_last_event_leaves(cycle):
    # In 1254 the event is still in flight and the commit waits one cycle, from 1255 it is idle
    tracker = CommitTracker([1000, 1400])
    tracker.commit(cycle)
    assert bits(tracker, cycle) == (0, 0)
    assert bits(tracker, cycle + 1) == (1, 1)
    assert bits(tracker, cycle + 2) == (0, 0)


def test_counter_clear_keeps_same_cycle_increment():
    decision = LOCK + 48 * 4 + 253
    apb = [read(decision - 1, FRAMES), write(decision, 0x008, 1), read(decision + 1, FRAMES),
           read(decision + 48, FRAMES), read(decision + 49, FRAMES)]
    result = run(apb)
    assert result.apb_responses[0] == (4, 0)
    assert result.apb_responses[2] == (1, 0)
    assert result.apb_responses[3] == (1, 0) and result.apb_responses[4] == (2, 0)
    assert result.counters["FRAMES"] == len(result.events) - 4


def test_timing_dependent_reads_are_not_predicted():
    busy = next(event for event in run([]).events if len(event.objects["TRK"]) >= 3)
    stored = busy.objects["TRK"][2].cycle
    second = run([]).events[1]
    checks = {
        LOCK + 2: (STATUS, None),
        LOCK + 30: (STATUS, (1, 0)),
        second.phase0 + 3: (EXPECTED_BX, None),
        second.phase0 + 30: (EXPECTED_BX, (second.bx, 0)),
        stored + 1: (0x218, None),               # TRK_ACCEPTED while the event's tracks arrive
    }
    cycles = sorted(checks)
    result = run([read(cycle, checks[cycle][0]) for cycle in cycles])
    for cycle, response in zip(cycles, result.apb_reads):
        assert response == checks[cycle][1], cycle


def test_reset_config_matches_register_map():
    assert RESET_CONFIG == SPEC_RESET


def test_encode_decode_round_trip():
    rng = np.random.default_rng(5)
    for _ in range(50):
        config = dict(SPEC_RESET, had_dr2_max=int(rng.integers(0, 1 << 16)), em_dr2_max=int(rng.integers(0, 1 << 16)),
                      mu_dr2_max=int(rng.integers(0, 1 << 16)), ele_quality_min=int(rng.integers(0, 16)),
                      ele_ep_tolerance=int(rng.integers(0, 256)), res_k=int(rng.integers(0, 256)),
                      rmin_sq=int(rng.integers(0, 1 << 16)), r0_sq=int(rng.integers(0, 1 << 16)),
                      puppi_median=tuple(int(value) for value in rng.integers(-(1 << 15), 1 << 15, 4)),
                      puppi_rms=tuple(int(value) for value in rng.integers(0, 1 << 16, 4)),
                      had_res=tuple(int(value) for value in rng.integers(0, 1 << 16, 16)),
                      em_res=tuple(int(value) for value in rng.integers(0, 1 << 16, 16)),
                      pup_weight_threshold=int(rng.integers(0, 1 << 9)),
                      tau_seed_threshold=int(rng.integers(0, 1 << 14)), signal_dr2=int(rng.integers(0, 1 << 16)),
                      iso_dr2=int(rng.integers(0, 1 << 16)), rel_iso=int(rng.integers(0, 1 << 8)),
                      **{f"pup_thr_{name}": int(rng.integers(0, 1 << 14))
                         for name in ("hadron", "electron", "muon", "neutral", "photon")})
        assert config_from_shadow(shadow_from_config(config)) == config
    with pytest.raises(ValueError):
        shadow_from_config(dict(SPEC_RESET, res_k=256))
    with pytest.raises(ValueError):
        shadow_from_config(dict(SPEC_RESET, rel_iso=256))


def test_new_fields_reach_the_event_config():
    # Words as the register map lays them out, written by hand
    apb = [write(1, 0x074, 1000), write(2, 0x078, 200), write(3, 0x07C, 50), write(4, 0x080, (20 << 8) | 5),
           write(5, 0x084, 0x18), write(6, 0x088, (3000 << 16) | 2), write(7, 0x094, 0xFF00),
           write(8, 0x0AC, 700), write(9, 0x13C, 999), write(10, 0x140, 7), write(11, 0x00C, 1),
           read(12, 0x094)]
    result = run(apb, event_count=2)
    config = result.events[0].config
    assert (config["had_dr2_max"], config["em_dr2_max"], config["mu_dr2_max"]) == (1000, 200, 50)
    assert (config["ele_quality_min"], config["ele_ep_tolerance"], config["res_k"]) == (5, 20, 0x18)
    assert (config["rmin_sq"], config["r0_sq"]) == (2, 3000)
    assert config["puppi_median"] == (1024, -256, 1024, 1024)
    assert config["puppi_rms"] == (512, 512, 512, 700)
    assert config["had_res"][15] == 999 and config["em_res"][0] == 7
    assert result.apb_reads[-1] == (0xFF00, 0)


def test_tau_fields_reach_the_event_config():
    # Words as the register map lays them out, written by hand, with bits outside the fields set
    apb = [write(1, 0x0D4, 0xFFFFC000 | 77), write(2, 0x0D8, (9000 << 16) | 400), write(3, 0x0DC, 0x1FF),
           write(4, COMMIT, 1), read(5, 0x0D4), read(6, 0x0D8), read(7, 0x0DC), write(8, 0x37C, 1), read(9, 0x37C)]
    result = run(apb, event_count=2)
    config = result.events[0].config
    assert (config["tau_seed_threshold"], config["signal_dr2"], config["iso_dr2"], config["rel_iso"]) == (
        77, 400, 9000, 0xFF)
    assert config["seed_threshold"] == 20 and config["cone_dr2"] == 8404
    assert result.apb_responses[4:7] == [(77, 0), ((9000 << 16) | 400, 0), (0xFF, 0)]
    assert result.apb_responses[7] == (0, 1) and result.apb_responses[8] == (0, 0)
