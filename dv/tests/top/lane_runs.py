import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from gpf_model import Model, Trace, generator

from . import checks
from . import stimulus as st
from .env import TopEnv
from .helpers import counter_reads
from .registers import COUNTERS, REG
from .traffic import FIRST_BX, LEAD_IN, cycles_for, event_list, first_phase0, rng_for, start, wait_not_busy

VERTEX_Z0 = 40
BACKPRESSURE_EVENTS = 36
LONG_STALLS = [(3 * st.PERIOD + 5, 150), (14 * st.PERIOD + 20, 300)]
RESET_CYCLES = 9
DECISION_PHASE = {"out": 253, "pup": 253, "jet": 361, "tau": 378}

# Every PV track and every core cluster with a PV lane in its cone enters the PUPPI stream at its own pt.
# Nothing links, no resolution cut applies and every such neutral weighs 256.
PLAIN_STREAM = {"HAD_DR2": 0, "EM_DR2": 0, "MU_DR2": 0, "RES_K": 0, "PUPPI_R2": 1 | 0xFFFF << 16,
                "PUP_THR_HADRON": 1, "PUP_THR_ELECTRON": 1, "PUP_THR_MUON": 1, "PUP_THR_NEUTRAL": 1,
                "PUP_THR_PHOTON": 1}
PLAIN_STREAM.update({f"PUPPI_MEDIAN{band}": 0x8000 for band in range(4)})
PLAIN_STREAM.update({f"PUPPI_RMS{band}": 0 for band in range(4)})


# FIELDS AND DISTANCES

def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def wrap(phi):
    return phi - 1440 if phi >= 720 else phi + 1440 if phi < -720 else phi


def clamp(value):
    return max(-256, min(256, value))


def dr2(first, second):
    """dR squared of two (eta, phi) places as the jet and tau stages compute it."""
    deta = clamp(first[0] - second[0])
    dphi = clamp(wrap(first[1] - second[1]))
    return deta * deta + dphi * dphi


def link_pt(out_pt):
    """Link pt that gives the output pt, 0.25 GeV units."""
    return 0xFFFF if out_pt >= 16383 else 2 * out_pt


# SETTINGS

async def write_settings(env, settings):
    for register, value in settings.items():
        await env.write(REG[register], value)


async def commit_settings(env, settings):
    await write_settings(env, settings)
    await env.write(REG["COMMIT"], 1)
    await wait_not_busy(env)


# DIRECTED CASES
# A case is (contents, settings, check): contents() gives the link lists of its events after the lock event, and
# check takes the (model event, frame words) of each of them.

def pair_records(events, model_events, frames, lane):
    """Model event and frame of the lane for every event after the lock event."""
    return pair_lanes(events, model_events, [frames], [lane])


def pair_lanes(events, model_events, frames, lanes):
    """Model event and the frame of each lane for every event after the lock event.

    frames holds one dict by crossing per lane, in the order of lanes.
    """
    model = {event.bx: event for event in model_events}
    records = []
    for event in events[1:]:
        assert event.bx in model, f"the model started no event with crossing {event.bx}"
        for lane, by_bx in zip(lanes, frames):
            assert event.bx in by_bx, f"no {lane.label} with crossing {event.bx}"
        records.append((model[event.bx], *(by_bx[event.bx] for by_bx in frames)))
    return records


def model_only(case, settings, lane, frame_problems, event_problems=None):
    """A directed case on the model alone, with the model's frames of the lane in place of the lane.

    frame_problems(words, event) judges each model frame, and
    event_problems(events), when given, every model event at once.
    """
    contents_of, _, check = case
    apb, cycle = [], 10
    for register, value in list(settings.items()) + [("COMMIT", 1)]:
        apb.append((cycle, True, REG[register], value, 0xF))
        cycle += 3
    events = event_list(contents_of(), VERTEX_Z0)
    phase0 = cycle + 40
    result = Model().run(Trace(ready_cycle=0, beats=generator.stream(events, phase0), apb=apb,
                               end_cycle=phase0 + st.PERIOD * len(events) + 500))
    frames = lane.model_frames(result)
    assert len(frames) == len(result.events) >= len(events) - 1, f"{len(frames)} {lane.label}s"
    if event_problems is not None:
        problems = event_problems(result.events)
        assert not problems, f"{len(problems)} problem(s) in the model events, first: {problems[0]}"
    for event in result.events:
        problems = frame_problems(lane.words(event), event)
        assert not problems, f"model {lane.label} of crossing {event.bx}: {problems}"
    check(pair_records(events, result.events, {words[0] & 0xFFF: list(words) for words in frames}, lane))


async def conclude(env, lane_problems, label, lane_always_ready=True, min_frames=1):
    """The environment's checks of every lane, then lane_problems(env). Every problem is logged before a failure."""
    failure = None
    try:
        await env.finish(lane_always_ready=lane_always_ready, min_frames=min_frames)
    except AssertionError as error:
        failure = error
    assert env.results, f"no model result: {failure}"
    problems = lane_problems(env)
    for problem in problems:
        env.log.error("%s: %s", label, problem)
    if failure is not None:
        raise failure
    assert not problems, f"{len(problems)} {label} check(s) failed, first: {problems[0]}"
    return counter_reads(env)


async def run_directed(dut, name, case, settings, lane, finish):
    """A directed case at the top level, each frame of the lane equal to the model's, then the case's check.

    lane can also be a tuple of lanes, and then check takes (model event, frame of each lane) in that order.
    Returns the environment.
    """
    contents_of, _, check = case
    lanes = lane if isinstance(lane, tuple) else (lane,)
    contents = contents_of()
    env = await start(dut, name, len(contents) + 2)
    await commit_settings(env, settings)
    events = event_list(contents, VERTEX_Z0)
    env.plan(generator.stream(events, max(first_phase0(env), env.cycle + LEAD_IN)), exact=True)

    failure = None
    try:
        await finish(env, min_frames=len(contents))
    except AssertionError as error:
        failure = error
    assert env.results, f"no model result: {failure}"
    frames = [checks.frames_by_bx(env.segment, each) for each in lanes]
    records = pair_lanes(events, env.results[-1].events, frames, lanes)
    for event, *words in records:
        for each, lane_words in zip(lanes, words):
            assert lane_words == each.words(event), f"{each.label} of crossing {event.bx} differs from the model"
    check(records)
    if failure is not None:
        raise failure
    return env


# BACKPRESSURE

def stalls_at(stalls):
    return lambda cycle: any(begin <= cycle < begin + length for begin, length in stalls)


def decided(result, lane):
    return [event for event in result.events if getattr(event, f"{lane.field_prefix}decided")]


def buffer_decisions(result, transfers, lane):
    """(written, words waiting) of every decided frame of the lane by the buffer rule, from its transfer cycles."""
    cycles = sorted(transfers)
    decisions, written_words = [], 0
    for event in decided(result, lane):
        decision = event.phase0 + DECISION_PHASE[lane.prefix]
        waiting = written_words - sum(1 for cycle in cycles if cycle < decision)
        written = waiting <= lane.frame_words
        written_words += lane.frame_words if written else 0
        decisions.append((written, waiting))
    return decisions


def header_cycles(env, lane):
    return [cycle for cycle, _ in env.frames(lane)]


def latency_problems(env, lane, latency, label):
    """Every frame of the lane written, none held back, each header at phase 0 plus the latency."""
    result = env.results[-1]
    written = [event for event in result.events if lane.words(event) is not None]
    problems = []
    if lane.transfers(env.segment) and lane.stalls(env.segment):
        problems.append(f"{label} held {lane.stalls(env.segment)} words back")
    if any(lane.dropped(event) for event in result.events):
        problems.append(f"{label} dropped frames")
    starts = header_cycles(env, lane)
    if len(starts) != len(written):
        problems.append(f"{len(starts)} {label} frames for {len(written)} written")
    problems += [f"{label} header at cycle {cycle} for phase 0 {event.phase0}"
                 for cycle, event in zip(starts, written) if cycle != event.phase0 + latency]
    return problems


def flag_problems(env, lane, header_fields):
    """A frame of the lane written after a drop of the lane carries the dropped flag, and no other one does."""
    flags = [header_fields(words[0])["dropped"] for _, words in env.frames(lane)]
    expected, pending = [], False
    for event in decided(env.results[-1], lane):
        if lane.dropped(event):
            pending = True
            continue
        expected.append(int(pending))
        pending = False
    if flags != expected:
        return [f"{lane.prefix} dropped flags {flags}, the drops give {expected}"]
    return []


def drops(result, lane):
    return [event.phase0 for event in result.events if lane.dropped(event)]


async def stall_run(dut, name, finish, stalls, pauses=None):
    """Physics traffic with stalls per lane, each (begin, length) counted from the lane's first header.

    pauses maps a lane to cycles of one-cycle pauses, counted the same way.
    """
    env = await start(dut, name, BACKPRESSURE_EVENTS)
    phase0 = first_phase0(env)
    source = generator.Generator("physics")
    env.plan(generator.stream(source.physics_run(FIRST_BX, BACKPRESSURE_EVENTS), phase0), exact=True)

    pauses = pauses or {}
    for lane in checks.LANES:
        start_cycle = phase0 + lane.latency
        stalled = stalls_at([(start_cycle + begin, length) for begin, length in stalls.get(lane, ())])
        short = {start_cycle + cycle for cycle in pauses.get(lane, ())}
        if stalls.get(lane) or short:
            getattr(env, f"set_{lane.prefix}_pause")(lambda cycle, stalled=stalled, short=short:
                                                     stalled(cycle) or cycle in short)
    values = await finish(env, lane_always_ready=not stalls.get(checks.OUT), min_frames=20)
    return env, values


# RESET AND INITIAL STATE

class ResetWatch:
    """A lane's tvalid sampled on every clock edge while rst_ni is low."""

    def __init__(self, dut, lane):
        self.dut = dut
        self.valid = getattr(dut, f"{lane.prefix}_tvalid_o")
        self.samples = 0
        self.high = 0

    def start(self):
        for edge in (RisingEdge, FallingEdge):
            cocotb.start_soon(self._watch(edge))
        return self

    async def _watch(self, edge):
        while True:
            await edge(self.dut.clk_i)
            await ReadOnly()
            if not int(self.dut.rst_ni.value):
                self.samples += 1
                self.high += int(self.valid.value)


def reset_env(dut, name, events, lane):
    """An environment for a run with one reset, and the watch of the lane's tvalid in reset."""
    env = TopEnv(dut, name, max_cycles=cycles_for(2 * events + 4))
    return env, ResetWatch(dut, lane)


async def reset_in_traffic(env, rng, lane, moment, register, value, counter):
    """Reset in cycle moment, then a write of register, its read, a read of counter and a COMMIT in the first
    cycles after reset, with a track and muon header in the first of them.

    Returns whether a word of the lane waited on the stalled lane when reset came, and the first ready cycle.
    """
    await env.wait_cycle(moment)
    valid = getattr(env.dut, f"{lane.prefix}_tvalid_o")
    ready_in = getattr(env.dut, f"{lane.prefix}_tready_i")
    held = bool(int(valid.value)) and not int(ready_in.value)
    reset = cocotb.start_soon(env.reset(cycles=RESET_CYCLES))
    await env.wait_cycle(env.cycle + 3)
    assert env.in_reset
    ready = env.next_ready_cycle

    accesses = [(ready, True, REG[register], value), (ready + 2, False, REG[register], 0),
                (ready + 4, False, COUNTERS[counter], 0), (ready + 6, True, REG["COMMIT"], 1)]
    for cycle, write, address, data in accesses:
        cocotb.start_soon(env.access_at(cycle, write, address, data))
    early = st.random_event(rng, 1000, st.Region(), occupancy=(3, 0, 0, 1), lags=[0, 0, 0, 0])
    beats = st.schedule([early], ready)
    env.plan([beats[st.TRK], [], [], beats[st.MU]], exact=True)
    await reset
    return held, ready


def reset_problems(env, watch, lane, held, ready, register, value):
    """The lane low in reset and busy before it, and the first-cycle accesses of reset_in_traffic."""
    name = lane.prefix
    reads = {access[0]: access[5] for access in env.segment.apb if not access[1]}
    problems = []
    if not held:
        problems.append(f"no {name} word waited on the stalled lane when reset came")
    if watch.high or watch.samples < 2 * RESET_CYCLES:
        problems.append(f"{name}_tvalid_o high in {watch.high} of {watch.samples} samples in reset")
    if len(env.segments) != 2 or not lane.transfers(env.segments[0]):
        problems.append(f"no {name} transfer before the reset")
    if env.segment.beats[st.TRK][0][0] != ready:
        problems.append("the track header did not transfer in the first cycle after reset")
    if [reads.get(ready + 2), reads.get(ready + 4)] != [value, 0]:
        problems.append(f"{register} and the counter read {[reads.get(ready + 2), reads.get(ready + 4)]}")
    return problems


async def random_initial_state(dut, name, addresses, finish):
    """Reads of addresses in the first cycles after reset from random initial state, then physics traffic."""
    env = await start(dut, name, 20)
    for step, address in enumerate(addresses):
        cocotb.start_soon(env.access_at(env.ready_cycle + 4 + 2 * step, False, address))
    source = generator.Generator("physics")
    events = source.physics_run(FIRST_BX, 20)
    env.plan(generator.stream(events, first_phase0(env), generator.random_lags(rng_for(name), len(events))),
             exact=True)
    await finish(env, min_frames=15)
    return env


# SETTINGS UNDER TRAFFIC

def token_problems(events, commit_cycle, values, until=None):
    """The token event and every later one up to until run with values, the event before does not.

    Returns the problems, the events that run with values and the index of the token event.
    """
    token = next((index for index, event in enumerate(events) if event.phase0 >= commit_cycle), None)
    if not token:
        return [f"no event on both sides of the COMMIT at cycle {commit_cycle}"], [], None
    after = [event for event in events[token:] if until is None or event.phase0 < until]
    problems = [f"event at phase 0 {event.phase0} runs with {[event.config[key] for key in values]}"
                for event in after if any(event.config[key] != value for key, value in values.items())]
    if all(events[token - 1].config[key] == value for key, value in values.items()):
        problems.append(f"event at phase 0 {events[token - 1].phase0}, before the token, runs with {values}")
    return problems, after, token


def refused_and_commits(env):
    """(COMMIT cycles accepted, refused write addresses, (cycle, address, refused) of every write)."""
    writes = [(access[0], access[2], access[6]) for access in env.segment.apb if access[1]]
    commits = [cycle for cycle, address, refused in writes if address == REG["COMMIT"] and not refused]
    refused = [address for _, address, error in writes if error]
    return commits, refused, writes
