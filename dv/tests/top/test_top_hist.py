import cocotb
import pytest
from gpf_model import Model, Trace, generator
from gpf_model.formats import Cluster, Muon, Track

from . import checks
from . import halo_traffic as ht
from . import stimulus as st
from .helpers import table_test
from .lane_runs import PLAIN_STREAM, VERTEX_Z0, commit_settings, link_pt
from .registers import (COUNTERS, HIST_BINS, HIST_PENDING, HIST_RESET_WIDTHS, HIST_SWAP, HISTOGRAMS, REG,
                        STATUS_COMMIT_BUSY, halo_ctrl, hist_widths, hist_window)
from .traffic import FIRST_BX, LEAD_IN, event_list, first_phase0, run_module, start

UPDATE_FIRST = 222  # the record of the event at phase 0 P is in flight in P + 222 to P + 230
UPDATE_LAST = 230
TOP_BIN = HIST_BINS - 1
MISS_EVENTS = 3  # events started on misses after the traffic ends
SETTLE = MISS_EVENTS * st.PERIOD + UPDATE_LAST + 8  # from the last planned phase 0 until every update is done

# Largest value of each histogram with the exchange on both sides, each side open for 48 cycles
MAXIMA = (128, 120, 112, 100, 72, 72, 72, 32)
SIDE_OPEN = 48
EXCHANGE_MAX = 2 * SIDE_OPEN

PILEUP_Z0 = VERTEX_Z0 + 400
HIGH_PT = 50  # output pt, kept by every threshold below
LOW_PT = 5  # output pt, under the main hadron threshold and the PUPPI neutral and photon thresholds

# Charged tracks off the PV are suppressed by CHS on the main lane and never enter the PUPPI stream. A PV track at
# LOW_PT is suppressed on the main lane only and a cluster at LOW_PT on the PUPPI lane only, so the two survivor
# counts move apart. Every neutral weighs 256 while a PV track is stored, and 0 without one.
VALUE_SETTINGS = {**PLAIN_STREAM, "THR_HADRON": 10, "THR_NEUTRAL": 1, "THR_PHOTON": 1, "SUPPRESS": 1,
                  "PUP_SUPPRESS": 0, "PUP_THR_NEUTRAL": 10, "PUP_THR_PHOTON": 10}
EXCHANGE_ON = {"HALO_CTRL": halo_ctrl(minus=True, plus=True)}


# PLACES AND ACCESSES

def grid_phase0s(phase0, count):
    """Phase 0 of every started event of a run planned from phase0, the lock candidate not started."""
    return [phase0 + index * st.PERIOD for index in range(1, count + MISS_EVENTS)]


def update_of(cycle, phase0s):
    """Phase 0 of the event whose update is in flight in cycle, by the specification, or None."""
    return next((phase0 for phase0 in phase0s if phase0 + UPDATE_FIRST <= cycle <= phase0 + UPDATE_LAST), None)


def swap_cycle(request, phase0s):
    """The cycle S of a request that waits for nothing but updates."""
    flying = update_of(request + 1, phase0s)
    return request + 1 if flying is None else flying + UPDATE_LAST + 1


async def access(env, cycle, write, name_or_address, data=0):
    address = REG[name_or_address] if isinstance(name_or_address, str) else name_or_address
    await env.access_at(cycle, write, address, data)
    return cycle


def reads_at(env, address):
    """Observed reads of one address by the first cycle of their access phase."""
    return {item[0]: item[5] for item in env.segment.apb if not item[1] and item[2] & 0xFFC == address}


def writes_of(env, address):
    return [item for item in env.segment.apb if item[1] and item[2] & 0xFFC == address & 0xFFC]


def physics(count, first_bx=FIRST_BX, full=False):
    return generator.Generator("physics").physics_run(first_bx, count, full)


async def conclude(env, problems_of=None, min_frames=1):
    """finish, then problems_of(env, result) on the final segment. Every problem is logged before a failure."""
    failure = None
    try:
        await env.finish(min_frames=min_frames)
    except AssertionError as error:
        failure = error
    assert env.results, f"no model result: {failure}"
    problems = readout_problems(env)
    problems += problems_of(env, env.results[-1]) if problems_of else []
    for problem in problems:
        env.log.error("histograms: %s", problem)
    if failure is not None:
        raise failure
    assert not problems, f"{len(problems)} histogram check(s) failed, first: {problems[0]}"


def readout_problems(env):
    """Every case swaps in its final segment, so finish reads the frozen bank whole, and no swap may split it."""
    readouts = checks.find_readouts(env.segment)
    if not readouts:
        return ["no full readout of the frozen bank in the final segment"]
    histograms = env.results[-1].histograms
    last = readouts[-1]
    if histograms.bank_at(last.cycles[0]) is not histograms.bank_at(last.cycles[-1]):
        return [f"the readout from cycle {last.cycles[0]} spans a swap"]
    return []


def final_readout(env):
    readouts = checks.find_readouts(env.segment)
    assert readouts, "no full readout of the frozen bank in the final segment"
    return readouts[-1]


# VALUE PLANS
# A plan is one tuple of the eight histogram values per event. needed() lists the values on both sides of every bin
# edge that the histogram can reach at a width, its largest value included, and plan_values() covers them for every
# histogram at once. The derived counts (h = 4 to 7) fix the core objects, and the exchange adds to the class
# counts (h = 0 to 3) on top of them.

def needed(histogram, width):
    values = {MAXIMA[histogram]}
    for step in range(1, HIST_BINS):
        edge = step << width
        if edge <= MAXIMA[histogram]:
            values |= {edge - 1, edge}
    return values


def core_split(built, main_kept, pup_kept, pv_charged):
    """(PV tracks at HIGH_PT, PV tracks at LOW_PT, tracks off the PV, clusters, clusters at LOW_PT) or None."""
    if pv_charged > min(32, built) or main_kept > built or pup_kept > built or pup_kept < pv_charged:
        return None
    if pv_charged == 0:
        # Without a PV track no neutral has weight, so neither stream keeps anything
        tracks = min(32, built)
        if main_kept or pup_kept or built - tracks > 40:
            return None
        return 0, 0, tracks, built - tracks, 0
    tracks = max(pv_charged, built - main_kept, built - 40)
    off = tracks - pv_charged
    if tracks > 32 or off > built - max(main_kept, pup_kept):
        return None
    pv_low = built - main_kept - off
    clusters = built - tracks
    cluster_low = built - pup_kept - off
    if not (0 <= pv_low <= pv_charged and 0 <= cluster_low <= clusters):
        return None
    return pv_charged - pv_low, pv_low, off, clusters, cluster_low


def plan_values(widths):
    """Event values that put every needed value of each histogram at its width into one bank."""
    remaining = [needed(histogram, width) for histogram, width in enumerate(widths)]
    plan = []
    while any(remaining):
        targets = [min(values) if values else None for values in remaining]
        links = [max(0, (targets[link] or 0) - EXCHANGE_MAX) for link in range(3)]
        if not any(remaining[4:]):
            tracks = max(links[0], 1 if links[1] or links[2] else 0)
            built = tracks + links[1] + links[2]
            targets[4:] = [built, built, built, tracks]

        # The derived counts, giving up the targets that do not fit together
        best = None
        for dropped in range(16):
            chosen = [None if dropped >> index & 1 else targets[4 + index] for index in range(4)]
            floor = max([value for value in chosen if value is not None] or [0])
            built = chosen[0]
            if built is None or built < floor:
                larger = sorted(value for value in remaining[4] if value >= floor)
                built = larger[0] if larger else floor
            main_kept = built if chosen[1] is None else chosen[1]
            pv_charged = min(min(built, 32) if chosen[3] is None else chosen[3], built)
            pup_kept = max(built if chosen[2] is None else chosen[2], pv_charged)
            split = core_split(built, main_kept, pup_kept, pv_charged)
            if split is None:
                continue
            derived = (built, main_kept, pup_kept, pv_charged)
            gain = sum(value in remaining[4 + index] for index, value in enumerate(derived))
            if best is None or gain > best[0]:
                best = (gain, derived, split)
        assert best is not None, f"no event fits the targets {targets}"
        _, derived, (pv_high, pv_low, off, clusters, cluster_low) = best

        # Clusters between the two classes, then the class counts with the exchange on top
        em = min(16, clusters, max(links[2], clusters - min(24, max(links[1], clusters - 16))))
        core = (pv_high + pv_low + off, clusters - em, em)
        classes = []
        for link, count in enumerate(core):
            fitting = sorted(value for value in remaining[link] if count <= value <= min(count + EXCHANGE_MAX,
                                                                                         MAXIMA[link]))
            classes.append(fitting[0] if fitting else count)
        classes.append(targets[3] if targets[3] is not None else 0)
        values = tuple(classes) + derived
        for histogram, value in enumerate(values):
            remaining[histogram].discard(value)
        plan.append((values, (pv_high, pv_low, off, clusters - em, em, cluster_low)))

    return arranged(plan)


def side_counts(values, split):
    """Exchange objects of each class per side, the odd one on the minus side."""
    core = (sum(split[:3]), split[3], split[4], min(4, values[3]))
    extra = [values[link] - core[link] for link in range(4)]
    return {"minus": [(count + 1) // 2 for count in extra], "plus": [count // 2 for count in extra]}


def open_length(counts):
    return max(ht.ACTIVE_CYCLES, max(counts))


def arranged(plan):
    """Events in an order in which every side fits its event, with a plain event put in where none fits.

    A side that stayed active up to phase 47 of one event must rise one cycle late in the next, so that next
    event has only 47 open cycles on it. After such an event the lightest event that fits is taken, otherwise
    the heaviest."""
    left, order = list(plan), []
    late = {side: False for side in ht.SIDES}
    while left:
        def fits(entry):
            counts = side_counts(*entry)
            return all(late[side] + open_length(counts[side]) <= SIDE_OPEN for side in ht.SIDES)

        search = left if any(late.values()) else left[::-1]
        entry = next((candidate for candidate in search if fits(candidate)), None)
        if entry is None:
            values, split = left[0]
            entry = ((sum(split[:3]), split[3], split[4], min(4, values[3])) + values[4:], split)
        else:
            left.remove(entry)
        counts = side_counts(*entry)
        late = {side: late[side] + open_length(counts[side]) == SIDE_OPEN for side in ht.SIDES}
        order.append(entry)
    return order


# EVENTS OF A PLAN

PLACES = [(eta, phi) for eta in range(-96, 97, 12) for phi in range(-66, 67, 12)]


def core_objects(split, muons):
    """Link objects of one event in the core, each at a place of its own."""
    pv_high, pv_low, off, hadronic, em, cluster_low = split
    places = iter(PLACES)
    tracks = [Track(pt=link_pt(HIGH_PT), eta=eta, phi=phi, z0=VERTEX_Z0, quality=5, charge=index % 2)
              for index, (eta, phi) in zip(range(pv_high), places)]
    tracks += [Track(pt=link_pt(LOW_PT), eta=eta, phi=phi, z0=VERTEX_Z0, quality=5, charge=index % 2)
               for index, (eta, phi) in zip(range(pv_low), places)]
    tracks += [Track(pt=link_pt(HIGH_PT), eta=eta, phi=phi, z0=PILEUP_Z0, quality=5)
               for _, (eta, phi) in zip(range(off), places)]
    clusters = [Cluster(pt=link_pt(LOW_PT if index < cluster_low else HIGH_PT), eta=eta, phi=phi, quality=3)
                for index, (eta, phi) in zip(range(hadronic + em), places)]
    muon_list = [Muon(pt=link_pt(HIGH_PT), eta=eta, phi=phi, charge=1, quality=12)
                 for _, (eta, phi) in zip(range(muons), places)]
    return {"tracks": tracks, "hadronic": clusters[:hadronic], "em": clusters[hadronic:], "muons": muon_list}


def exchange_word(link, side, index):
    """An object of the neighbour in our phi halo on that side, a track off the PV."""
    eta = -200 + (index * 37) % 400
    phi = -82 - index % 60 if side == "minus" else 81 + index % 60
    if link == st.TRK:
        return st.track_word(link_pt(HIGH_PT), eta, phi, PILEUP_Z0, quality=3)
    if link == st.MU:
        return st.muon_word(link_pt(HIGH_PT), eta, phi, quality=12)
    return st.cluster_word(link_pt(HIGH_PT), eta, phi, quality=3)


def plan_events(plan):
    """Link events after a lock event, and per started event the exchange objects of each side and class."""
    contents, sides = [], []
    for values, split in plan:
        contents.append(core_objects(split, min(4, values[3])))
        sides.append(side_counts(values, split))
    return event_list(contents, VERTEX_Z0), sides


def exchange_beats(phase0, events, sides):
    """HaloBeat lists of both input groups: a rise at phase 0, or one cycle later where the last side ran to
    phase 47, and one object per class in every cycle from the rise."""
    groups = {}
    for side in ht.SIDES:
        sends, last_active = [], None
        for index, counts in enumerate(sides, start=1):
            event_phase0 = phase0 + index * st.PERIOD
            rise = event_phase0 if last_active is None or last_active < event_phase0 - 1 else event_phase0 + 1
            length = open_length(counts[side])
            assert rise + length <= event_phase0 + SIDE_OPEN, f"event {index}: {counts[side]} objects on {side}"
            lanes = [[exchange_word(link, side, number) for number in range(count)]
                     for link, count in enumerate(counts[side])]
            offsets = [[ht.ACTIVE_FIRST + number for number in range(count)] for count in counts[side]]
            sends.append(ht.Send(rise - ht.ACTIVE_FIRST, events[index].bx, lanes, offsets, length))
            last_active = rise + length - 1
        groups[side] = ht.group_beats(sends)
    return groups


def uncovered(widths, values):
    """Needed values of each histogram at its width that no event of values gives."""
    missing = {}
    for histogram, width in enumerate(widths):
        seen = {event[histogram] for event in values}
        left = needed(histogram, width) - seen
        if left:
            missing[histogram] = sorted(left)
    return missing


def rotated_widths(turn):
    return tuple((histogram + turn) % 4 for histogram in range(HISTOGRAMS))


def edge_model_run(turn):
    """The plan of one width set on the model alone, and the values the model gives its events."""
    widths = rotated_widths(turn)
    events, sides = plan_events(plan_values(widths))
    apb, cycle = [], 10
    for register, value in list({**VALUE_SETTINGS, **EXCHANGE_ON}.items()) + [("COMMIT", 1)]:
        apb.append((cycle, True, REG[register], value, 0xF))
        cycle += 3
    phase0 = cycle + 40
    halo = exchange_beats(phase0, events, sides)
    result = Model().run(Trace(ready_cycle=0, beats=generator.stream(events, phase0), apb=apb, halo_in=halo,
                               end_cycle=phase0 + st.PERIOD * (len(events) + 8) + 300))
    return widths, [values for _, values in result.records]


# BIN EDGES AND WIDTHS

async def run_bin_edges(dut, name):
    turn = int(name[-1])
    widths = rotated_widths(turn)
    plan = plan_values(widths)
    events, sides = plan_events(plan)
    env = await start(dut, name, len(events) + 30)
    await commit_settings(env, {**VALUE_SETTINGS, **EXCHANGE_ON})

    # The bank made live here takes the width set and holds every event of the run
    await env.write(REG["HIST_WIDTHS"], hist_widths(widths))
    await env.swap()
    phase0 = max(first_phase0(env), env.cycle + LEAD_IN)
    env.plan(generator.stream(events, phase0), exact=True)
    for side, beats in exchange_beats(phase0, events, sides).items():
        env.plan_halo(side, beats)
    await env.wait_cycle(env.last_planned() + SETTLE)
    await env.swap()

    def problems_of(env, result):
        problems = []
        readout = final_readout(env)
        if readout.widths != widths:
            problems.append(f"frozen widths {readout.widths}, written {widths}")
        missing = uncovered(widths, [values for _, values in result.records])
        if missing:
            problems.append(f"values never given by the events: {missing}")
        planned = [values for values, _ in plan]
        given = [values for _, values in result.records][:len(planned)]
        if given != planned:
            problems.append("the model gives other values than planned, first at event "
                            f"{next(i for i, (a, b) in enumerate(zip(given, planned)) if a != b)}")
        top = [histogram for histogram in range(HISTOGRAMS) if MAXIMA[histogram] >= TOP_BIN << widths[histogram]
               and not readout.bins[histogram][TOP_BIN]]
        if top:
            problems.append(f"histograms {top} have no count in the top bin")
        return problems

    await conclude(env, problems_of, min_frames=len(events) - 1)


EDGE_DOC = ("Values on both sides of every reachable bin edge and the largest value of every histogram, with the "
            "exchange on both sides open for up to 48 cycles, in one bank whose widths are {}. Class counts past "
            "capacity reach the top bin where the width allows it, tracks over 62 at width 1. A class count of 255 "
            "cannot be reached at the ports, because the largest value of any histogram is 128, so bin saturation "
            "is left to the unit test of gpf_hist.")
EDGE_CASES = [f"hist_bin_edges_widths_{turn}" for turn in range(4)]
for _turn, _name in enumerate(EDGE_CASES):
    globals()[_name] = table_test(__name__, _name, run_bin_edges, EDGE_DOC.format(rotated_widths(_turn)))


@cocotb.test()
async def hist_widths_with_swap(dut):
    """HIST_WIDTHS written alone and read back, written together with a swap, written one cycle before a swap cycle
    (taken) and in the swap cycle (left for the next swap), with the frozen widths read from HIST_STATUS after each
    swap. Every histogram takes each width 0 to 3 at some swap."""
    name = "hist_widths_with_swap"
    count = 24
    env = await start(dut, name, count)
    phase0 = max(first_phase0(env), env.cycle + 3 * st.PERIOD)
    starts = grid_phase0s(phase0, count)
    env.plan(generator.stream(physics(count), phase0), exact=True)
    patterns = [hist_widths(rotated_widths(turn)) for turn in range(4)]

    # Alone, then with a swap before any event
    await env.write(REG["HIST_WIDTHS"], patterns[0])
    await env.read(REG["HIST_WIDTHS"])
    await env.read(REG["HIST_STATUS"])
    await env.swap()

    # With a swap inside an event
    cycle = starts[4] + 10
    await access(env, cycle, True, "HIST_WIDTHS", patterns[1])
    await access(env, cycle + 2, True, "HIST_CTRL", HIST_SWAP)
    await access(env, cycle + 4, False, "HIST_STATUS")

    # One cycle before the swap cycle
    update = starts[6]
    await access(env, update + UPDATE_FIRST, True, "HIST_CTRL", HIST_SWAP)
    await access(env, update + UPDATE_LAST, True, "HIST_WIDTHS", patterns[2])
    await access(env, update + UPDATE_LAST + 3, False, "HIST_STATUS")

    # In the swap cycle
    update = starts[10]
    await access(env, update + UPDATE_FIRST + 1, True, "HIST_CTRL", HIST_SWAP)
    in_swap = await access(env, update + UPDATE_LAST + 1, True, "HIST_WIDTHS", patterns[3])
    await access(env, update + UPDATE_LAST + 3, False, "HIST_STATUS")
    await access(env, update + UPDATE_LAST + 5, False, "HIST_WIDTHS")

    # The written widths wait for the next swap
    await access(env, starts[15] + 5, True, "HIST_CTRL", HIST_SWAP)
    await access(env, starts[15] + 7, False, "HIST_STATUS")
    await env.wait_cycle(env.last_planned() + SETTLE)
    await env.swap()

    def problems_of(env, result):
        swaps = result.histograms.swaps
        taken = [swap.widths for swap in swaps]
        problems = []
        if len(swaps) != 6 or any(swap.absorbed for swap in swaps):
            problems.append(f"the model makes {len(swaps)} swaps, absorbing {[swap.absorbed for swap in swaps]}")
        want = [rotated_widths(turn) for turn in (0, 1, 2, 2, 3, 3)]
        if taken != want:
            problems.append(f"the model's swaps take the widths {taken}, the stimulus is written for {want}")
        by_request = {swap.request: swap for swap in swaps}
        delayed = [swap for swap in swaps if swap.cycle != swap.request + 1]
        if len(delayed) != 2 or delayed[1].cycle != in_swap:
            problems.append(f"the HIST_WIDTHS write at {in_swap} is not in a swap cycle: "
                            f"{[(swap.request, swap.cycle) for swap in swaps]}")
        if not by_request:
            problems.append("no swap")
        return problems

    await conclude(env, problems_of, min_frames=count - 2)


# SWAP TIMING

@cocotb.test()
async def hist_swap_in_every_cycle_of_cadence(dut):
    """One SWAP in each of the 48 cycles of the cadence, one per event, so that nine fall in the cycle before or in
    an update (phase 0 plus 221 to 229) and wait for its end. HIST_STATUS is read every other cycle after each
    request, across the swap cycle, and HIST_EVENTS after it, then the last frozen bank is read out whole."""
    name = "hist_swap_in_every_cycle_of_cadence"
    first, count = 5, 56
    env = await start(dut, name, count)
    phase0 = first_phase0(env)
    starts = grid_phase0s(phase0, count)
    env.plan(generator.stream(physics(count), phase0), exact=True)

    requests = []
    for step in range(st.PERIOD):
        request = phase0 + (first + step) * st.PERIOD + step
        requests.append(await access(env, request, True, "HIST_CTRL", HIST_SWAP))
        for offset in range(2, 14, 2):
            await access(env, request + offset, False, "HIST_STATUS")
        await access(env, request + 14, False, "HIST_EVENTS")
    await env.wait_cycle(env.last_planned() + SETTLE)

    def problems_of(env, result):
        problems = []
        phase0s = [phase0 for phase0, _ in result.records]
        if phase0s[:len(starts)] != starts[:len(phase0s)]:
            problems.append(f"the model starts events at {phase0s[:4]}, planned {starts[:4]}")
        swaps = result.histograms.swaps
        want = [swap_cycle(request, phase0s) for request in requests]
        if [swap.cycle for swap in swaps] != want:
            problems.append(f"model swap cycles {[swap.cycle for swap in swaps]}, the update rule gives {want}")
        waiting = [request for request, cycle in zip(requests, want) if cycle != request + 1]
        phases = sorted((request - phase0) % st.PERIOD for request in waiting)
        if phases != list(range(29, 38)):
            problems.append(f"requests that wait sit at phases {phases}")

        # Each waiting request reads PENDING 1 up to its swap cycle and 0 after it
        status = reads_at(env, REG["HIST_STATUS"])
        for request, cycle in zip(requests, want):
            seen = [(read, status[read] & HIST_PENDING) for read in range(request + 2, request + 14, 2)]
            wrong = [read for read, pending in seen if pending != int(read <= cycle)]
            if wrong:
                problems.append(f"request at {request} (swap at {cycle}) reads PENDING {seen}")
        return problems

    await conclude(env, problems_of, min_frames=count - 2)


@cocotb.test()
async def hist_absorbed_requests_and_clean_start(dut):
    """Four requests while one waits for an update, absorbed into one swap, and a fifth in the swap cycle that
    makes a second swap. Two requests two cycles apart with no update make two swaps. Then the clean start of
    software (SWAP, HIST_STATUS until PENDING is 0, SWAP) begun inside an update, after which the frozen bank holds
    the events between the two swaps and the live bank starts empty."""
    name = "hist_absorbed_requests_and_clean_start"
    count = 26
    env = await start(dut, name, count)
    phase0 = first_phase0(env)
    starts = grid_phase0s(phase0, count)
    env.plan(generator.stream(physics(count), phase0), exact=True)

    # Requests in the update, the first one waiting
    update = starts[5]
    absorbed = [update + UPDATE_FIRST + 2 * step for step in range(5)]
    for cycle in absorbed:
        await access(env, cycle, True, "HIST_CTRL", HIST_SWAP)
    await access(env, update + UPDATE_LAST + 2, False, "HIST_STATUS")
    await access(env, update + UPDATE_LAST + 4, False, "HIST_EVENTS")

    # The last request in the swap cycle itself
    update = starts[8]
    in_swap = [update + UPDATE_FIRST + 1 + 2 * step for step in range(5)]
    for cycle in in_swap:
        await access(env, cycle, True, "HIST_CTRL", HIST_SWAP)
    await access(env, update + UPDATE_LAST + 3, False, "HIST_STATUS")
    await access(env, update + UPDATE_LAST + 5, False, "HIST_EVENTS")

    # Two requests without an update
    quiet = starts[11] + 100
    await access(env, quiet, True, "HIST_CTRL", HIST_SWAP)
    await access(env, quiet + 2, True, "HIST_CTRL", HIST_SWAP)
    await access(env, quiet + 4, False, "HIST_EVENTS")

    # Clean start from inside an update
    await env.wait_cycle(starts[14] + UPDATE_FIRST - 2)
    clean = await env.clean_start()
    clean_events = await env.read(REG["HIST_EVENTS"])
    await env.wait_cycle(env.last_planned() + SETTLE)
    await env.swap()

    def problems_of(env, result):
        problems = []
        swaps = result.histograms.swaps
        by_request = {swap.request: swap for swap in swaps}
        first = by_request.get(absorbed[0])
        if first is None or list(first.absorbed) != absorbed[1:] or first.cycle != starts[5] + UPDATE_LAST + 1:
            problems.append(f"the model does not absorb {absorbed[1:]} into the swap at "
                            f"{starts[5] + UPDATE_LAST + 1}: {first}")
        first = by_request.get(in_swap[0])
        second = by_request.get(in_swap[-1])
        if first is None or list(first.absorbed) != in_swap[1:-1] or second is None or \
                second.cycle != in_swap[-1] + 1 or first.cycle != in_swap[-1]:
            problems.append(f"the request in the swap cycle {in_swap[-1]} is not a new swap: {first}, {second}")
        if quiet not in by_request or quiet + 2 not in by_request:
            problems.append("two requests without an update do not make two swaps in the model")

        # Clean start: PENDING was seen at 1, and the frozen bank holds only the events between the two swaps
        polls = [value for cycle, value in reads_at(env, REG["HIST_STATUS"]).items() if clean[0] < cycle < clean[1]]
        if not any(value & HIST_PENDING for value in polls):
            problems.append(f"the clean start polled HIST_STATUS {len(polls)} times without PENDING at 1")
        made = [by_request.get(cycle) for cycle in clean]
        if None in made:
            problems.append(f"the clean start's writes at {clean} are not two swaps in the model")
        else:
            between = [phase0 for phase0, _ in result.records
                       if made[0].cycle <= phase0 + UPDATE_FIRST < made[1].cycle]
            if clean_events != len(between):
                problems.append(f"HIST_EVENTS reads {clean_events} after the clean start, {len(between)} events "
                                "updated between its swaps")
        return problems

    await conclude(env, problems_of, min_frames=count - 2)


RELOCK_GAP = 8  # event slots without headers, so the lock drops and the last events leave before the relock


@cocotb.test()
async def hist_swap_after_reset_and_relock(dut):
    """A swap before the first lock, a request one cycle before the first update after reset (the first event lands
    in the frozen bank), one while the timer hunts and the last events in flight still update, one while it hunts
    with nothing in flight, and one inside the first update after the relock."""
    name = "hist_swap_after_reset_and_relock"
    before, after = 8, 10
    env = await start(dut, name, before + after + RELOCK_GAP + 6)

    # Before the first lock
    unlocked = await access(env, env.ready_cycle + 4, True, "HIST_CTRL", HIST_SWAP)
    await access(env, unlocked + 2, False, "HIST_STATUS")
    await access(env, unlocked + 4, False, "HIST_EVENTS")

    phase0 = first_phase0(env) + 8
    first = physics(before)
    env.plan(generator.stream(first, phase0), exact=True)
    again = phase0 + (before + RELOCK_GAP) * st.PERIOD
    second = physics(after, st.bx_advance(first[-1].bx, RELOCK_GAP))
    env.plan(generator.stream(second, again), exact=True)

    # First update after reset, one cycle ahead of it
    first_event = phase0 + st.PERIOD
    requests = {"first event": first_event + UPDATE_FIRST - 1}

    # The last event started on a miss updates while the timer hunts
    last = phase0 + (before + MISS_EVENTS - 1) * st.PERIOD
    requests["hunting in an update"] = last + UPDATE_FIRST + 2
    requests["hunting"] = last + UPDATE_LAST + 40
    requests["first event after the relock"] = again + st.PERIOD + UPDATE_FIRST + 4
    for request in requests.values():
        await access(env, request, True, "HIST_CTRL", HIST_SWAP)
        for offset in range(2, 12, 2):
            await access(env, request + offset, False, "HIST_STATUS")
        await access(env, request + 12, False, "HIST_EVENTS")
    await env.wait_cycle(env.last_planned() + SETTLE)
    await env.swap()

    def problems_of(env, result):
        problems = []
        losses = [cycle for cycle, kind in result.lock_log if kind == "loss"]
        locks = [cycle for cycle, kind in result.lock_log if kind == "lock"]
        if len(locks) != 2 or not losses or not locks[0] < losses[0] < requests["hunting in an update"] < locks[1]:
            problems.append(f"lock log {result.lock_log} does not frame the requests {requests}")
        phase0s = [phase0 for phase0, _ in result.records]
        if not phase0s or phase0s[0] != first_event or last not in phase0s:
            problems.append(f"the model starts the first event at {phase0s[:1]} and the last before the loss at "
                            f"{[p for p in phase0s if p <= last][-1:]}, planned {first_event} and {last}")
        by_request = {swap.request: swap for swap in result.histograms.swaps}
        waits = {"first event": True, "hunting in an update": True, "hunting": False,
                 "first event after the relock": True}
        for label, request in [("before the lock", unlocked)] + list(requests.items()):
            swap = by_request.get(request)
            wait = waits.get(label, False)
            if swap is None or (swap.cycle != request + 1) != wait:
                problems.append(f"request {label} at {request}: model swap {swap}, expected to wait {wait}")
        frozen = result.histograms.bank_at(by_request[requests["first event"]].cycle + 1) \
            if requests["first event"] in by_request else None
        if frozen is None or frozen.phase0s != [first_event]:
            problems.append(f"the first swap after reset freezes {frozen and frozen.phase0s}")
        return problems

    await conclude(env, problems_of, min_frames=before + after - 4)


# FULL OCCUPANCY AT THE RESET WIDTHS

LINK_MAXIMA = (32, 24, 16, 4, 72, 72, 72, 32)  # largest value of each histogram with the exchange off


def full_kinds():
    """Every class store at capacity and 72 built, once with 6 suppressed on the main lane and once with none."""
    kinds = []
    for main_kept in (66, 72):
        split = core_split(72, main_kept, 72, 32)
        kinds.append(((32, 24, 16, 4, 72, main_kept, 72, 32), (*split[:3], 24, 16, split[4])))
    return kinds


@cocotb.test()
async def hist_full_occupancy_reset_widths(dut):
    """Full events with the exchange off at the reset widths, among them events of 72 built candidates with 6
    suppressed and with none, read back after a swap. No event of any histogram lands in its top bin."""
    name = "hist_full_occupancy_reset_widths"
    kinds = full_kinds()
    directed = event_list([core_objects(split, 4) for _, split in kinds for _ in range(4)], VERTEX_Z0)
    full = physics(16, st.bx_advance(directed[-1].bx), full=True)
    env = await start(dut, name, len(directed) + len(full))
    await commit_settings(env, VALUE_SETTINGS)
    phase0 = max(first_phase0(env), env.cycle + LEAD_IN)
    env.plan(generator.stream(directed + full, phase0), exact=True)
    await env.wait_cycle(env.last_planned() + SETTLE)
    await env.swap()

    def problems_of(env, result):
        problems = []
        readout = final_readout(env)
        if readout.status >> 16 != HIST_RESET_WIDTHS:
            problems.append(f"HIST_STATUS 0x{readout.status:08x} does not hold the reset widths")
        top = {histogram: readout.bins[histogram][TOP_BIN] for histogram in range(HISTOGRAMS)
               if readout.bins[histogram][TOP_BIN]}
        if top:
            problems.append(f"top bins counted at the reset widths: {top}")
        given = [event_values for _, event_values in result.records]
        for values, _ in kinds:
            if values not in given:
                problems.append(f"no event gives {values}")
        largest = tuple(max(event[histogram] for event in given) for histogram in range(HISTOGRAMS))
        if largest != LINK_MAXIMA:
            problems.append(f"largest values {largest}, not the largest the links can give")
        if readout.events != len(given):
            problems.append(f"HIST_EVENTS reads {readout.events} for {len(given)} started events")
        return problems

    await conclude(env, problems_of, min_frames=len(directed) + len(full) - 2)


# WINDOW AND REGISTER ACCESS

WINDOW_WRITES = (hist_window(0, 0), hist_window(3, 17), hist_window(HISTOGRAMS - 1, HIST_BINS - 1),
                 hist_window(5, 8) | 0x2)


@cocotb.test()
async def hist_window_access(dut):
    """Window reads whose access phase starts in a swap cycle (the bank frozen before it) and one cycle later (the
    new bank), HIST_STATUS and HIST_EVENTS read in a swap cycle, window writes refused with pslverr and counted
    without wait states, writes of HIST_STATUS and HIST_EVENTS refused, SWAP and HIST_WIDTHS accepted while
    COMMIT_BUSY is 1, and CNT_CLEAR in a swap cycle."""
    name = "hist_window_access"
    count = 30
    env = await start(dut, name, count)
    phase0 = max(first_phase0(env), env.cycle + 4 * st.PERIOD)
    starts = grid_phase0s(phase0, count)
    events = physics(count, full=True)

    # The clear below falls in phase 39 of the last event. That event is kept short, so every ACCEPTED increment
    # of it is made by then and the counters stay exact for the model.
    last = events[-1]
    events[-1] = generator.EventObjects(bx=last.bx, tracks=last.tracks[:4], hadronic=last.hadronic[:4],
                                        em=last.em[:4], muons=last.muons[:2], vertex=last.vertex)
    env.plan(generator.stream(events, phase0), exact=True)

    # Refused and read-only before the traffic
    for address in WINDOW_WRITES:
        await env.write(address, 0xFFFF_FFFF)
    await env.write(REG["HIST_STATUS"], 0xFFFF_FFFF)
    await env.write(REG["HIST_EVENTS"], 0xFFFF_FFFF)
    await env.read(COUNTERS["APB_ERRORS"])
    await env.read(REG["HIST_CTRL"])
    await env.read(hist_window(4, 3) | 0x1)

    # At width 0 the built count of a full event falls in bin 31, at the reset width 2 never
    probe = hist_window(4, TOP_BIN)
    await access(env, starts[2] + 10, True, "HIST_WIDTHS", 0)
    await access(env, starts[2] + 12, True, "HIST_CTRL", HIST_SWAP)
    boundary = {}
    update = starts[9]
    await access(env, update + UPDATE_FIRST + 2, True, "HIST_CTRL", HIST_SWAP)
    boundary["window in S"] = await access(env, update + UPDATE_LAST + 1, False, probe)
    await access(env, update + UPDATE_LAST + 5, True, "HIST_WIDTHS", HIST_RESET_WIDTHS)
    update = starts[13]
    await access(env, update + UPDATE_FIRST + 2, True, "HIST_CTRL", HIST_SWAP)
    boundary["window in S + 1"] = await access(env, update + UPDATE_LAST + 2, False, probe)
    update = starts[17]
    await access(env, update + UPDATE_FIRST + 2, True, "HIST_CTRL", HIST_SWAP)
    boundary["HIST_STATUS in S"] = await access(env, update + UPDATE_LAST + 1, False, "HIST_STATUS")
    update = starts[19]
    await access(env, update + UPDATE_FIRST + 2, True, "HIST_CTRL", HIST_SWAP)
    boundary["HIST_EVENTS in S"] = await access(env, update + UPDATE_LAST + 1, False, "HIST_EVENTS")

    # While COMMIT_BUSY is 1
    await env.wait_cycle(starts[21] + 20)
    await env.write(REG["COMMIT"], 1)
    busy = await env.read(REG["STATUS"])
    await env.write(REG["THR_HADRON"], 7)
    await env.write(REG["HIST_WIDTHS"], 0x5555)
    busy_swap = await env.swap()
    await env.read(REG["HIST_WIDTHS"])

    # CNT_CLEAR in a swap cycle, then refused writes counted after the clear
    update = starts[count - 6]
    await access(env, update + UPDATE_FIRST + 2, True, "HIST_CTRL", HIST_SWAP)
    clear = await access(env, update + UPDATE_LAST + 1, True, "CTRL", 1)
    for address in WINDOW_WRITES[:2]:
        await env.write(address, 0x1234)
    await env.read(COUNTERS["APB_ERRORS"])
    await env.wait_cycle(env.last_planned() + SETTLE)
    await env.swap()

    def problems_of(env, result):
        problems = []
        histograms = result.histograms
        for label, cycle in boundary.items():
            address = probe if label.startswith("window") else REG[label.split()[0]]
            seen = reads_at(env, address & 0xFFC).get(cycle)
            old, new = histograms.read(address, cycle - 1), histograms.read(address, cycle + 1)
            want = old if label.endswith("in S") else new
            if histograms.swap_before(cycle + 1) is None or (histograms.swap_before(cycle + 1).cycle !=
                                                              (cycle if label.endswith("in S") else cycle - 1)):
                problems.append(f"{label}: the read at {cycle} is not at the swap the test meant")
            if old == new:
                problems.append(f"{label}: both banks give {old}, so the read cannot tell them apart")
            if seen != want:
                problems.append(f"{label}: read at {cycle} returned {seen}, the bank the specification names "
                                f"gives {want}")
        if not busy & STATUS_COMMIT_BUSY:
            problems.append(f"STATUS reads 0x{busy:x} after COMMIT under traffic, the busy case was not reached")
        for address, refused in ((REG["THR_HADRON"], True), (REG["HIST_WIDTHS"], False),
                                 (REG["HIST_CTRL"], False)):
            answers = [item[6] for item in writes_of(env, address) if item[0] > busy_swap - 10]
            if not answers or answers[0] != refused:
                problems.append(f"write of 0x{address:03x} while busy answered pslverr {answers[:1]}, "
                                f"expected {int(refused)}")
        if busy_swap not in {swap.request for swap in histograms.swaps}:
            problems.append("the SWAP written while busy is no swap in the model")
        if clear not in histograms.swap_cycles:
            problems.append(f"CNT_CLEAR at {clear} is not in a swap cycle of the model")
        for address in WINDOW_WRITES + (REG["HIST_STATUS"], REG["HIST_EVENTS"]):
            for item in writes_of(env, address):
                if not item[6]:
                    problems.append(f"write of 0x{item[2]:03x} at {item[0]} answered without pslverr")
        waits = [wait for item, wait in zip(env.segment.apb, env.segment.apb_waits)
                 if item[1] and item[2] & 0xFFC in {address & 0xFFC for address in WINDOW_WRITES}]
        if any(waits) or len(waits) != len(WINDOW_WRITES) + 2:
            problems.append(f"window writes had wait states {waits}")

        # APB_ERRORS after the refused writes, and again after the clear and two more
        counted = [(item[0], item[5], expected) for item, expected in zip(env.segment.apb, result.apb_responses)
                   if not item[1] and item[2] == COUNTERS["APB_ERRORS"]]
        refused = [len(WINDOW_WRITES) + 2, 2]
        if [expected and expected[0] for _, _, expected in counted[:2]] != refused:
            problems.append(f"the model counts {[expected for _, _, expected in counted[:2]]} in APB_ERRORS, the "
                            f"stimulus refuses {refused} writes before the reads")
        for cycle, value, expected in counted[:2]:
            if expected is None or value != expected[0]:
                problems.append(f"APB_ERRORS read at {cycle} returned {value}, model {expected}")
        return problems

    await conclude(env, problems_of, min_frames=count - 2)


# RESET AND INITIAL STATE

RESET_CYCLES = 9
READOUT_SLOTS = 24  # event slots of watchdog time for a full readout of about 1,100 cycles


@cocotb.test()
async def hist_reset_mid_update(dut):
    """Reset in the middle of an update while a swap waits, then HIST_STATUS, HIST_EVENTS, a window word and
    HIST_WIDTHS read from the first cycle after reset (both banks empty, reset widths, nothing waits), the whole
    frozen bank read while it is still idle (the bank that counted events up to the reset), and traffic with a swap
    and a full readout."""
    name = "hist_reset_mid_update"
    count = 14
    env = await start(dut, name, 2 * count + 8 + READOUT_SLOTS)
    phase0 = first_phase0(env)
    starts = grid_phase0s(phase0, count)
    env.plan(generator.stream(physics(count), phase0), exact=True)
    await env.wait_cycle(starts[2] + 40)
    await env.swap()

    update = starts[8]
    request = await access(env, update + UPDATE_FIRST + 1, True, "HIST_CTRL", HIST_SWAP)
    await env.wait_cycle(update + UPDATE_FIRST + 3)
    reset = cocotb.start_soon(env.reset(cycles=RESET_CYCLES))
    await env.wait_cycle(env.cycle + 3)
    assert env.in_reset
    ready = env.next_ready_cycle
    reset_cycle = env.segments[0].end_cycle
    first_reads = [(ready, "HIST_STATUS"), (ready + 2, "HIST_EVENTS"), (ready + 4, hist_window(2, 0)),
                   (ready + 8, "HIST_WIDTHS"), (ready + 10, hist_window(7, 31))]
    for cycle, target in first_reads:
        cocotb.start_soon(access(env, cycle, False, target))
    await reset

    # Whole frozen bank before any traffic, which is the bank that was live at the reset
    await env.wait_cycle(first_reads[-1][0] + 4)
    cleared = await env.read_histograms()

    env.plan(generator.stream(physics(count), max(first_phase0(env), env.cycle + LEAD_IN) + 16), exact=True)
    await env.wait_cycle(env.last_planned() + SETTLE)
    await env.swap()

    def problems_of(env, result):
        problems = []
        before = env.results[0]
        in_update = update_of(reset_cycle, [phase0 for phase0, _ in before.records])
        waiting = [swap for swap in before.histograms.swaps if swap.request == request]
        if in_update is None or not waiting or waiting[0].cycle <= reset_cycle:
            problems.append(f"the reset at {reset_cycle} does not meet an update ({in_update}) and a waiting swap "
                            f"({waiting})")
        reads = {item[0]: item[5] for item in env.segment.apb if not item[1]}
        want = [HIST_RESET_WIDTHS << 16, 0, 0, HIST_RESET_WIDTHS, 0]
        seen = [reads.get(cycle) for cycle, _ in first_reads]
        if seen != want:
            problems.append(f"first reads after reset {seen}, the reset state gives {want}")

        # The readout after reset must be able to show a bank that was not emptied
        if waiting:
            live = before.histograms.bank_at(waiting[0].cycle + 1)
            counted = [start for start in live.phase0s if start + UPDATE_LAST < reset_cycle]
            if live.number != 1 or not counted:
                problems.append(f"bank {live.number} was live at the reset with {len(counted)} events updated, "
                                "so the readout after reset cannot tell a cleared bank")
        if cleared.events or any(any(row) for row in cleared.bins) or cleared.status != HIST_RESET_WIDTHS << 16:
            problems.append(f"the frozen bank after reset reads HIST_STATUS 0x{cleared.status:08x}, "
                            f"{cleared.events} events and {sum(map(sum, cleared.bins))} counts")
        if len(checks.find_readouts(env.segment)) != 2:
            problems.append("the readout after reset and the closing readout are not both in the APB log")
        return problems

    await conclude(env, problems_of, min_frames=count - 4)


@cocotb.test()
async def hist_random_initial_state(dut):
    """Every flop and memory starts from a random value. The histogram registers and window words are read from the
    first cycles after reset, then the whole frozen bank (empty) while physics traffic runs, a swap and a full
    readout of the bank that counted the traffic."""
    name = "hist_random_initial_state"
    count = 20
    env = await start(dut, name, count + 24)
    targets = ["HIST_STATUS", "HIST_EVENTS", "HIST_WIDTHS", hist_window(0, 0), hist_window(7, 31)]
    cycle = env.ready_cycle + 4
    for target in targets:
        await access(env, cycle, False, target)
        cycle += 4
    phase0 = first_phase0(env) + 32
    env.plan(generator.stream(physics(count), phase0), exact=True)
    empty = await env.read_histograms()
    await env.wait_cycle(env.last_planned() + SETTLE)
    await env.swap()

    def problems_of(env, result):
        problems = []
        if empty.events or any(any(row) for row in empty.bins) or empty.status != HIST_RESET_WIDTHS << 16:
            problems.append(f"the frozen bank after reset reads HIST_STATUS 0x{empty.status:08x}, "
                            f"{empty.events} events and {sum(map(sum, empty.bins))} counts")
        if len(checks.find_readouts(env.segment)) != 2:
            problems.append("the two full readouts are not both in the APB log")
        return problems

    await conclude(env, problems_of, min_frames=count - 4)


CASES = [*EDGE_CASES, "hist_widths_with_swap", "hist_swap_in_every_cycle_of_cadence",
         "hist_absorbed_requests_and_clean_start", "hist_swap_after_reset_and_relock",
         "hist_full_occupancy_reset_widths", "hist_window_access", "hist_reset_mid_update"]


@pytest.mark.parametrize("turn", range(4))
def test_hist_edges_on_model(turn):
    """Each width set's plan on the model alone gives every needed value of every histogram."""
    widths, values = edge_model_run(turn)
    missing = uncovered(widths, values)
    assert not missing, f"widths {widths}: values never given {missing}"


@pytest.mark.parametrize("case", CASES)
def test_top_hist(case):
    run_module(__name__, case)


def test_top_hist_xrand():
    run_module(__name__, "hist_random_initial_state", build="sim_xrand", random_init=True)
