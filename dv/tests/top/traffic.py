import zlib

import cocotb
import numpy as np

from common.runner import run_cocotb
from gpf_model import Model, generator
from gpf_model.formats import Vertex

from . import stimulus as st
from .env import FRAME_WORDS, TopEnv
from .registers import REG, STATUS_COMMIT_BUSY

FIRST_BX = 3540  # wraps past the end of the orbit within the first events
LEAD_IN = 16  # first header this many cycles after tready rises, clear of the quiet window
COMMIT_SETTLE = 400
COVER_POINTS = "dv/tests/top/gpf_top_cover.sv"
WEIGHT_MONITOR = "dv/tests/top/gpf_weight_monitor.sv"

def address(name):
    return REG[name]


def rng_for(name):
    return np.random.default_rng([zlib.crc32(name.encode()), cocotb.RANDOM_SEED])


def cycles_for(events):
    return (events + 20) * FRAME_WORDS + 4000


async def start(dut, name, events, **kwargs):
    env = TopEnv(dut, name, max_cycles=cycles_for(events))
    await env.start(**kwargs)
    return env


def first_phase0(env):
    return env.ready_cycle + LEAD_IN


def random_events(rng, count, region=None, first_bx=FIRST_BX, **kwargs):
    region = region or st.Region()
    return [st.random_event(rng, st.bx_advance(first_bx, k), region, **kwargs) for k in range(count)]


def event_list(contents, vertex_z0):
    """An empty lock event, which sends no frame, then one event per content."""
    bxs = generator.bx_sequence(FIRST_BX, len(contents) + 1)
    events = [generator.EventObjects(bx=bxs[0], vertex=Vertex(vertex_z0))]
    for bx, content in zip(bxs[1:], contents):
        events.append(generator.EventObjects(bx=bx, vertex=Vertex(vertex_z0), **content))
    return events


def set_header_bx(event, link, bx):
    beats = event.links[link].beats
    offset, data, last, user = beats[0]
    beats[0] = (offset, (data & ~0xFFF) | (bx & 0xFFF), last, user)


async def commit(env, settings):
    """Write shadow registers and COMMIT, each access waiting for the previous one."""
    for name, value in settings.items():
        await env.write(address(name), value)
    await env.write(REG["COMMIT"], 1)


async def settle(env):
    """Wait out the longest COMMIT_BUSY the spec allows (next phase 0 plus the frame decision), then read STATUS."""
    await env.wait_cycle(env.cycle + COMMIT_SETTLE)
    await env.read(REG["STATUS"])


async def wait_not_busy(env, limit=400):
    """Poll STATUS back to back, so that the model sees the cycle in which COMMIT_BUSY clears."""
    for _ in range(limit):
        if not await env.read(REG["STATUS"]) & STATUS_COMMIT_BUSY:
            return
    raise AssertionError("COMMIT_BUSY did not clear")


async def commit_at(env, cycle, settings):
    """Write settings to the shadow, then COMMIT exactly in cycle, and wait for the token to settle."""
    for register, value in settings.items():
        await env.write(address(register), value)
    await env.access_at(cycle, True, address("COMMIT"), 1)
    await env.wait_cycle(cycle + 4)
    await settle(env)


def frames_changed(env):
    """Frames of the last run that differ from the model run on the same traffic without APB writes."""
    segment = env.segment
    plain = env.trace(segment, segment.end_cycle)
    plain.apb = [access for access in plain.apb if not access[1]]
    unchanged = Model().run(plain).frames
    return sum(1 for got, base in zip(env.results[-1].frames, unchanged) if got != base)


async def physics_commits_mid_run(dut, name, first_cycle, first, second, count=36):
    """Physics events with one COMMIT inside an event and one exactly in a phase-0 cycle, bit-exact.

    first_cycle counts from the first phase 0. At least five frames must differ
    from a run without the commits, or the run shows nothing.
    """
    env = await start(dut, name, count)
    source = generator.Generator("physics")
    phase0 = first_phase0(env)
    env.plan(generator.stream(source.physics_run(FIRST_BX, count), phase0), exact=True)

    await env.wait_cycle(phase0 + first_cycle)
    await commit(env, first)
    await settle(env)

    await commit_at(env, phase0 + 22 * 48, second)
    await env.finish(min_frames=30)

    changed = frames_changed(env)
    assert changed >= 5, f"only {changed} frames differ from a run without the commits"
    dut._log.info("%d frames differ from a run without the commits", changed)


def run_module(module, testcase, build="sim", random_init=False, plusargs=()):
    # From random initial state the block sits behind a power-on hold
    toplevel, sources = "gpf_top", [COVER_POINTS, WEIGHT_MONITOR]
    if random_init:
        toplevel, sources = "tb_top_power_on", ["dv/tests/top/tb_top_power_on.sv", COVER_POINTS, WEIGHT_MONITOR]
    run_cocotb(name=f"top/{build}", toplevel=toplevel, test_module=module, testcase=testcase,
               random_init=random_init, sources=sources, plusargs=plusargs)
