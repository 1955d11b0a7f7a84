import sys
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from common.runner import BUILD_ROOT, macro_models, start_clock
from gpf_model import generator

from .traffic import FIRST_BX, first_phase0, start

EVENTS = 4
CONTROL_OUTPUTS = ["trk_tready_o", "had_tready_o", "em_tready_o", "mu_tready_o", "out_tvalid_o",
                   "out_tlast_o", "pready_o", "pslverr_o"]


@cocotb.test()
async def controls_known_after_reset(dut):
    """Every control output is known from the first cycle after reset, with every flop starting at X."""
    dut.rst_ni.value = 0
    dut.clk_i.value = 0
    for name in ["trk", "had", "em", "mu"]:
        getattr(dut, f"{name}_tvalid_i").value = 0
        getattr(dut, f"{name}_tdata_i").value = 0
        getattr(dut, f"{name}_tlast_i").value = 0
        getattr(dut, f"{name}_tuser_i").value = 0
    dut.out_tready_i.value = 1
    for name in ["psel_i", "penable_i", "pwrite_i", "paddr_i", "pwdata_i", "pstrb_i", "pprot_i"]:
        getattr(dut, name).value = 0
    await Timer(1, "ns")
    start_clock(dut.clk_i)

    for _ in range(4):
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1

    for cycle in range(16):
        await FallingEdge(dut.clk_i)
        unknown = [name for name in CONTROL_OUTPUTS if set(str(getattr(dut, name).value)) - {"0", "1"}]
        assert not unknown, f"cycle {cycle} after reset: {', '.join(unknown)} not known"


@cocotb.test()
async def full_occupancy_gate_level(dut):
    """Full capacity on every link for a few events, frames bit-exact with the model."""
    env = await start(dut, "full_occupancy_gate_level", EVENTS + 1)
    source = generator.Generator("occupancy")

    # The first event only becomes the lock candidate
    events = [source.full_occupancy(bx) for bx in generator.bx_sequence(FIRST_BX, EVENTS + 1)]
    lags = generator.random_lags(source.rng, len(events))
    env.plan(generator.stream(events, first_phase0(env), lags), exact=True)
    await env.finish(min_frames=EVENTS)


def main():
    from cocotb_tools.check_results import get_results
    from cocotb_tools.runner import get_runner

    sources = [Path(path).resolve() for path in sys.argv[1:]] + macro_models()
    build_dir = BUILD_ROOT / "gls"
    sim = get_runner("icarus")
    sim.build(sources=sources, hdl_toplevel="gpf_top", build_dir=build_dir, timescale=("1ns", "1ps"),
              build_args=["-g2012"])
    results = sim.test(test_module="tests.top.gls_stream", hdl_toplevel="gpf_top", build_dir=build_dir,
                       test_dir=build_dir / "run")
    num_tests, num_failed = get_results(results)
    if num_tests != 2 or num_failed:
        sys.exit(f"gls FAILED: {num_failed} of {num_tests} gate-level tests failed")


if __name__ == "__main__":
    main()
