import zlib
from dataclasses import dataclass, field

import cocotb
import numpy as np
import pytest
from common.runner import DEFAULT_SEED
from gpf_model import Model, Trace

from . import halo_traffic as ht
from . import stimulus as st
from .env import TopEnv
from .helpers import counter_reads, table_test
from .registers import REG, halo_ctrl, region_center, region_core, region_halo
from .traffic import FIRST_BX, LEAD_IN, commit, cycles_for, first_phase0, random_events, run_module, wait_not_busy

ALL_ON = halo_ctrl(send=True, minus=True, plus=True)
LIGHT = (12, 8, 6, 2)  # link objects of the short runs
NEIGHBOUR = (6, 4, 3, 1)  # objects a neighbour sends per event
COMMIT_LEAD = 30  # shadow writes of a mid-run commit start this many cycles before its phase 0


def rng_for(name):
    # The seed of the simulation run, or the runner's default seed on the model alone
    return np.random.default_rng([zlib.crc32(name.encode()), getattr(cocotb, "RANDOM_SEED", DEFAULT_SEED)])


@dataclass
class Stimulus:
    """Link beats, both input groups and the mid-run commits of one run, placed from our first phase 0."""

    beats: list
    halo: dict
    phase0s: list  # started events, the ones started on misses included
    commits: list = field(default_factory=list)  # (event number, settings), COMMIT in that event's phase 0
    notes: dict = field(default_factory=dict)


def events_for(rng, count, region=None, occupancy=LIGHT, **kwargs):
    return random_events(rng, count, region or st.Region(), occupancy=occupancy, **kwargs)


def both_sides(rng, region, phase0, count, shifts=(0, 0), counts=NEIGHBOUR, **kwargs):
    return {side: ht.group_beats(ht.neighbour_run(rng, region, side, phase0, count, FIRST_BX, shift=shift,
                                                  counts=counts, **kwargs))
            for side, shift in zip(ht.SIDES, shifts)}


def event_at(result, phase0):
    return next((event for event in result.events if event.phase0 == phase0), None)


def flags_of(result, phase0s):
    """Exchange flags (minus, plus) of the model event at each phase 0."""
    flags = []
    for phase0 in phase0s:
        event = event_at(result, phase0)
        flags.append(None if event is None else (bool(event.halo_flags["minus"]), bool(event.halo_flags["plus"])))
    return flags


def numbered_events(stimulus, result, count, problems):
    """Model events 1 to count - 1 of the run by their phase 0, each missing one noted in problems."""
    for number, phase0 in enumerate(stimulus.phase0s[:count - 1], start=1):
        event = event_at(result, phase0)
        if event is None:
            problems.append(f"no model event {number}")
            continue
        yield number, event


def stored_exchange(event, side=None):
    """Exchange objects of the model event in its stores, of one side or of both."""
    return sum(1 for log in event.stores.values() for item in log.stored
               if item.exchanged and (side is None or item.source == side))


# RISE OF THE ACTIVE BIT

RISE_COUNT = 10
RISE_RISES = {"minus": {1: 0, 2: 8, 3: 9, 5: -1, 6: 0, 7: 8}, "plus": {1: 0, 2: -1, 3: 8, 4: 9, 6: 0, 7: 8}}
RISE_SKIP = {"minus": (4,), "plus": (5,)}  # keeps two neighbour events from overlapping


def rise_build(rng, phase0):
    """Active bits rising at the receiver's phases 0 and 8 (opened), 9 and -1 (flagged), and an event without one."""
    region = st.Region()
    halo = {side: ht.group_beats(ht.neighbour_run(rng, region, side, phase0, RISE_COUNT, FIRST_BX,
                                                  rises=RISE_RISES[side], skip=RISE_SKIP[side]))
            for side in ht.SIDES}
    return Stimulus(st.schedule(events_for(rng, RISE_COUNT, region), phase0), halo, ht.phase0s_of(phase0, RISE_COUNT))


def rise_check(stimulus, result):
    problems = []
    for index, side in enumerate(ht.SIDES):
        for number, rise in RISE_RISES[side].items():
            flagged = flags_of(result, [stimulus.phase0s[number - 1]])[0]
            if flagged is None or flagged[index] != (rise in (9, -1)):
                problems.append(f"{side} rise at phase {rise} of event {number}: model flags {flagged}")
        for number in RISE_SKIP[side]:
            flagged = flags_of(result, [stimulus.phase0s[number - 1]])[0]
            if flagged is None or not flagged[index]:
                problems.append(f"{side} without a rise in event {number}: model flags {flagged}")
    return problems


# BACK-TO-BACK FULL EVENTS

FULL_COUNT = 16
FULL_DISABLE = 9


def full_build(rng, phase0):
    """Full events back to back, neighbours 4 cycles ahead, the minus side disabled by a COMMIT in a phase 0."""
    region = st.Region()
    halo = both_sides(rng, region, phase0, FULL_COUNT, shifts=(-4, -4), counts=(10, 8, 6, 2))
    events = events_for(rng, FULL_COUNT, region, occupancy=st.CAPACITY)
    return Stimulus(st.schedule(events, phase0), halo, ht.phase0s_of(phase0, FULL_COUNT),
                    commits=[(FULL_DISABLE, {"HALO_CTRL": halo_ctrl(send=True, plus=True)})])


def full_check(stimulus, result):
    problems = []
    for number, event in numbered_events(stimulus, result, FULL_COUNT, problems):
        minus_on = number < FULL_DISABLE
        if bool(event.config["rx_minus_enable"]) != minus_on:
            problems.append(f"event {number} runs with rx_minus_enable {event.config['rx_minus_enable']}")
        if any(event.halo_flags.values()):
            problems.append(f"event {number} flagged {event.halo_flags}")
        if (stored_exchange(event, "minus") > 0) != minus_on or not stored_exchange(event, "plus"):
            problems.append(f"event {number} stores {stored_exchange(event, 'minus')} minus and "
                            f"{stored_exchange(event, 'plus')} plus objects")
    return problems


# GEOMETRY AND ENABLES UNDER TRAFFIC

SWITCH_COUNT = 16
SWITCH_EVENT = 8
SWITCH_REGION = st.Region(center_eta=40, center_phi=-30, core_eta_half=150, core_phi_half=96, halo_eta=60,
                      halo_phi=50)
SWITCH_MISSING = (3, 4, 10, 11)  # events without a hadronic header


def geometry(region):
    return {"REGION_CENTER": region_center(region.center_eta, region.center_phi),
            "REGION_CORE": region_core(region.core_eta_half, region.core_phi_half),
            "REGION_HALO": region_halo(region.halo_eta, region.halo_phi)}


def switched_run(rng, phase0, count, switch, regions, shifts=(-4, -4), occupancy=LIGHT, **kwargs):
    """Link events and neighbours of each event placed by the geometry in force for it."""
    events = [*events_for(rng, switch, regions[0], occupancy), *events_for(rng, count, regions[1], occupancy)[switch:]]
    halo = {}
    for side, shift in zip(ht.SIDES, shifts):
        early = ht.neighbour_run(rng, regions[0], side, phase0, count, FIRST_BX, shift=shift, **kwargs)
        late = ht.neighbour_run(rng, regions[1], side, phase0, count, FIRST_BX, shift=shift, **kwargs)
        halo[side] = ht.group_beats(early[:switch - 1] + late[switch - 1:])
    return events, halo


def switch_build(rng, phase0):
    """Geometry and enables committed in a phase 0 under traffic, neighbours ahead, hadronic headers missing."""
    events, halo = switched_run(rng, phase0, SWITCH_COUNT, SWITCH_EVENT, (st.Region(), SWITCH_REGION))
    for number in SWITCH_MISSING:
        events[number].links[st.HAD] = st.LinkEvent([])
    settings = dict(geometry(SWITCH_REGION), HALO_CTRL=halo_ctrl(send=True, minus=True))
    return Stimulus(st.schedule(events, phase0), halo, ht.phase0s_of(phase0, SWITCH_COUNT),
                    commits=[(SWITCH_EVENT, settings)])


def switch_check(stimulus, result):
    problems = []
    for number, event in numbered_events(stimulus, result, SWITCH_COUNT, problems):
        new = number >= SWITCH_EVENT
        moved = event.config["core_phi_half"] == SWITCH_REGION.core_phi_half
        if moved != new or bool(event.config["rx_plus_enable"]) == new:
            problems.append(f"event {number} does not run with the geometry and enables of its side of the commit")
        if bool(event.flags[st.HAD]["missing"]) != (number in SWITCH_MISSING):
            problems.append(f"event {number}: hadronic missing flag {event.flags[st.HAD]['missing']}")
        if any(event.halo_flags.values()) or not stored_exchange(event, "minus"):
            problems.append(f"event {number}: flags {event.halo_flags}, {stored_exchange(event, 'minus')} stored")
    return problems


# STORE ENDS

STORE_COUNT = 9


def core_word(rng, link, region, pt=None):
    eta = int(rng.integers(-region.core_eta_half, region.core_eta_half))
    phi = int(rng.integers(-region.core_phi_half + 10, region.core_phi_half - 10))
    return ht.object_word(rng, link, region.global_eta(eta), region.global_phi(phi), pt)


def store_event(rng, region, bx, kind):
    """Late core muons after early exchange muons, or a track store that fills from both ends."""
    links = [st.LinkEvent([]) for _ in st.LINKS]
    vertex = st.vertex_word(int(rng.integers(-100, 100)))
    if kind == "muons":
        muons = [core_word(rng, st.MU, region) for _ in range(4)]
        links[st.MU] = st.link_event(bx, [vertex] + muons, 0, 4, gaps=[0, 20, 2, 2, 2])
        links[st.TRK] = st.link_event(bx, [core_word(rng, st.TRK, region) for _ in range(6)], 0, 6)
    else:
        tracks = [core_word(rng, st.TRK, region) for _ in range(28)]
        links[st.TRK] = st.link_event(bx, tracks, 0, 28, gaps=[4] + [0] * 27)
        links[st.MU] = st.link_event(bx, [vertex], 0, 0)
    links[st.HAD] = st.link_event(bx, [core_word(rng, st.HAD, region) for _ in range(4)], 0, 4)
    links[st.EM] = st.link_event(bx, [], 0, 0)
    return st.Event(bx, links)


def store_build(rng, phase0):
    """Core muons after the exchange muons, and link tracks meeting exchange tracks in a full track store."""
    region = st.Region()
    kinds = ["muons" if number % 2 else "tracks" for number in range(STORE_COUNT)]
    events = [store_event(rng, region, st.bx_advance(FIRST_BX, number), kind) for number, kind in enumerate(kinds)]
    halo = {}
    for side in ht.SIDES:
        sends = ht.neighbour_run(rng, region, side, phase0, STORE_COUNT, FIRST_BX, counts=(12, 0, 0, 2))
        for send in sends:
            # Exchange muons and half the tracks early, the other tracks after the link tracks
            send.offsets = [list(range(5, 11)) + list(range(36, 42)), [], [], [5, 6]]
        halo[side] = ht.group_beats(sends)
    return Stimulus(st.schedule(events, phase0), halo, ht.phase0s_of(phase0, STORE_COUNT), notes={"kinds": kinds})


def store_check(stimulus, result):
    problems = []
    kinds = stimulus.notes["kinds"]
    seen = set()
    for number, event in numbered_events(stimulus, result, STORE_COUNT, problems):
        store = event.stores["MU" if kinds[number] == "muons" else "TRK"]
        if store.lost:
            seen.add(f"{kinds[number]} lost")
        if store.full:
            seen.add(f"{kinds[number]} full")
    for wanted in ("muons lost", "tracks lost", "tracks full"):
        if wanted not in seen:
            problems.append(f"no model event shows {wanted}")
    return problems


# ACTIVE BIT CUT SHORT

CUT_COUNT = 8
CUT_LENGTHS = {"minus": {2: 20, 4: 39, 6: 1}, "plus": {3: 12, 5: 39}}


def cut_build(rng, phase0):
    """Active bits cut short after 1 to 39 cycles, and bits from phase 8 to phase 48 that are not flagged."""
    region = st.Region()
    halo = {side: ht.group_beats(ht.neighbour_run(rng, region, side, phase0, CUT_COUNT, FIRST_BX, shift=4,
                                                  lengths=CUT_LENGTHS[side], counts=(10, 6, 4, 2)))
            for side in ht.SIDES}
    return Stimulus(st.schedule(events_for(rng, CUT_COUNT, region), phase0), halo, ht.phase0s_of(phase0, CUT_COUNT))


def cut_check(stimulus, result):
    problems = []
    for index, side in enumerate(ht.SIDES):
        for number, phase0 in enumerate(stimulus.phase0s[:CUT_COUNT - 1], start=1):
            flags = flags_of(result, [phase0])[0]
            if flags is None or flags[index] != (number in CUT_LENGTHS[side]):
                problems.append(f"{side} event {number}: model flags {flags}")
    cut = event_at(result, stimulus.phase0s[1])
    if cut is None or not stored_exchange(cut, "minus"):
        problems.append("the minus objects sent before the cut are not stored")
    return problems


# ONE LINK AND TWO EXCHANGE WRITES IN ONE CYCLE

SAME_COUNT = 6


def same_cycle_build(rng, phase0):
    """A link object and an object of each side for one store in every port cycle of a burst."""
    region = st.Region()
    events = []
    for number in range(SAME_COUNT):
        bx = st.bx_advance(FIRST_BX, number)
        links = []
        for link, count in enumerate((8, 6, 4, 2)):
            words = [core_word(rng, link, region) for _ in range(count)]
            if link == st.MU:
                words = [st.vertex_word(0)] + words
                links.append(st.link_event(bx, words, 0, count, gaps=[0, 4] + [0] * (count - 1)))
            else:
                links.append(st.link_event(bx, words, 0, count, gaps=[4] + [0] * (count - 1)))
        events.append(st.Event(bx, links))
    halo = {}
    for side in ht.SIDES:
        sends = ht.neighbour_run(rng, region, side, phase0, SAME_COUNT, FIRST_BX, counts=(8, 6, 4, 2))
        for send in sends:
            # Our link objects of every class arrive from phase 5, so each port cycle carries three writes
            send.offsets = [list(range(5, 5 + len(words))) for words in send.lanes]
            send.offsets[st.MU] = [6, 7]
        halo[side] = ht.group_beats(sends)
    return Stimulus(st.schedule(events, phase0), halo, ht.phase0s_of(phase0, SAME_COUNT))


def same_cycle_check(stimulus, result):
    problems = []
    full = 0
    for phase0 in stimulus.phase0s[:SAME_COUNT - 1]:
        event = event_at(result, phase0)
        if event is None:
            return ["model event missing"]
        full += len(event.stores["MU"].full)
        if stored_exchange(event, "minus") < 18 or stored_exchange(event, "plus") < 18:
            problems.append(f"phase 0 {phase0}: {stored_exchange(event, 'minus')} minus and "
                            f"{stored_exchange(event, 'plus')} plus objects stored")
    if not full:
        problems.append("no plus muon found the muon store full")
    return problems


# CROSSING MISMATCH, MISSING NEIGHBOUR, OBJECTS IN THE CORE AND OUTSIDE

PARTITION_COUNT = 8
PARTITION_PLACES = ["halo", "core", "halo", "outside"]


def partition_build(rng, phase0):
    """Wrong crossing numbers, a missing neighbour, exchange objects in our core and outside our region."""
    region = st.Region()
    halo = {
        "minus": ht.group_beats(ht.neighbour_run(rng, region, "minus", phase0, PARTITION_COUNT, FIRST_BX,
                                                 where=PARTITION_PLACES, bxs={2: 17, 5: st.bx_advance(FIRST_BX, 4)})),
        "plus": ht.group_beats(ht.neighbour_run(rng, region, "plus", phase0, PARTITION_COUNT, FIRST_BX, shift=-2,
                                                where=PARTITION_PLACES, skip=(3, 4), bxs={6: 100})),
    }
    return Stimulus(st.schedule(events_for(rng, PARTITION_COUNT, region), phase0), halo,
                    ht.phase0s_of(phase0, PARTITION_COUNT))


def partition_check(stimulus, result):
    flags = flags_of(result, stimulus.phase0s[:PARTITION_COUNT - 1])
    want = [(number in (2, 5), number in (3, 4, 6)) for number in range(1, PARTITION_COUNT)]
    problems = [] if flags == want else [f"model flags {flags}, expected {want}"]
    rejected = [reason for event in result.events for log in event.stores.values() for _, _, reason in log.rejected]
    for reason in ("in the core", "outside the region"):
        if reason not in rejected:
            problems.append(f"no exchange object rejected {reason}")
    return problems


# PHI WRAP

WRAP_COUNT = 14
WRAP_SWITCH = 7
WRAP_REGIONS = (st.Region(center_phi=690), st.Region(center_phi=-700))


def wrap_build(rng, phase0):
    """Regions centred next to plus pi and then minus pi, exchange objects beyond the wrap."""
    events, halo = switched_run(rng, phase0, WRAP_COUNT, WRAP_SWITCH, WRAP_REGIONS, shifts=(2, -3))
    settings = {"REGION_CENTER": region_center(0, WRAP_REGIONS[1].center_phi)}
    return Stimulus(st.schedule(events, phase0), halo, ht.phase0s_of(phase0, WRAP_COUNT),
                    commits=[(WRAP_SWITCH, settings)])


def wrap_check(stimulus, result):
    problems = []
    crossed = {"minus": 0, "plus": 0}
    for event in result.events:
        for log in event.stores.values():
            for item in log.stored:
                if item.exchanged and (item.obj.phi < 0) != (event.config["center_phi"] < 0):
                    crossed[item.source] += 1
        if any(event.halo_flags.values()) and event.phase0 in stimulus.phase0s[:WRAP_COUNT - 1]:
            problems.append(f"phase 0 {event.phase0} flagged {event.halo_flags}")
    if crossed["plus"] == 0 or crossed["minus"] == 0:
        problems.append(f"exchange objects stored across the wrap: {crossed}")
    return problems


# ONE SIDE SWITCHED UNDER TRAFFIC

ONE_SIDE_COUNT = 18
ONE_SIDE_COMMITS = [(3, {"HALO_CTRL": halo_ctrl(send=True, minus=True)}), (10, {"HALO_CTRL": halo_ctrl(send=True)})]


def one_side_build(rng, phase0):
    """The minus side enabled and disabled by commits under traffic, the plus side off throughout."""
    region = st.Region()
    halo = both_sides(rng, region, phase0, ONE_SIDE_COUNT, shifts=(3, -1))
    return Stimulus(st.schedule(events_for(rng, ONE_SIDE_COUNT, region), phase0), halo,
                    ht.phase0s_of(phase0, ONE_SIDE_COUNT), commits=ONE_SIDE_COMMITS)


def one_side_check(stimulus, result):
    problems = []
    for number, event in numbered_events(stimulus, result, ONE_SIDE_COUNT, problems):
        minus_on = 3 <= number < 10
        if stored_exchange(event, "plus") or (stored_exchange(event, "minus") > 0) != minus_on:
            problems.append(f"event {number} stores {stored_exchange(event, 'minus')} minus and "
                            f"{stored_exchange(event, 'plus')} plus objects")
    return problems


# LINK OBJECTS IN THE HALO, SEND RULE, LATE BEATS

SEND_COUNT = 20
SEND_COMMITS = [(4, {"HALO_CTRL": halo_ctrl(minus=True, plus=True)}), (11, {"HALO_CTRL": ALL_ON})]


def late_event(rng, region, bx):
    """Every link past the contract: header at phase 7 and objects up to phase 47, many in the send band."""
    links = []
    for link, count in enumerate((26, 18, 12, 4)):
        words = []
        for _ in range(count):
            eta = int(rng.integers(-region.core_eta_half - region.halo_eta, region.core_eta_half + region.halo_eta))
            phi = int(rng.integers(-region.core_phi_half - region.halo_phi, region.core_phi_half + region.halo_phi))
            words.append(ht.object_word(rng, link, region.global_eta(eta), region.global_phi(phi)))
        if link == st.MU:
            words = [st.vertex_word(0)] + words
        spacing = [0] * len(words)
        spacing[len(words) // 2] = 47 - 7 - len(words)
        links.append(st.link_event(bx, words, 7, count, gaps=spacing))
    return st.Event(bx, links)


def send_build(rng, phase0):
    """Link objects in an enabled halo, the send band, late link beats and send_enable switched by commits."""
    region = st.Region()
    events = events_for(rng, SEND_COUNT, region, occupancy=st.CAPACITY)
    for number in (2, 6, 12, 13):
        events[number] = late_event(rng, region, st.bx_advance(FIRST_BX, number))
    halo = both_sides(rng, region, phase0, SEND_COUNT, shifts=(-4, 4))
    return Stimulus(st.schedule(events, phase0), halo, ht.phase0s_of(phase0, SEND_COUNT), commits=SEND_COMMITS)


def send_check(stimulus, result):
    problems = []
    sent = {}
    for beat in result.halo_out:
        for phase0 in stimulus.phase0s:
            if phase0 <= beat.cycle < phase0 + st.PERIOD:
                sent[phase0] = sent.get(phase0, 0) + sum(word is not None for word in beat.lanes)
    for number, phase0 in enumerate(stimulus.phase0s[:SEND_COUNT - 1], start=1):
        if (sent.get(phase0, 0) > 0) != (number < 4 or number >= 11):
            problems.append(f"event {number}: the model sends {sent.get(phase0, 0)} objects")
    if not result.counters.get("HALO_LATE"):
        problems.append("the model counts no late beat")
    if not any(result.counters.get(f"{link}_OUTSIDE") for link in ("TRK", "HAD", "EM", "MU")):
        problems.append("the model discards no link object in the halo")
    return problems


ON = {"HALO_CTRL": ALL_ON}

# Stimulus, check of the model's result, events, settings committed before the traffic
CASES = {
    "halo_active_rise": (rise_build, rise_check, RISE_COUNT, ON),
    "halo_back_to_back_full": (full_build, full_check, FULL_COUNT, ON),
    "halo_geometry_mid_run": (switch_build, switch_check, SWITCH_COUNT, ON),
    "halo_store_ends_meet": (store_build, store_check, STORE_COUNT, ON),
    "halo_active_cut_short": (cut_build, cut_check, CUT_COUNT, ON),
    "halo_three_writes_one_cycle": (same_cycle_build, same_cycle_check, SAME_COUNT, ON),
    "halo_partition_errors": (partition_build, partition_check, PARTITION_COUNT, ON),
    "halo_phi_wrap": (wrap_build, wrap_check, WRAP_COUNT,
                      dict(ON, REGION_CENTER=region_center(0, WRAP_REGIONS[0].center_phi))),
    "halo_one_side_mid_run": (one_side_build, one_side_check, ONE_SIDE_COUNT,
                              {"HALO_CTRL": halo_ctrl(send=True)}),
    "halo_send_rule": (send_build, send_check, SEND_COUNT, ON),
}


# RUNS

def received(segment, side, first):
    return sum(1 for cycle, _, _, lanes in segment.halo_in[side] if cycle >= first
               for word in lanes if word is not None)


def exchange_problems(env, always_on=()):
    """HALO_SENT against the observed output group, and stored plus discarded against received for every side
    that was enabled in every event of the final segment."""
    values, segment, result = counter_reads(env), env.segment, env.results[-1]
    sent = sum(1 for _, _, _, lanes in segment.halo_out for word in lanes if word is not None)
    problems = [] if values["HALO_SENT"] == sent else [f"HALO_SENT reads {values['HALO_SENT']}, {sent} sent"]
    if not result.events:
        return problems + ["no event in the final segment"]
    for side in always_on:
        if not all(event.config[f"rx_{side}_enable"] for event in result.events):
            problems.append(f"the {side} side is not enabled in every event")
            continue
        taken = values[f"HALO_{side.upper()}_STORED"] + values[f"HALO_{side.upper()}_DISCARDED"]
        beats = received(segment, side, result.events[0].phase0)
        if taken != beats:
            problems.append(f"{side} side stored plus discarded {taken}, {beats} lane beats received")
    return problems


async def apply_commits(env, stimulus):
    for number, settings in stimulus.commits:
        phase0 = stimulus.phase0s[number - 1]
        await wait_not_busy(env)
        for register, value in settings.items():
            await env.write(REG[register], value)
        if env.cycle + 4 >= phase0:
            raise AssertionError(f"the commit of event {number} comes too late, cycle {env.cycle}")
        await env.access_at(phase0, True, REG["COMMIT"], 1)


async def begin(dut, name, count, settings, **kwargs):
    env = TopEnv(dut, name, max_cycles=cycles_for(count + 8))
    await env.start(**kwargs)
    await commit(env, settings)
    await wait_not_busy(env)
    return env, max(first_phase0(env), env.cycle + LEAD_IN)


def plan(env, stimulus):
    env.plan(stimulus.beats, exact=True)
    for side, beats in stimulus.halo.items():
        env.plan_halo(side, beats)


async def run_case(dut, name):
    build, check, count, initial = CASES[name]
    env, phase0 = await begin(dut, name, count, initial)
    stimulus = build(rng_for(name), phase0)
    plan(env, stimulus)
    await apply_commits(env, stimulus)
    always_on = [side for side in ht.SIDES if not stimulus.commits]
    failure = None
    try:
        await env.finish(min_frames=count - 2)
    except AssertionError as error:
        failure = error
    assert env.results, f"no model result: {failure}"
    problems = check(stimulus, env.results[-1]) + exchange_problems(env, always_on)
    for problem in problems:
        env.log.error("exchange case: %s", problem)
    if failure is not None:
        raise failure
    assert not problems, f"{len(problems)} check(s) failed, first: {problems[0]}"


for _name in CASES:
    globals()[_name + "_test"] = table_test(__name__, _name, run_case, CASES[_name][0].__doc__)


def model_only(name):
    """A case on the model alone, with the APB accesses placed as the testbench places them."""
    build, check, _, initial = CASES[name]
    apb = [(10 + 3 * index, True, REG[register], value, 0xF) for index, (register, value) in enumerate(initial.items())]
    apb.append((apb[-1][0] + 3, True, REG["COMMIT"], 1, 0xF))
    phase0 = 80
    stimulus = build(rng_for(name), phase0)
    for number, settings in stimulus.commits:
        cycle = stimulus.phase0s[number - 1]
        for offset, (register, value) in enumerate(settings.items()):
            apb.append((cycle - COMMIT_LEAD + 3 * offset, True, REG[register], value, 0xF))
        apb.append((cycle, True, REG["COMMIT"], 1, 0xF))
    apb.sort()
    end = stimulus.phase0s[-1] + 400
    result = Model().run(Trace(ready_cycle=0, beats=stimulus.beats, apb=apb, end_cycle=end, halo_in=stimulus.halo))
    return stimulus, result, check(stimulus, result)


# LONG RUN

OCCUPANCY_EVENTS = 1000


@cocotb.test()
async def halo_full_occupancy_1000(dut):
    """1,000 full events with the exchange on both sides and a full send band: no stall, one frame per cadence on
    each lane at phase 0 plus 256, every frame bit-exact."""
    name = "halo_full_occupancy_1000"
    env, phase0 = await begin(dut, name, OCCUPANCY_EVENTS, {"HALO_CTRL": ALL_ON})
    rng = rng_for(name)
    events = events_for(rng, OCCUPANCY_EVENTS + 1, occupancy=st.CAPACITY)
    plan(env, Stimulus(st.schedule(events, phase0),
                       both_sides(rng, st.Region(), phase0, OCCUPANCY_EVENTS + 1, shifts=(-4, 4),
                                  counts=(12, 8, 6, 2)),
                       []))
    await env.finish(min_frames=OCCUPANCY_EVENTS)

    result, segment = env.results[-1], env.segment
    problems = exchange_problems(env, ht.SIDES)
    for lane, transfers in (("main", segment.out), ("PUPPI", segment.pup)):
        starts = [transfers[word][0] for word in range(0, len(transfers), st.PERIOD)]
        gaps = {later - earlier for earlier, later in zip(starts, starts[1:])}
        latencies = {cycle - event.phase0 for cycle, event in zip(starts, result.events)}
        if len(starts) < OCCUPANCY_EVENTS or gaps != {st.PERIOD} or latencies != {256}:
            problems.append(f"{lane} lane: {len(starts)} frames, {sorted(gaps)} apart, latency {sorted(latencies)}")
    if segment.out_stalls or segment.pup_stalls:
        problems.append(f"words held back: main {segment.out_stalls}, PUPPI {segment.pup_stalls}")
    if any(any(event.halo_flags.values()) for event in result.events[:OCCUPANCY_EVENTS - 1]):
        problems.append("an event of the run is flagged")
    assert not problems, f"{len(problems)} check(s) failed, first: {problems[0]}"


# RANDOM INITIAL STATE

@cocotb.test()
async def halo_random_initial_state(dut):
    """From random initial state, the exchange committed on and traffic from both neighbours, bit-exact."""
    name = "halo_random_initial_state"
    count = 12
    env, phase0 = await begin(dut, name, count, {"HALO_CTRL": ALL_ON})
    rng = rng_for(name)
    region = st.Region()
    plan(env, Stimulus(st.schedule(events_for(rng, count, region, gaps=True), phase0),
                       both_sides(rng, region, phase0, count, shifts=(-3, 2)), []))
    await env.finish(min_frames=count - 2)
    problems = exchange_problems(env, ht.SIDES)
    assert not problems, f"{len(problems)} check(s) failed, first: {problems[0]}"


# RESET UNDER TRAFFIC

RESET_COUNT = 10
RESET_AT_EVENT = 6


@cocotb.test()
async def halo_reset_mid_traffic(dut):
    """Reset while both sides are open and the output group is active, the neighbours sending on, then HALO_CTRL
    written and a header taken in the first cycle after reset, the exchange committed again and traffic resumed."""
    name = "halo_reset_mid_traffic"
    rng = rng_for(name)
    region = st.Region()
    env, phase0 = await begin(dut, name, 3 * RESET_COUNT, {"HALO_CTRL": ALL_ON})
    plan(env, Stimulus(st.schedule(events_for(rng, RESET_COUNT, region), phase0),
                       both_sides(rng, region, phase0, RESET_COUNT, shifts=(-2, 3)), []))

    moment = phase0 + RESET_AT_EVENT * st.PERIOD + 21
    await env.wait_cycle(moment)
    reset = cocotb.start_soon(env.reset(cycles=9))
    await env.wait_cycle(env.cycle + 3)
    assert env.in_reset
    ready = env.next_ready_cycle
    cocotb.start_soon(env.access_at(ready, True, REG["HALO_CTRL"], ALL_ON))
    early = st.random_event(rng, 1000, region, occupancy=(3, 0, 0, 1), lags=[0, 0, 0, 0])
    beats = st.schedule([early], ready)
    env.plan([beats[st.TRK], [], [], beats[st.MU]], exact=True)
    await reset

    await env.wait_cycle(ready + 4)
    await env.write(REG["COMMIT"], 1)
    await wait_not_busy(env)

    # The neighbours go on with the events of the old grid while we hunt, so ours start after them
    second = max(first_phase0(env), env.cycle + LEAD_IN, env.last_planned() + LEAD_IN)
    plan(env, Stimulus(st.schedule(events_for(rng, RESET_COUNT, region), second),
                       both_sides(rng, region, second, RESET_COUNT, shifts=(-1, 1)), []))
    await env.finish(min_frames=RESET_COUNT - 2)

    problems = exchange_problems(env, ht.SIDES)
    if len(env.segments) != 2 or not env.segments[0].halo_out or not env.segments[1].halo_in["minus"]:
        problems.append("no exchange traffic before or after the reset")
    if env.segment.beats[st.TRK][0][0] != ready:
        problems.append("the header planned in the first cycle after reset did not transfer then")
    assert not problems, f"{len(problems)} check(s) failed, first: {problems[0]}"


# PYTEST

SHORT = list(CASES)


@pytest.mark.parametrize("case", SHORT)
def test_halo_case_on_model(case):
    """Each case's stimulus on the model alone reaches the situation it is written for."""
    _, _, problems = model_only(case)
    assert not problems, f"{len(problems)} problem(s), first: {problems[0]}"


@pytest.mark.parametrize("case", SHORT + ["halo_full_occupancy_1000", "halo_reset_mid_traffic"])
def test_top_halo(case):
    run_module(__name__, case)


@pytest.mark.parametrize("case", ["halo_random_initial_state"])
def test_top_halo_xrand(case):
    run_module(__name__, case, build="sim_xrand", random_init=True)
