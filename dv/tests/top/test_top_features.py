import contextlib

import cocotb
import pytest
from gpf_model import Model, Trace, generator, puppi
from gpf_model import model as model_module
from gpf_model.formats import Cluster, Track, Vertex
from gpf_model.framer import OutputBuffer
from gpf_model.regs import COUNTER_MAX, CounterBank

from . import checks
from . import stimulus as st
from .registers import COUNTERS, region_center
from .traffic import (FIRST_BX, LEAD_IN, address, commit, first_phase0, physics_commits_mid_run, random_events, rng_for,
                      run_module, set_header_bx, start, wait_not_busy)

VERTEX_Z0 = 40
OFF_VERTEX_Z0 = VERTEX_Z0 + 200
NEUTRAL = 0

# PUPPI EDGES
# With the region centred at eta 400 the core holds band 0 below local eta -56 and band 1 above
CENTER_ETA = 400
BAND0_ETA = -120
BAND1_ETA = 0
RMIN_SQ = 5
R0_SQ = 4225  # 65 squared, so a lane can sit exactly on it
BAND0_RMS = 16
REFERENCE_PT = 80
REFERENCE_DR2 = 25  # offsets 3 and 4
WEIGHT_THRESHOLD = 200


def track(eta, phi, pt, z0=VERTEX_Z0, charge=1):
    """A track at region-local eta."""
    return Track(pt=pt, eta=CENTER_ETA + eta, phi=phi, z0=z0, d0=0, quality=5, charge=charge)


def neutral(eta, pt=200):
    """A hadronic cluster at region-local eta and phi 0."""
    return Cluster(pt=pt, eta=CENTER_ETA + eta, phi=0, quality=3)


def reference_alpha():
    """Alpha of one PV lane of the reference pt at the reference distance, by the model's arithmetic."""
    return puppi.alpha(puppi.cone_term(REFERENCE_DR2, REFERENCE_PT))


def puppi_settings():
    median = reference_alpha()
    return {
        "REGION_CENTER": region_center(CENTER_ETA, 0),
        "HAD_DR2": 0,
        "EM_DR2": 0,
        "MU_DR2": 0,
        "RES_K": 0,
        "SUPPRESS": 1 | WEIGHT_THRESHOLD << 16,
        "PUPPI_R2": RMIN_SQ | R0_SQ << 16,
        "PUPPI_MEDIAN0": median & 0xFFFF,
        "PUPPI_RMS0": BAND0_RMS,
        "PUPPI_MEDIAN1": 0x8000,
        "PUPPI_RMS1": 0,
    }


def puppi_contents():
    """One neutral hadron per event, each with the lanes of one weight rule."""
    return {
        "at_median": {"hadronic": [neutral(BAND0_ETA)], "tracks": [track(BAND0_ETA + 3, 4, REFERENCE_PT)]},
        "near_median": {"hadronic": [neutral(BAND0_ETA)], "tracks": [track(BAND0_ETA + 3, 4, REFERENCE_PT + 2)]},
        "beyond_table": {"hadronic": [neutral(BAND0_ETA)], "tracks": [track(BAND0_ETA + 3, 4, 10 * REFERENCE_PT)]},
        "rms_zero": {"hadronic": [neutral(BAND1_ETA)], "tracks": [track(BAND1_ETA + 3, 4, REFERENCE_PT)]},
        "no_pv_track": {"hadronic": [neutral(BAND1_ETA)],
                        "tracks": [track(BAND1_ETA + 3, 4, REFERENCE_PT, z0=OFF_VERTEX_Z0)]},
        "cone_limits": {"hadronic": [neutral(BAND1_ETA)],
                        "tracks": [track(BAND1_ETA + 1, 2, 60), track(BAND1_ETA + 2, 0, 60),
                                   track(BAND1_ETA + 65, 0, 60), track(BAND1_ETA + 65, 1, 60)]},
    }


def check_puppi(pairs, median):
    records = {name: (event, words) for name, (event, words) in pairs.items()}
    for name, (event, words) in records.items():
        assert len(event.neutrals) == 1, f"{name}: model builds {len(event.neutrals)} neutrals, expected one"
    weight = {name: event.neutrals[0]["weight"] for name, (event, _) in records.items()}
    emitted = {name: NEUTRAL in checks.emitted_ids(words) for name, (_, words) in records.items()}

    at_median = records["at_median"][0].neutrals[0]
    assert at_median["alpha"] == median and at_median["band"] == 0, f"at_median record {at_median}"
    assert weight["at_median"] == 0 and not emitted["at_median"], "a neutral at the median must weigh 0"

    near = records["near_median"][0].neutrals[0]
    assert 0 < near["alpha"] - median and 0 < weight["near_median"] < WEIGHT_THRESHOLD, f"near_median record {near}"
    assert near["weighted_pt"] > 16 and not emitted["near_median"], "near_median must be cut by its weight alone"

    beyond = records["beyond_table"][0].neutrals[0]
    assert puppi.prob_index(beyond["alpha"] - median, BAND0_RMS) >= puppi.TABLE_ENTRIES, f"beyond record {beyond}"
    assert weight["beyond_table"] == 256 and emitted["beyond_table"], "a ratio past the table must weigh 256"

    assert records["rms_zero"][0].neutrals[0]["band"] == 1, "rms_zero neutral not in band 1"
    assert weight["rms_zero"] == 256 and emitted["rms_zero"], "an RMS of 0 above the median must weigh 256"

    empty = records["no_pv_track"][0].neutrals[0]
    assert empty["sum"] == 0 and weight["no_pv_track"] == 0 and not emitted["no_pv_track"], f"record {empty}"

    limits = records["cone_limits"][0].neutrals[0]
    assert limits["lanes"] == (0, 2), f"cone lanes {limits['lanes']}, expected the two tracks on the limits"
    assert weight["cone_limits"] == 256 and emitted["cone_limits"], "cone_limits neutral not emitted"


def lock_and_events(contents):
    """An empty event to lock on, which sends no frame, then one event per content."""
    bxs = generator.bx_sequence(FIRST_BX, len(contents) + 1)
    events = [generator.EventObjects(bx=bxs[0], vertex=Vertex(VERTEX_Z0))]
    for bx, content in zip(bxs[1:], contents):
        events.append(generator.EventObjects(bx=bx, vertex=Vertex(VERTEX_Z0), **content))
    return events


def model_frames(env, events):
    """Model event and observed frame of every event after the lock event, by crossing number."""
    model = {event.bx: event for event in env.results[-1].events}
    frames = checks.frames_by_bx(env.segment)
    pairs = []
    for event in events[1:]:
        assert event.bx in model, f"the model started no event with crossing {event.bx}"
        assert event.bx in frames, f"no frame with crossing {event.bx}"
        pairs.append((model[event.bx], frames[event.bx]))
    return pairs


@cocotb.test()
async def puppi_edges(dut):
    """Alpha at the median, a weight under weight_threshold, a ratio past the table, an RMS of 0, an empty cone
    and lanes on both cone limits."""
    name = "puppi_edges"
    cases = puppi_contents()
    env = await start(dut, name, len(cases) + 2)
    await commit(env, puppi_settings())
    await wait_not_busy(env)
    events = lock_and_events(list(cases.values()))
    env.plan(generator.stream(events, max(first_phase0(env), env.cycle + LEAD_IN)), exact=True)

    failure = None
    try:
        await env.finish(min_frames=len(cases))
    except AssertionError as error:
        failure = error
    assert env.results, f"no model result: {failure}"
    check_puppi(dict(zip(cases, model_frames(env, events))), reference_alpha())
    if failure is not None:
        raise failure


# RECEIVER AND OUTPUT BUFFER

@cocotb.test()
async def crossing_mismatch_each_link(dut):
    """A header with a wrong crossing number on each link in turn, after the lock."""
    name = "crossing_mismatch_each_link"
    count = 14
    env = await start(dut, name, count)
    rng = rng_for(name)
    events = random_events(rng, count)
    wrong = {}
    for link in range(len(st.LINKS)):
        event = events[3 + 2 * link]
        set_header_bx(event, link, (event.bx + 1 + link) % st.BX_PER_ORBIT)
        wrong[event.bx] = link
    env.plan(st.schedule(events, first_phase0(env)), exact=True)
    await env.finish(min_frames=10)

    for event in env.results[-1].events:
        flagged = [link for link in range(len(st.LINKS)) if event.flags[link]["bx_mismatch"]]
        expected = [wrong[event.bx]] if event.bx in wrong else []
        assert flagged == expected, f"crossing {event.bx}: model flags links {flagged}, expected {expected}"


def decision_waits(env):
    """Words waiting at every frame decision, by the model's buffer rule on the observed transfers."""
    buffer = OutputBuffer([cycle for cycle, _, _ in env.segment.out])
    waits = []
    for event in env.results[-1].events:
        waiting = buffer.waiting(event.decision_cycle)
        written, _ = buffer.decide(event.decision_cycle, event.header_cycle)
        assert written != event.dropped, f"decision at cycle {event.decision_cycle} differs from the model run"
        waits.append((waiting, written))
    return waits


@cocotb.test()
async def buffer_at_limit(dut):
    """Stalls that leave exactly 48 words waiting at a frame decision, then one stalled cycle more."""
    name = "buffer_at_limit"
    count = 24
    env = await start(dut, name, count)
    rng = rng_for(name)
    phase0 = first_phase0(env)
    env.plan(st.schedule(random_events(rng, count), phase0), exact=True)

    # Without a stall 3 words wait at each decision, and every stalled cycle adds one
    first = phase0 + st.PERIOD + 256
    stalls = [(first + 4 * st.PERIOD + 10, 45), (first + 10 * st.PERIOD + 10, 1), (first + 14 * st.PERIOD + 10, 1)]
    env.set_out_pause(lambda cycle: any(begin <= cycle < begin + length for begin, length in stalls))
    await env.finish(lane_always_ready=False, min_frames=15)

    waits = decision_waits(env)
    assert (48, True) in waits, f"no frame written with 48 words waiting: {waits}"
    assert (49, False) in waits, f"no frame dropped with 49 words waiting: {waits}"


# COMMITS UNDER TRAFFIC

@cocotb.test()
async def vertex_and_tag_config_mid_run(dut):
    """Band edges, dz cuts and the electron tag rewritten by COMMIT while physics events run."""
    first = {"BAND_EDGE01": 120 | 260 << 16, "BAND_EDGE2": 300, "DZ_CUT01": 2 | 40 << 16, "ELE_TAG": 3 | 24 << 8}
    second = {"DZ_CUT23": 1 | 3 << 16, "ELE_TAG": 12 | 2 << 8, "BAND_EDGE01": 40 | 80 << 16}
    await physics_commits_mid_run(dut, "vertex_and_tag_config_mid_run", 8 * 48 + 27, first, second)


# COUNTER SATURATION

# Counter, its flop in the register block, and how far below the limit it starts
PRELOADS = {
    "EVENTS": ("gen_event", 0, 3),
    "CAND_BUILT": ("gen_event", 6, 40),
    "TRK_ACCEPTED": ("gen_link", (0, 6), 20),
}


def counter_flop(dut, block, index):
    regs = dut.u_regs
    if block == "gen_event":
        return regs.u_counters.gen_event[index].u_counter.count_q
    link, counter = index
    return regs.u_counters.gen_link[link].gen_counter[counter].u_counter.count_q


@contextlib.contextmanager
def preloaded_counters(preloads):
    """Run the model with counters that start at the preloaded values in the given cycle.

    The preload enters the model's counter bank as one increment, so the bank's
    own saturation rule decides every read.
    """
    class PreloadedBank(CounterBank):
        def __init__(self, *args, **kwargs):
            super().__init__(*args, **kwargs)
            for name, (cycle, value) in preloads.items():
                self.add(name, cycle, amount=value)

    original = model_module.CounterBank
    model_module.CounterBank = PreloadedBank
    try:
        yield
    finally:
        model_module.CounterBank = original


@cocotb.test()
async def counters_saturate(dut):
    """Counters preloaded just under 0xFFFFFFFF and pushed past it by traffic hold at 0xFFFFFFFF."""
    name = "counters_saturate"
    env = await start(dut, name, 12)
    rng = rng_for(name)
    phase0 = first_phase0(env) + 2 * st.PERIOD

    # The flops are written while no counter can count, before the first header
    await env.wait_cycle(env.ready_cycle + 4)
    preloads = {}
    for counter, (block, index, below) in PRELOADS.items():
        value = COUNTER_MAX - below
        counter_flop(dut, block, index).value = value
        preloads[counter] = (env.cycle + 1, value)
    await env.wait_cycle(env.cycle + 2)
    for counter, (_, value) in preloads.items():
        assert await env.read(COUNTERS[counter]) == value, f"{counter} did not take its preload"
    assert env.cycle < phase0 - 8, "the preload ran into the traffic"

    env.plan(st.schedule(random_events(rng, 12), phase0), exact=True)
    with preloaded_counters(preloads):
        await env.finish(min_frames=8)
    final = env.results[-1].counters
    for counter in preloads:
        assert final[counter] == COUNTER_MAX, f"the model does not saturate {counter} ({final[counter]:#x})"


def test_puppi_edges_on_model():
    """The PUPPI edge events and their checks on the model alone, without the simulator."""
    apb, cycle = [], 10
    for register, value in list(puppi_settings().items()) + [("COMMIT", 1)]:
        apb.append((cycle, True, address(register), value, 0xF))
        cycle += 3
    cases = puppi_contents()
    events = lock_and_events(list(cases.values()))
    phase0 = cycle + 40
    result = Model().run(Trace(ready_cycle=0, beats=generator.stream(events, phase0), apb=apb,
                               end_cycle=phase0 + 48 * len(events) + 400))
    model = {event.bx: event for event in result.events}
    frames = {words[0] & 0xFFF: list(words) for words in result.frames}
    pairs = {name: (model[event.bx], frames[event.bx]) for name, event in zip(cases, events[1:])}
    check_puppi(pairs, reference_alpha())


CASES = ["puppi_edges", "crossing_mismatch_each_link", "buffer_at_limit", "vertex_and_tag_config_mid_run",
         "counters_saturate"]


@pytest.mark.parametrize("case", CASES)
def test_top_features(case):
    run_module(__name__, case)
