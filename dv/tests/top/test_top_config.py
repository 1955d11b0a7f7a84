import bisect
import contextlib

import cocotb
import pytest
from gpf_model import Model, regs

from . import checks
from . import stimulus as st
from .registers import (COUNTERS, HIST_BINS, HIST_RESET_WIDTHS, HIST_SWAP, HISTOGRAMS, JET_COUNTERS, JET_SETTINGS,
                        REG, STATUS_COMMIT_BUSY, STATUS_COMMIT_PENDING, TAU_COUNTERS, TAU_SETTINGS, VERSION,
                        hist_widths, hist_window, region_center, tau_cone, tau_iso, tau_seed)
from .traffic import commit, first_phase0, random_events, rng_for, run_module, settle, start, wait_not_busy

UNMAPPED = 0x0E0  # first offset after the tau settings


def refused_writes(env):
    result = env.results[-1]
    return [access for access, response in zip(env.segment.apb, result.apb_responses)
            if access[1] and response is not None and response[1] == 1]


@cocotb.test()
async def commit_mid_run(dut):
    """Geometry and the hadron threshold change by COMMIT while full traffic runs."""
    name = "commit_mid_run"
    env = await start(dut, name, 36)
    rng = rng_for(name)
    phase0 = first_phase0(env)
    env.plan(st.schedule(random_events(rng, 36), phase0), exact=True)

    # First commit in the middle of an event
    await env.wait_cycle(phase0 + 9 * st.PERIOD + 19)
    await commit(env, {"REGION_CENTER": region_center(40, -30), "THR_HADRON": 30})
    await env.read(REG["STATUS"])
    await env.write(REG["REGION_HALO"], 0x0030_0030)
    await env.read(REG["REGION_HALO"])
    await settle(env)

    # Second commit exactly in a phase-0 cycle
    await env.write(REG["REGION_CENTER"], region_center(-25, 17))
    await env.write(REG["THR_HADRON"], 9)
    target = phase0 + 22 * st.PERIOD
    await env.access_at(target, True, REG["COMMIT"], 1)
    await env.wait_cycle(target + 4)
    await env.read(REG["STATUS"])
    await settle(env)
    await env.finish(min_frames=30)
    assert refused_writes(env), "the model expects no refused shadow write, so the busy case was not exercised"


@cocotb.test()
async def shadow_write_refused_while_busy(dut):
    """Shadow and COMMIT writes while COMMIT_BUSY is 1 answer pslverr and change nothing."""
    name = "shadow_write_refused_while_busy"
    env = await start(dut, name, 16)
    rng = rng_for(name)
    phase0 = first_phase0(env)
    env.plan(st.schedule(random_events(rng, 16), phase0), exact=True)

    await env.wait_cycle(phase0 + 5 * st.PERIOD + 30)
    await commit(env, {"THR_HADRON": 12})
    await env.read(REG["STATUS"])
    await env.write(REG["THR_HADRON"], 50)
    await env.write(REG["COMMIT"], 1)
    await env.write(REG["DZ_CUT01"], 0x0002_0002, strb=0x3)
    await env.read(REG["THR_HADRON"])
    await env.read(REG["DZ_CUT01"])
    await wait_not_busy(env)
    await env.write(REG["THR_HADRON"], 50)
    await env.read(REG["THR_HADRON"])

    # Low address bits ignored, unmapped addresses and read-only registers
    await env.read(REG["THR_HADRON"] | 0x3)
    await env.read(UNMAPPED)
    await env.write(UNMAPPED, 0xFFFF_FFFF)
    await env.write(REG["ID"], 0)
    await env.write(REG["STATUS"], 0x7)
    await env.read(REG["ID"])
    await env.finish(min_frames=10)
    assert len(refused_writes(env)) >= 6, "the model expects fewer than six refused writes"


# COMMIT NEXT TO THE PHASE 0 OF A LOCK

BEFORE_GAP = 6          # grid slots with events, the first one only a lock candidate
CANDIDATE = 13          # grid slot of the first header after the gap
AFTER_LOCK = 14         # events from the confirming header on
NEW_SETTINGS = {"REGION_CENTER": region_center(40, -30), "THR_HADRON": 30}
LATE_SETTINGS = {"REGION_CENTER": region_center(-25, 17), "THR_HADRON": 9}
STATUS_STEPS = (2, 4, 6, 8, 10, 12)
LATE_COMMIT_SLOT = 6    # events after the lock, the later token commit lands inside this one


def status_reads(env):
    return {access[0]: access[5] for access in env.segment.apb if not access[1] and access[2] == REG["STATUS"]}


def commit_bit_problems(env, cycles, pending_open):
    """COMMIT_BUSY and COMMIT_PENDING of each STATUS read against the model, LOCKED aside.

    LOCKED has no model value in the first cycles of a lock, so the whole
    word is not judged there by the generic APB check.
    """
    result = env.results[-1]
    observed = status_reads(env)
    problems = []
    for cycle in cycles:
        if cycle not in observed:
            problems.append(f"no STATUS read at cycle {cycle}")
            continue
        for name, bit, timeline in (("COMMIT_BUSY", STATUS_COMMIT_BUSY, result.commit_busy),
                                    ("COMMIT_PENDING", STATUS_COMMIT_PENDING, result.commit_pending)):
            want = timeline.at(cycle)
            if want is None:
                if name == "COMMIT_BUSY" or cycle not in pending_open:
                    problems.append(f"model gives no {name} at cycle {cycle}")
                continue
            seen = int(bool(observed[cycle] & bit))
            if seen != want:
                problems.append(f"{name} reads {seen} at cycle {cycle}, model {want}")
    return problems


def frame_of(result, phase0):
    return next((event.words for event in result.events if event.phase0 == phase0), None)


def frame_with(env, writes):
    """Model run of the same traffic with every APB write replaced by writes."""
    trace = env.trace(env.segment, env.segment.end_cycle)
    trace.apb = sorted([access for access in trace.apb if not access[1]] + writes)
    return Model().run(trace)


async def commit_next_to_lock(dut, name, offset):
    """The timer relocks after a gap, and COMMIT lands offset cycles from the phase 0 of the lock."""
    env = await start(dut, name, CANDIDATE + AFTER_LOCK)
    rng = rng_for(name)
    phase0 = first_phase0(env)
    events = random_events(rng, CANDIDATE + AFTER_LOCK)
    for slot in range(BEFORE_GAP, CANDIDATE):
        events[slot] = None
    env.plan(st.schedule(events, phase0), exact=True)

    # Four misses drop the lock, and the last miss event leaves the pipeline before the relock
    lock = phase0 + (CANDIDATE + 1) * st.PERIOD
    last_in_flight = phase0 + (BEFORE_GAP + 2) * st.PERIOD + 254
    moment = lock + offset
    assert last_in_flight < lock - 2

    await env.wait_cycle(last_in_flight - 100)
    for register, value in NEW_SETTINGS.items():
        await env.write(REG[register], value)
    await env.access_at(moment, True, REG["COMMIT"], 1)
    for step in STATUS_STEPS:
        await env.access_at(moment + step, False, REG["STATUS"])

    # Shadow writes while the event at the lock is in flight
    late = moment + STATUS_STEPS[-1] + 2
    for index, (register, value) in enumerate(LATE_SETTINGS.items()):
        await env.access_at(late + 2 * index, True, REG[register], value)
    await env.access_at(late + 4, False, REG["REGION_CENTER"])

    # End of COMMIT_BUSY on the token path, then the late settings by a token
    await env.access_at(lock + 253, False, REG["STATUS"])
    await env.access_at(lock + 255, False, REG["STATUS"])
    await env.wait_cycle(lock + 260)
    for register, value in LATE_SETTINGS.items():
        await env.write(REG[register], value)
    await env.access_at(lock + LATE_COMMIT_SLOT * st.PERIOD + 19, True, REG["COMMIT"], 1)
    await env.finish(min_frames=AFTER_LOCK)

    result = env.results[-1]
    at_once = offset < 0
    problems = []
    if (result.commit_busy.at(moment + 2) == 0) != at_once:
        problems.append(f"the model does not apply the commit {'at once' if at_once else 'by token'}")
    event = next((item for item in result.events if item.phase0 == lock), None)
    if event is None or (event.config["thr_hadron"], event.config["center_eta"]) != (30, 40):
        problems.append("the model does not run the event at the lock with the new settings")

    pending_open = set() if at_once else set(range(lock, lock + 9))
    cycles = [moment + step for step in STATUS_STEPS] + [lock + 253, lock + 255]
    problems += commit_bit_problems(env, cycles, pending_open)
    reads = status_reads(env)
    env.log.info("COMMIT at lock %+d, STATUS %s", offset,
                 " ".join(f"{cycle - lock:+d}:{reads.get(cycle, -1):x}" for cycle in cycles))

    # The event at the lock must tell the new settings from the old and from the late ones
    frame = frame_of(result, lock)
    before = [(cycle, True, REG[register], value, 0xF) for cycle, (register, value)
              in zip((moment - 6, moment - 4), LATE_SETTINGS.items())]
    commit_write = [(moment, True, REG["COMMIT"], 1, 0xF)]
    old = frame_of(frame_with(env, []), lock)
    leaked = frame_of(frame_with(env, before + commit_write), lock)
    if frame is None:
        problems.append(f"no model frame for the event at {lock}")
    elif frame == old:
        problems.append("the frame at the lock is the same with the old settings")
    elif frame == leaked:
        problems.append("the frame at the lock is the same with the late settings")
    else:
        env.log.info("frame at the lock differs in %d words from the old settings and in %d from the late ones",
                     sum(a != b for a, b in zip(frame, old)), sum(a != b for a, b in zip(frame, leaked)))
    for problem in problems:
        env.log.error(problem)
    assert not problems, f"{len(problems)} check(s) failed, first: {problems[0]}"


@cocotb.test()
async def commit_one_before_phase0(dut):
    """COMMIT one cycle before the phase 0 of a lock, with nothing in flight, applies at once."""
    await commit_next_to_lock(dut, "commit_one_before_phase0", -1)


@cocotb.test()
async def commit_two_before_phase0(dut):
    """COMMIT two cycles before the phase 0 of a lock applies at once."""
    await commit_next_to_lock(dut, "commit_two_before_phase0", -2)


@cocotb.test()
async def commit_in_phase0_at_lock(dut):
    """COMMIT in the phase-0 cycle of a lock is taken as that event's token."""
    await commit_next_to_lock(dut, "commit_in_phase0_at_lock", 0)


# COMMIT WHILE THE LAST EVENTS DRAIN

DRAIN_BEFORE_GAP = 6      # grid slots with headers, then four misses drop the lock
DRAIN_AFTER_LOCK = 10
DRAIN_COMMIT = 40         # cycles after the phase 0 of the last event in flight
DRAIN_SETTINGS = {"REGION_CENTER": region_center(40, -30), "THR_HADRON": 30}
REFILL_SETTINGS = {"THR_HADRON": 9}
DRAIN_READS = 7


class TokenReading(regs.CommitTracker):
    """A waiting commit goes only to the next phase 0 by token, however long the pipeline stands empty."""

    def commit(self, cycle):
        index = bisect.bisect_left(self.phase0s, cycle)
        if not self.in_flight(cycle) or index == len(self.phase0s):
            super().commit(cycle)
            return
        token = self.phase0s[index]
        self.busy.set(cycle + 1, token + regs.BUSY_LAST, 1)
        self.busy.set(token + regs.BUSY_LAST + 1, None, 0)
        self.pending.set(cycle + 1, token - 1, 1)
        self.pending.set(token, token + 8, None)
        self.pending.set(token + 9, None, 0)


@contextlib.contextmanager
def token_reading():
    original = regs.CommitTracker
    regs.CommitTracker = TokenReading
    try:
        yield
    finally:
        regs.CommitTracker = original


async def commit_while_drain(dut, name, relock, first_read, refill=None):
    """COMMIT after the last event of a lock has started, then the lock drops and the pipeline drains.

    relock is the phase 0 of the next lock, first_read the first STATUS read
    across the drain and refill the write of a new setting, all counted from
    the phase 0 of the last event in flight.
    """
    shift = relock % st.PERIOD
    candidate = (relock - shift) // st.PERIOD + DRAIN_BEFORE_GAP + 1
    env = await start(dut, name, candidate + 1 + DRAIN_AFTER_LOCK)
    rng = rng_for(name)
    phase0 = first_phase0(env)
    events = random_events(rng, candidate + 1 + DRAIN_AFTER_LOCK)
    for slot in range(DRAIN_BEFORE_GAP, candidate):
        events[slot] = None
    for event in events[candidate:]:
        event.shift = shift
    env.plan(st.schedule(events, phase0), exact=True)

    # Events start on the first three misses, the fourth drops the lock
    last = phase0 + (DRAIN_BEFORE_GAP + 2) * st.PERIOD
    lock = last + relock
    moment = last + DRAIN_COMMIT

    await env.wait_cycle(last - 80)
    for register, value in DRAIN_SETTINGS.items():
        await env.write(REG[register], value)
    await env.access_at(moment, True, REG["COMMIT"], 1)
    await env.access_at(moment + 2, False, REG["STATUS"])

    # Refused while the commit waits
    await env.access_at(last + 200, True, REG["THR_HADRON"], REFILL_SETTINGS["THR_HADRON"])
    await env.access_at(last + 202, True, REG["COMMIT"], 1)

    # Across the drain, then a new setting
    drain_reads = [last + first_read + 2 * step for step in range(DRAIN_READS)]
    for cycle in drain_reads:
        await env.access_at(cycle, False, REG["STATUS"])
    refill = last + refill if refill else drain_reads[-1] + 2
    for index, (register, value) in enumerate(REFILL_SETTINGS.items()):
        await env.access_at(refill + 2 * index, True, REG[register], value)
    refill_commit = refill + 2 * len(REFILL_SETTINGS)
    await env.access_at(refill_commit, True, REG["COMMIT"], 1)
    await env.access_at(refill_commit + 2, False, REG["STATUS"])
    await env.access_at(refill_commit + 4, False, REG["THR_HADRON"])
    await env.access_at(refill_commit + 6, False, COUNTERS["APB_ERRORS"])
    await env.finish(min_frames=DRAIN_AFTER_LOCK)

    result = env.results[-1]
    problems = []
    starts = sorted(event.phase0 for event in result.events)
    if last not in starts or min((start for start in starts if start > last), default=None) != lock:
        problems.append(f"the model does not start the last event at {last} and the next one at {lock}")

    pending_open = set(range(lock, lock + 9))
    cycles = [moment + 2] + drain_reads + [refill_commit + 2]
    problems += commit_bit_problems(env, cycles, pending_open)
    reads = status_reads(env)
    env.log.info("relock at last %+d, STATUS %s", relock,
                 " ".join(f"{cycle - last:+d}:{reads.get(cycle, -1):x}" for cycle in cycles))

    refused = refused_writes(env)
    errors = result.counters["APB_ERRORS"]
    if errors != len(refused):
        problems.append(f"the model counts {errors} APB errors for {len(refused)} refused writes")
    if not any(access[0] in (last + 200, last + 202) for access in refused):
        problems.append("the model accepts the writes while the commit waits")

    # The token reading would refuse the new setting or keep the bits high after the drain
    trace = env.trace(env.segment, env.segment.end_cycle)
    with token_reading():
        other = Model().run(trace)
    differing = [access[0] for access, ours, theirs in zip(env.segment.apb, result.apb_responses, other.apb_responses)
                 if ours != theirs]
    frame, other_frame = frame_of(result, lock), frame_of(other, lock)
    if frame is None:
        problems.append(f"no model frame for the event at {lock}")
    env.log.info("token reading differs in %d APB responses (cycles %s) and %s at the relock", len(differing),
                 " ".join(f"{cycle - last:+d}" for cycle in differing),
                 "in the frame" if frame != other_frame else "not in the frame")
    if relock > regs.FLIGHT_LAST and not differing:
        problems.append("the token reading of the same run gives the same APB responses")
    if refill_commit < lock and frame == other_frame:
        problems.append("the frame at the relock is the same under the token reading")
    for problem in problems:
        env.log.error(problem)
    assert not problems, f"{len(problems)} check(s) failed, first: {problems[0]}"


@cocotb.test()
async def commit_while_events_drain(dut):
    """The waiting commit applies when the pipeline empties, and a new setting is accepted before the relock."""
    await commit_while_drain(dut, "commit_while_events_drain", 8 * st.PERIOD, 246, refill=300)


@cocotb.test()
async def commit_drain_meets_phase0(dut):
    """The relock comes in the first cycle with nothing in flight, and its event runs with the commit."""
    await commit_while_drain(dut, "commit_drain_meets_phase0", regs.FLIGHT_LAST + 1, 245)


@cocotb.test()
async def commit_again_after_drain(dut):
    """A second commit four cycles after the pipeline empties also applies at once."""
    await commit_while_drain(dut, "commit_again_after_drain", 8 * st.PERIOD, 246)


# JET REGISTERS

def strobe_mask(strobe):
    return sum(0xFF << 8 * byte for byte in range(4) if strobe >> byte & 1)


async def write_answer(env, addr, data, strb=0xF):
    """Write and return the pslverr the monitor saw in the access phase."""
    seen = len(env.segment.apb)
    await env.write(addr, data, strb)

    # The master can return before the monitor samples the access phase
    for _ in range(4):
        for _, write, address, *_, pslverr in env.segment.apb[seen:]:
            if write and address == addr:
                return pslverr
        await env.wait_cycle(env.cycle + 1)
    raise AssertionError(f"no access phase recorded for the write of 0x{addr:03x}")


def observed_jet_counts(env):
    """The jet counters as the observed jet frames give them, with the lane always ready."""
    frames = [words for _, words in env.frames(checks.JET)]
    headers = [checks.jet_header_fields(words[0]) for words in frames]
    trailers = [checks.jet_trailer_fields(words[-1]) for words in frames]
    return {
        "JET_FRAMES": len(frames),
        "JET_FRAMES_DROPPED": 0,
        "JET_JETS": sum(header["jets"] for header in headers),
        "JET_UNCLUSTERED": sum(trailer["unclustered"] for trailer in trailers),
        "JET_LOST_SEEDS": sum(trailer["lost_seeds"] for trailer in trailers),
    }


def observed_tau_counts(env):
    """The tau counters as the observed tau frames give them, with the lane always ready."""
    frames = [words for _, words in env.frames(checks.TAU)]
    headers = [checks.tau_header_fields(words[0]) for words in frames]
    trailers = [checks.tau_trailer_fields(words[-1]) for words in frames]
    return {
        "TAU_FRAMES": len(frames),
        "TAU_FRAMES_DROPPED": 0,
        "TAU_TAUS": sum(header["taus"] for header in headers),
        "TAU_ISOLATED": sum(header["isolated"] for header in headers),
        "TAU_LOST_SEEDS": sum(trailer["lost_seeds"] for trailer in trailers),
    }


async def commit_during_traffic(env, rng, count, problems):
    """Random events from the next cadence and a COMMIT while they run, which must set COMMIT_BUSY."""
    phase0 = env.cycle + st.PERIOD
    env.plan(st.schedule(random_events(rng, count), phase0), exact=True)
    await env.wait_cycle(phase0 + 3 * st.PERIOD + 20)
    await env.write(REG["COMMIT"], 1)
    if not await env.read(REG["STATUS"]) & STATUS_COMMIT_BUSY:
        problems.append("COMMIT_BUSY not set by a COMMIT during traffic")
    return phase0


async def lane_register_map(dut, name, lane, settings, counters, observed, objects, traffic_settings=None):
    """Reset values, writable bits and strobes of a lane's settings, their refusal while busy, and its counters.

    objects names the counters that must count something in the traffic, and
    traffic_settings the values committed before it, where the reset values
    would leave one of them at zero.
    """
    count = 14
    env = await start(dut, name, count + 8)
    problems = []

    # RESET VALUES
    if (value := await env.read(REG["VERSION"])) != VERSION:
        problems.append(f"VERSION reads 0x{value:08x}")
    for register, (reset, _) in settings.items():
        if (value := await env.read(REG[register])) != reset:
            problems.append(f"{register} reads 0x{value:08x} after reset, spec 0x{reset:08x}")
    for counter in counters:
        if (value := await env.read(COUNTERS[counter])) != 0:
            problems.append(f"{counter} reads {value} after reset")

    # WRITABLE BITS AND STROBES
    for register, (reset, mask) in settings.items():
        await env.write(REG[register], 0xFFFF_FFFF)
        if (value := await env.read(REG[register])) != mask:
            problems.append(f"{register} reads 0x{value:08x} after all ones, mask 0x{mask:08x}")
        await env.write(REG[register], 0)
        if (value := await env.read(REG[register])) != 0:
            problems.append(f"{register} reads 0x{value:08x} after zero")
        for strobe in (0x1, 0x2, 0x4, 0x8, 0x5, 0xA):
            before = await env.read(REG[register])
            await env.write(REG[register], 0xA5C3_3CA5 ^ strobe * 0x0101_0101, strobe)
            want = (before & ~strobe_mask(strobe) | (0xA5C3_3CA5 ^ strobe * 0x0101_0101) & strobe_mask(strobe)) & mask
            if (value := await env.read(REG[register])) != want:
                problems.append(f"{register} reads 0x{value:08x} after a write with strobes {strobe:04b}, "
                                f"spec 0x{want:08x}")
        await env.write(REG[register], reset)

    # READ-ONLY AND UNMAPPED
    for counter in counters:
        if not await write_answer(env, COUNTERS[counter], 0x55):
            problems.append(f"write of {counter} not answered with pslverr")
    for address in (UNMAPPED, COUNTERS["TAU_LOST_SEEDS"] + 4):
        if not await write_answer(env, address, 0xFFFF_FFFF):
            problems.append(f"write of unmapped 0x{address:03x} not answered with pslverr")
        if (value := await env.read(address)) != 0:
            problems.append(f"unmapped 0x{address:03x} reads 0x{value:08x}")

    # SETTINGS FOR THE TRAFFIC
    shadow = {register: reset for register, (reset, _) in settings.items()}
    if traffic_settings:
        for register, value in traffic_settings.items():
            await env.write(REG[register], value)
            shadow[register] = value
        await env.write(REG["COMMIT"], 1)
        if await env.read(REG["STATUS"]) & (STATUS_COMMIT_BUSY | STATUS_COMMIT_PENDING):
            problems.append("COMMIT with no event in flight not applied at once")

    # REFUSED WHILE BUSY
    phase0 = await commit_during_traffic(env, rng_for(name), count, problems)
    for register, (_, mask) in settings.items():
        if not await write_answer(env, REG[register], ~shadow[register] & mask):
            problems.append(f"write of {register} while COMMIT_BUSY is 1 not answered with pslverr")
        if (value := await env.read(REG[register])) != shadow[register]:
            problems.append(f"{register} reads 0x{value:08x} after a refused write, 0x{shadow[register]:08x} before")
    await wait_not_busy(env)

    # COUNTERS AND THEIR CLEAR
    await env.wait_cycle(phase0 + (count + 4) * st.PERIOD + lane.latency + 2 * lane.frame_words)
    want = observed(env)
    env.log.info("counters from the observed %ss: %s", lane.label, want)
    for counter in counters:
        if (value := await env.read(COUNTERS[counter])) != want[counter]:
            problems.append(f"{counter} reads {value}, the observed {lane.label}s give {want[counter]}")
    if want[counters[0]] < count or not all(want[counter] for counter in objects):
        problems.append(f"observed {lane.label}s give {want}, the traffic should give {count} frames and some "
                        f"{', '.join(objects)}")
    await env.write(REG["CTRL"], 1)
    for counter in counters:
        if (value := await env.read(COUNTERS[counter])) != 0:
            problems.append(f"{counter} reads {value} after CNT_CLEAR")
    await env.finish(min_frames=count)

    for problem in problems:
        env.log.error(problem)
    assert not problems, f"{len(problems)} register check(s) failed, first: {problems[0]}"


@cocotb.test()
async def jet_register_map(dut):
    """Reset values, writable bits and strobes of the jet settings, their refusal while busy, and the jet counters."""
    await lane_register_map(dut, "jet_register_map", checks.JET, JET_SETTINGS, JET_COUNTERS, observed_jet_counts,
                            ["JET_JETS"])


@cocotb.test()
async def tau_register_map(dut):
    """Reset values, writable bits and strobes of the tau settings, their refusal while busy, and the tau counters."""
    # At the reset values the random traffic gives neither isolated taus nor lost seeds. A low threshold and a
    # narrow signal cone give more seeds than PEs, and a narrow isolation cone gives isolated taus.
    traffic = {"TAU_SEED": tau_seed(4), "TAU_CONE": tau_cone(16, 900), "TAU_ISO": tau_iso(200)}
    await lane_register_map(dut, "tau_register_map", checks.TAU, TAU_SETTINGS, TAU_COUNTERS, observed_tau_counts,
                            ["TAU_TAUS", "TAU_ISOLATED", "TAU_LOST_SEEDS"], traffic)


# HISTOGRAM REGISTERS

HIST_RESET = {"HIST_CTRL": 0, "HIST_WIDTHS": HIST_RESET_WIDTHS, "HIST_STATUS": HIST_RESET_WIDTHS << 16,
              "HIST_EVENTS": 0}
HIST_WIDTHS_MASK = 0x0000_FFFF
HIST_UNMAPPED = (0x028, 0x03C)  # between HIST_EVENTS and REGION_CENTER
WINDOW_PROBES = (hist_window(0, 0), hist_window(2, 13), hist_window(HISTOGRAMS - 1, HIST_BINS - 1),
                 hist_window(4, 6) | 0x3)
PROBE_WIDTHS = (3, 2, 1, 0, 3, 0, 1, 2)


@cocotb.test()
async def hist_register_map(dut):
    """Reset values of the histogram registers and window words, HIST_WIDTHS bits and strobes, HIST_CTRL reading 0
    and swapping only on a strobed 1, writes of HIST_STATUS, HIST_EVENTS and the window refused with pslverr and
    counted, the unmapped words beside them, and SWAP and HIST_WIDTHS accepted while COMMIT_BUSY is 1."""
    name = "hist_register_map"
    count = 12
    env = await start(dut, name, count + 8)
    problems = []

    # RESET VALUES
    for register, reset in HIST_RESET.items():
        if (value := await env.read(REG[register])) != reset:
            problems.append(f"{register} reads 0x{value:08x} after reset, spec 0x{reset:08x}")
    for address in WINDOW_PROBES:
        if (value := await env.read(address)) != 0:
            problems.append(f"window word 0x{address:03x} reads 0x{value:08x} after reset")

    # WRITABLE BITS AND STROBES
    await env.write(REG["HIST_WIDTHS"], 0xFFFF_FFFF)
    if (value := await env.read(REG["HIST_WIDTHS"])) != HIST_WIDTHS_MASK:
        problems.append(f"HIST_WIDTHS reads 0x{value:08x} after all ones, mask 0x{HIST_WIDTHS_MASK:08x}")
    await env.write(REG["HIST_WIDTHS"], 0)
    if (value := await env.read(REG["HIST_WIDTHS"])) != 0:
        problems.append(f"HIST_WIDTHS reads 0x{value:08x} after zero")
    for strobe in (0x1, 0x2, 0x4, 0x8, 0x5, 0xA):
        before = await env.read(REG["HIST_WIDTHS"])
        data = 0xA5C3_3CA5 ^ strobe * 0x0101_0101
        await env.write(REG["HIST_WIDTHS"], data, strobe)
        want = (before & ~strobe_mask(strobe) | data & strobe_mask(strobe)) & HIST_WIDTHS_MASK
        if (value := await env.read(REG["HIST_WIDTHS"])) != want:
            problems.append(f"HIST_WIDTHS reads 0x{value:08x} after a write with strobes {strobe:04b}, "
                            f"spec 0x{want:08x}")

    # HIST_CTRL reads 0 and swaps on a 1 in bit 0 with its byte strobed, so two swaps freeze the written widths
    await env.write(REG["HIST_WIDTHS"], hist_widths(PROBE_WIDTHS))
    for data, strobe in ((0xFFFF_FFFE, 0xF), (HIST_SWAP, 0xE)):
        if await write_answer(env, REG["HIST_CTRL"], data, strobe):
            problems.append(f"write of 0x{data:08x} to HIST_CTRL with strobes {strobe:04b} answered pslverr")
        if (value := await env.read(REG["HIST_CTRL"])) != 0:
            problems.append(f"HIST_CTRL reads 0x{value:08x}")
    for _ in range(2):
        if await write_answer(env, REG["HIST_CTRL"], HIST_SWAP):
            problems.append("SWAP answered pslverr")
    if (value := await env.read(REG["HIST_STATUS"])) != hist_widths(PROBE_WIDTHS) << 16:
        problems.append(f"HIST_STATUS reads 0x{value:08x} after two swaps, the written widths give "
                        f"0x{hist_widths(PROBE_WIDTHS) << 16:08x}")

    # READ-ONLY, WINDOW AND UNMAPPED
    errors_before = await env.read(COUNTERS["APB_ERRORS"])
    refused = [REG["HIST_STATUS"], REG["HIST_EVENTS"], *WINDOW_PROBES, *HIST_UNMAPPED]
    for address in refused:
        if not await write_answer(env, address, 0xFFFF_FFFF):
            problems.append(f"write of 0x{address:03x} not answered with pslverr")
    errors_after = await env.read(COUNTERS["APB_ERRORS"])
    if errors_after - errors_before != len(refused):
        problems.append(f"APB_ERRORS went from {errors_before} to {errors_after} over {len(refused)} refused writes")
    window_waits = [wait for access, wait in zip(env.segment.apb, env.segment.apb_waits)
                    if access[1] and access[2] in WINDOW_PROBES]
    if window_waits != [0] * len(WINDOW_PROBES):
        problems.append(f"window writes had wait states {window_waits}")
    for address, want in ((REG["HIST_STATUS"], hist_widths(PROBE_WIDTHS) << 16), (REG["HIST_EVENTS"], 0),
                          *((address, 0) for address in WINDOW_PROBES), *((address, 0) for address in HIST_UNMAPPED)):
        if (value := await env.read(address)) != want:
            problems.append(f"0x{address:03x} reads 0x{value:08x} after a refused write, 0x{want:08x} before")

    # ACCEPTED WHILE BUSY
    phase0 = await commit_during_traffic(env, rng_for(name), count, problems)
    if await write_answer(env, REG["HIST_WIDTHS"], HIST_RESET_WIDTHS):
        problems.append("write of HIST_WIDTHS while COMMIT_BUSY is 1 answered pslverr")
    if await write_answer(env, REG["HIST_CTRL"], HIST_SWAP):
        problems.append("SWAP while COMMIT_BUSY is 1 answered pslverr")
    if (value := await env.read(REG["HIST_WIDTHS"])) != HIST_RESET_WIDTHS:
        problems.append(f"HIST_WIDTHS reads 0x{value:08x} after a write while busy")
    await wait_not_busy(env)

    # A swap after the traffic, so finish reads out the bank that counted it
    await env.wait_cycle(phase0 + (count + 4) * st.PERIOD + 240)
    await env.write(REG["HIST_CTRL"], HIST_SWAP)
    await env.finish(min_frames=count)

    for problem in problems:
        env.log.error(problem)
    assert not problems, f"{len(problems)} register check(s) failed, first: {problems[0]}"


CASES = [
    "commit_mid_run",
    "shadow_write_refused_while_busy",
    "commit_one_before_phase0",
    "commit_two_before_phase0",
    "commit_in_phase0_at_lock",
    "commit_while_events_drain",
    "commit_drain_meets_phase0",
    "commit_again_after_drain",
    "jet_register_map",
    "tau_register_map",
    "hist_register_map",
]


@pytest.mark.parametrize("case", CASES)
def test_top_config(case):
    run_module(__name__, case)
