import cocotb
import numpy as np
import pytest
from gpf_model import Model, Trace, generator
from gpf_model.formats import TRK, LinkHeader, Track, pack_link_header, pack_object
from gpf_model.halo import run_ring

from common.runner import run_cocotb

from . import checks
from .registers import REG, region_center
from .ring_env import (CENTER_PHI, ENABLES, NAMES, WIRING, Ring, RingStimulus, crossings, cycles_for,
                       local_to_global, physics_check, physics_problems, reference_trace)
from .traffic import FIRST_BX

RESET_CYCLES = 8
RESET_CROSSING = 6  # the reset falls in this crossing
LATE_PHASES = (1, 2, 38, 39, 40, 41, 46)  # track beats of the late sender, header at phase 0
LATE_IN_BAND = (True, True, True, True, True, False, True)
MINUS_BIT, PLUS_BIT = 54, 55
MISS_EVENTS = 3  # events started on phase-0 misses after the traffic, before the lock drops

SKEW_CASES = {
    "ring_middle_lags_by_4": {"west": 0, "middle": 4, "east": 0},
    "ring_middle_leads_by_4": {"west": 4, "middle": 0, "east": 4},
}
SKEW_CROSSINGS = 18
CROWDED = (4, 12)
RESET_CROSSINGS = 16
LATE_CROSSINGS = 8


# STIMULUS

def skew_stimulus(name, first_phase0):
    rng = np.random.default_rng(list(name.encode()))
    events = crossings(rng, SKEW_CROSSINGS, FIRST_BX, CROWDED)
    return RingStimulus(rng, events, first_phase0, SKEW_CASES[name])


def reset_stimulus(name, first_phase0):
    rng = np.random.default_rng(list(name.encode()))
    events = crossings(rng, RESET_CROSSINGS, FIRST_BX)
    return RingStimulus(rng, events, first_phase0, {"west": 0, "middle": 2, "east": 4})


def late_burst(rng, bx):
    """Track beats of the west sender at LATE_PHASES, in its send band towards the middle except one."""
    words = []
    for in_band in LATE_IN_BAND:
        local_phi = int(rng.integers(8, 80)) if in_band else int(rng.integers(-8, 8))
        eta, phi = local_to_global("west", int(rng.integers(-200, 200)), local_phi)
        words.append(pack_object(Track(pt=int(rng.integers(8, 200)), eta=eta, phi=phi, z0=0)))
    header = pack_link_header(LinkHeader(bx=bx, count=len(words)))
    gaps = np.diff([0, *LATE_PHASES]) - 1
    return generator.Burst.from_words(header, words, gaps), words


def late_stimulus(name, first_phase0):
    rng = np.random.default_rng(list(name.encode()))
    events = crossings(rng, LATE_CROSSINGS, FIRST_BX)
    stimulus = RingStimulus(rng, events, first_phase0, {"west": 0, "middle": 0, "east": 0})
    stimulus.lags["west"] = [[0, 0, 0, 0] for _ in events]
    late = []
    for index, event in enumerate(events):
        burst, words = late_burst(rng, event.bx)
        stimulus.bursts["west"][(index, TRK)] = burst
        late.append(words)
    return stimulus, late


# RUNS

async def start_ring(dut, name, crossing_count):
    ring = Ring(dut, name, cycles_for(crossing_count))
    await ring.start()
    await ring.configure()
    return ring


def plan_ring(ring, stimulus):
    for member in NAMES:
        ring[member].plan(stimulus.beats(member), exact=True)


async def skew_run(dut, name):
    ring = await start_ring(dut, name, SKEW_CROSSINGS)
    stimulus = skew_stimulus(name, ring.first_phase0())
    plan_ring(ring, stimulus)
    # The physics check runs even when the bit-exact checks fail, so that both are reported
    try:
        await ring.finish(min_frames=SKEW_CROSSINGS - 2)
    finally:
        problems = physics_check(ring, stimulus) if ring["middle"].results else ["middle instance not checked"]
        for problem in problems:
            ring.log.error(problem)
    assert not problems, f"{len(problems)} physics check(s) failed, first: {problems[0]}"


@cocotb.test()
async def ring_middle_lags_by_4(dut):
    """The middle's phase 0 four cycles after both neighbours', bit-exact on every instance, and the physics check."""
    await skew_run(dut, "ring_middle_lags_by_4")


@cocotb.test()
async def ring_middle_leads_by_4(dut):
    """The middle's phase 0 four cycles before both neighbours', bit-exact on every instance, and the physics check."""
    await skew_run(dut, "ring_middle_leads_by_4")


async def reset_in_ring(ring, stimulus, member, phase):
    """Reset one instance at a phase of RESET_CROSSING, with an APB write and a link beat in its first ready cycle.

    Its enables are set again and its traffic resumes with the next crossing,
    whose header becomes the lock candidate.
    """
    env = ring[member]
    moment = stimulus.phase0(member, RESET_CROSSING) + phase
    await env.wait_cycle(moment)
    reset = cocotb.start_soon(env.reset(cycles=RESET_CYCLES))
    await env.wait_cycle(env.cycle + 3)
    ready = env.next_ready_cycle
    first_write = cocotb.start_soon(env.access_at(ready, True, REG["REGION_CENTER"],
                                                  region_center(0, CENTER_PHI[member])))
    bx = stimulus.parts[RESET_CROSSING][member].bx
    env.plan([[(ready, pack_link_header(LinkHeader(bx=bx, count=0)), True, True)], [], [], []], exact=True)
    await reset
    env.plan(stimulus.beats(member, RESET_CROSSING + 1), exact=True)
    await first_write
    await env.write(REG["HALO_CTRL"], ENABLES[member])
    await env.write(REG["COMMIT"], 1)
    return moment, ready


def header_bits(segment, bit):
    return {bx: (words[0] >> bit) & 1 for bx, words in checks.frames_by_bx(segment).items()}


def cut_crossing_problems(ring, stimulus, receiver, side, bit):
    """The receiver flagged the cut crossing and kept objects of it, by the frames and the model."""
    problems = []
    bx = stimulus.parts[RESET_CROSSING]["middle"].bx
    env = ring[receiver]
    if header_bits(env.segments[-1] if receiver != "middle" else env.segments[0], bit).get(bx) != 1:
        problems.append(f"{receiver} frame of crossing {bx} not flagged on the {side} side")
    events = [event for result in env.results for event in result.events if event.bx == bx]
    stored = [item for event in events for log in event.stores.values() for item in log.stored
              if item.source == side]
    if not stored:
        problems.append(f"{receiver} stored nothing from the {side} side in crossing {bx}, the cut shows nothing")
    return problems


async def reset_run(dut, name, member, phase, receivers):
    """Reset one member in the reset crossing, then check each (receiver, side, header bit) for the cut."""
    ring = await start_ring(dut, name, RESET_CROSSINGS)
    stimulus = reset_stimulus(name, ring.first_phase0())
    plan_ring(ring, stimulus)
    await reset_in_ring(ring, stimulus, member, phase)
    await ring.finish(min_frames=RESET_CROSSINGS - RESET_CROSSING - 4)
    problems = []
    for receiver, side, bit in receivers:
        problems += cut_crossing_problems(ring, stimulus, receiver, side, bit)
    assert not problems, f"{len(problems)} check(s) failed, first: {problems[0]}"


@cocotb.test()
async def ring_neighbour_reset_mid_event(dut):
    """The west instance reset while it sends, the middle flags its minus side and keeps what arrived."""
    await reset_run(dut, "ring_neighbour_reset_mid_event", "west", 20, [("middle", "minus", MINUS_BIT)])


@cocotb.test()
async def ring_receiver_reset_mid_traffic(dut):
    """The middle instance reset in traffic, both neighbours flag the side it drives."""
    await reset_run(
        dut, "ring_receiver_reset_mid_traffic", "middle", 30, [("west", "plus", PLUS_BIT), ("east", "minus", MINUS_BIT)]
    )


def late_problems(ring, late):
    """HALO_LATE and the output group of the west sender against the beats placed after phase 39."""
    problems = []
    env = ring["west"]
    result = env.results[-1]
    started = LATE_CROSSINGS
    late_per_event = sum(1 for phase, in_band in zip(LATE_PHASES, LATE_IN_BAND) if phase > 39 and in_band)
    if result.counters["HALO_LATE"] != late_per_event * started:
        problems.append(f"model HALO_LATE {result.counters['HALO_LATE']}, the stimulus places "
                        f"{late_per_event} late beats in each of {started} events")
    sent = {word for _, _, _, lanes in env.segment.halo_out for word in lanes if word is not None}
    for words in late:
        for phase, in_band, word in zip(LATE_PHASES, LATE_IN_BAND, words):
            if phase > 39 and word in sent:
                problems.append(f"track beat of phase {phase} sent on the output group")
    on_time = [word for words in late[1:] for phase, in_band, word in zip(LATE_PHASES, LATE_IN_BAND, words)
               if phase <= 39 and in_band]
    missing = [word for word in on_time if word not in sent]
    if missing:
        problems.append(f"{len(missing)} track beats of phases 39 and before not sent")
    return problems


@cocotb.test()
async def ring_late_sender_beats(dut):
    """West track beats after phase 39 in the send band are not sent and count in HALO_LATE."""
    name = "ring_late_sender_beats"
    ring = await start_ring(dut, name, LATE_CROSSINGS)
    stimulus, late = late_stimulus(name, ring.first_phase0())
    plan_ring(ring, stimulus)
    await ring.finish(min_frames=LATE_CROSSINGS - 2)
    problems = late_problems(ring, late)
    assert not problems, f"{len(problems)} check(s) failed, first: {problems[0]}"


# MODEL ONLY

READY = 10
APB_CYCLES = {"REGION_CENTER": 12, "HALO_CTRL": 16, "COMMIT": 20}


def model_traces(stimulus):
    traces = {}
    for member in NAMES:
        beats = stimulus.beats(member)
        end = max(beat[0] for link in beats for beat in link) + 700
        apb = [(APB_CYCLES["REGION_CENTER"], True, REG["REGION_CENTER"], region_center(0, CENTER_PHI[member]), 0xF),
               (APB_CYCLES["HALO_CTRL"], True, REG["HALO_CTRL"], ENABLES[member], 0xF),
               (APB_CYCLES["COMMIT"], True, REG["COMMIT"], 1, 0xF)]
        traces[member] = Trace(ready_cycle=READY, beats=beats, end_cycle=end, apb=apb)
    return traces


@pytest.mark.parametrize("case", list(SKEW_CASES))
def test_ring_physics_on_model(case):
    """The stimulus of the skew cases through the ring helper, and the physics check on the model's frames."""
    stimulus = skew_stimulus(case, READY + 40)
    traces = model_traces(stimulus)
    results = run_ring(traces, WIRING)
    for member, result in results.items():
        assert len(result.frames) == SKEW_CROSSINGS + MISS_EVENTS, f"{member}: {len(result.frames)} frames"
        for words in result.frames:
            assert not checks.frame_problems(words), f"{member}: {checks.frame_problems(words)}"
    assert results["west"].counters["HALO_SENT"] and results["east"].counters["HALO_SENT"]
    assert results["middle"].counters["HALO_MINUS_STORED"] and results["middle"].counters["HALO_PLUS_STORED"]
    flagged = [(member, event.bx, side) for member, result in results.items() for event in result.events
               for side in ("minus", "plus") if event.halo_flags[side]]
    assert not flagged, f"flagged sides without a reset: {flagged[:4]}"
    reference = Model().run(reference_trace(traces["middle"], stimulus.reference()))
    problems, compared, left_out = physics_problems(results["middle"], reference, stimulus.crossings,
                                                  stimulus.overfull)
    assert not problems, problems
    assert left_out, "no event was left out, so the crowded crossings do not reach the capacity"
    # Ties in dR squared are common in physics events, so about half the crossings are compared
    assert compared >= SKEW_CROSSINGS // 4, f"only {compared} events compared"


def test_ring_late_on_model():
    """The late sender's stimulus through the ring helper gives the late count the stimulus was built for."""
    stimulus, late = late_stimulus("ring_late_sender_beats", READY + 40)
    results = run_ring(model_traces(stimulus), WIRING)
    west = results["west"]
    late_per_event = sum(1 for phase, in_band in zip(LATE_PHASES, LATE_IN_BAND) if phase > 39 and in_band)
    assert west.counters["HALO_LATE"] == late_per_event * LATE_CROSSINGS
    sent = {word for beat in west.halo_out for word in beat.lanes if word is not None}
    assert not any(word in sent for words in late for phase, word in zip(LATE_PHASES, words) if phase > 39)


CASES = [*SKEW_CASES, "ring_neighbour_reset_mid_event", "ring_receiver_reset_mid_traffic", "ring_late_sender_beats"]


@pytest.mark.parametrize("case", CASES)
def test_top_ring(case):
    run_cocotb(name="top/ring", toplevel="tb_ring", test_module=__name__, testcase=case, random_init=False,
               sources=["dv/tests/top/tb_ring.sv", "dv/tests/top/gpf_top_cover.sv",
                        "dv/tests/top/gpf_weight_monitor.sv"])
