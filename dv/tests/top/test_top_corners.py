import cocotb
import pytest
from gpf_model import generator

from .traffic import FIRST_BX, LEAD_IN, commit, first_phase0, frames_changed, run_module, start, wait_not_busy

# TAG SETTINGS
# A tolerance above 16 puts the lower E/p bound below zero, which the linker clips.
WIDE_TOLERANCE = 255
QUALITY_MIN = 0


@cocotb.test()
async def electron_wide_tolerance(dut):
    """Physics events with the E/p tolerance at its largest value, bit-exact, and tags that differ from reset."""
    name = "electron_wide_tolerance"
    count = 24
    env = await start(dut, name, count)
    await commit(env, {"ELE_TAG": WIDE_TOLERANCE << 8 | QUALITY_MIN})
    await wait_not_busy(env)
    source = generator.Generator("physics")
    env.plan(generator.stream(source.physics_run(FIRST_BX, count), max(first_phase0(env), env.cycle + LEAD_IN)),
             exact=True)
    await env.finish(min_frames=count - 4)

    # The setting must change the frames, or the test shows nothing
    changed = frames_changed(env)
    assert changed >= 1, "no frame differs from a run at the reset tag settings"
    dut._log.info("%d frames differ from a run at the reset tag settings", changed)


CASES = ["electron_wide_tolerance"]


@pytest.mark.parametrize("case", CASES)
def test_top_corners(case):
    run_module(__name__, case)
