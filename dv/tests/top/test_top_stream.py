import cocotb
import pytest
from gpf_model import generator

from .traffic import FIRST_BX, first_phase0, run_module, start

EVENTS = 200


@cocotb.test()
async def full_occupancy(dut):
    """Full capacity on every link, events back to back with random lags, lane always ready."""
    env = await start(dut, "full_occupancy", EVENTS + 1)
    source = generator.Generator("occupancy")

    # The first event only becomes the lock candidate
    events = [source.full_occupancy(bx) for bx in generator.bx_sequence(FIRST_BX, EVENTS + 1)]
    lags = generator.random_lags(source.rng, len(events))
    env.plan(generator.stream(events, first_phase0(env), lags), exact=True)
    await env.finish(min_frames=EVENTS)


@pytest.mark.parametrize("case", ["full_occupancy"])
def test_top_stream(case):
    run_module(__name__, case)
