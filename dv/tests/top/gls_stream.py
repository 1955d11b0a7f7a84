"""Gate-level tests of the synthesized gpf_top in Icarus (make gls): reset from X and a short stream."""

import argparse
import sys
import time
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from common.runner import BUILD_ROOT, macro_models, start_clock
from gpf_model import generator

from . import checks
from .helpers import counter_reads
from .registers import BANK_STRIDE, FRAME_A, MODE_NEXT, REG, capture_ctrl, capture_fields
from .traffic import FIRST_BX, LEAD_IN, first_phase0, start

EVENTS = 5
PROGRESS_CYCLES = 500
LINKS = ["trk", "had", "em", "mu"]
HALO_SIDES = ["minus", "plus"]
# The exchange output group has no handshake, so every one of its bits is a control output here
HALO_OUTPUTS = ["halo_active_o", "halo_bx_o"] + [f"halo_{link}_{kind}_o" for link in LINKS for kind in ("valid", "data")]
LANES = ["out", "pup", "jet", "tau"]  # the main, the PUPPI, the jet and the tau lane
CONTROL_OUTPUTS = ["trk_tready_o", "had_tready_o", "em_tready_o", "mu_tready_o", "pready_o", "pslverr_o"]
CONTROL_OUTPUTS += [f"{lane}_{port}" for lane in LANES for port in ("tvalid_o", "tlast_o")] + HALO_OUTPUTS
RESET_CYCLES = 4
LINK_TRACKS = 0
CAPTURED_LINK_WORDS = 16


def unknown(signal):
    return bool(set(str(signal.value)) - {"0", "1"})


@cocotb.test()
async def controls_known_after_reset(dut):
    """Every control output is known from the first cycle after reset, with every flop starting at X."""
    dut.rst_ni.value = 0
    dut.clk_i.value = 0
    for name in LINKS:
        getattr(dut, f"{name}_tvalid_i").value = 0
        getattr(dut, f"{name}_tdata_i").value = 0
        getattr(dut, f"{name}_tlast_i").value = 0
        getattr(dut, f"{name}_tuser_i").value = 0
    for side in HALO_SIDES:
        getattr(dut, f"halo_{side}_active_i").value = 0
        getattr(dut, f"halo_{side}_bx_i").value = 0
        for name in LINKS:
            getattr(dut, f"halo_{side}_{name}_valid_i").value = 0
            getattr(dut, f"halo_{side}_{name}_data_i").value = 0
    for lane in LANES:
        getattr(dut, f"{lane}_tready_i").value = 1
    for name in ["psel_i", "penable_i", "pwrite_i", "paddr_i", "pwdata_i", "pstrb_i", "pprot_i"]:
        getattr(dut, name).value = 0
    await Timer(1, "ns")
    start_clock(dut.clk_i)

    # Every lane's tvalid must be known and low from the first edge in reset on
    for cycle in range(RESET_CYCLES):
        await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        high = [f"{lane}_tvalid_o ({getattr(dut, f'{lane}_tvalid_o').value})" for lane in LANES
                if str(getattr(dut, f"{lane}_tvalid_o").value) != "0"]
        assert not high, f"cycle {cycle} in reset: {', '.join(high)} not low"
    dut.rst_ni.value = 1

    # No frame can be on a lane this early, so every tvalid must also be low
    for cycle in range(16):
        await FallingEdge(dut.clk_i)
        names = [name for name in CONTROL_OUTPUTS if unknown(getattr(dut, name))]
        assert not names, f"cycle {cycle} after reset: {', '.join(names)} not known"
        high = [f"{lane}_tvalid_o" for lane in LANES if int(getattr(dut, f"{lane}_tvalid_o").value)]
        assert not high, f"cycle {cycle} after reset: {', '.join(high)} high"


async def watch_outputs(dut, env):
    """Report the first cycle with an unknown control output, or unknown lane data while it is valid."""
    while True:
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        names = [name for name in CONTROL_OUTPUTS if unknown(getattr(dut, name))]
        for lane in LANES:
            valid, data = getattr(dut, f"{lane}_tvalid_o"), getattr(dut, f"{lane}_tdata_o")
            if not unknown(valid) and int(valid.value) and unknown(data):
                names.append(f"{lane}_tdata_o ({data.value})")
        if names:
            env._error(f"unknown at cycle {env.cycle + 1}: {', '.join(names)}")
            return


async def report_progress(dut, env):
    begin = time.monotonic()
    while True:
        await env.wait_cycle(env.cycle + PROGRESS_CYCLES)
        seconds = time.monotonic() - begin
        dut._log.info("cycle %d after %.0f s, %.2f cycles/s", env.cycle, seconds, env.cycle / seconds)


@cocotb.test()
async def full_occupancy_gate_level(dut):
    """Full capacity on every link, events back to back with random lags, every lane always ready.

    The environment of the top-level tests checks every frame of the four
    lanes bit-exact against the model, with its CRC, the jets and the taus
    against their textbook loops, and the counters. Once the lanes are quiet
    the histogram banks are swapped, and the environment closes with a
    readout of the frozen bank against the model, which must hold every
    started event. The first started event is captured, and the start of
    its track trace and its main frame are read back against the model.
    """
    begin = time.monotonic()
    env = await start(dut, "full_occupancy_gate_level", EVENTS + 1)
    cocotb.start_soon(watch_outputs(dut, env))
    cocotb.start_soon(report_progress(dut, env))
    source = generator.Generator("occupancy")

    # The first event only becomes the lock candidate, and the first started one is captured
    await env.write(REG["CAPTURE_CTRL"], capture_ctrl(MODE_NEXT))
    events = [source.full_occupancy(bx) for bx in generator.bx_sequence(FIRST_BX, EVENTS + 1)]
    lags = generator.random_lags(source.rng, len(events))
    env.plan(generator.stream(events, max(first_phase0(env), env.cycle + LEAD_IN), lags), exact=True)

    # HISTOGRAMS
    # The lanes drain long after the last update, so the swap freezes every event
    await env.drain()
    status = capture_fields(await env.poll_capture())
    await env.read_spy(LINK_TRACKS, BANK_STRIDE * status["bank"], CAPTURED_LINK_WORDS)
    await env.read_spy(FRAME_A, 0, checks.FRAME_WORDS)
    await env.swap()
    await env.finish(min_frames=EVENTS)
    # A port cycle without a transfer leaves its data unknown to the model, so
    # only the track words of transferred beats and every frame word count.
    result = env.results[-1]
    assert len(result.marked) == 1, f"one event marked, the model marks {result.marked}"
    phase0 = result.marked[0]
    transferred = sum(1 for beat in env.segment.beats[LINK_TRACKS]
                      if phase0 <= beat[0] < phase0 + CAPTURED_LINK_WORDS)
    known = sum(1 for access, response in zip(env.segment.apb, result.apb_responses)
                if not access[1] and access[2] == REG["SPY_DATA"] and response is not None
                and response[0] is not None)
    assert known >= 2 * (transferred + checks.FRAME_WORDS), (
        f"the model predicts {known} of the captured halves read back, "
        f"{2 * (transferred + checks.FRAME_WORDS)} expected")
    problems = checks.every_event_frozen(env.closing_readout, counter_reads(env)["EVENTS"], EVENTS)
    assert not problems, f"{len(problems)} histogram check(s) failed, first: {problems[0]}"

    seconds = time.monotonic() - begin
    dut._log.info("MEASURE gls events=%d cycles=%d seconds=%.0f cycles_per_second=%.2f",
                  EVENTS, env.cycle, seconds, env.cycle / seconds)


def main():
    parser = argparse.ArgumentParser(description="Run the gate-level tests of gpf_top in Icarus")
    parser.add_argument("--build", required=True, help="folder under the build root")
    parser.add_argument("sources", nargs="+", type=Path)
    args = parser.parse_args()

    from cocotb_tools.check_results import get_results
    from cocotb_tools.runner import get_runner

    missing = [str(path) for path in args.sources if not path.is_file()]
    if missing:
        sys.exit(f"gls FAILED: missing source(s) {', '.join(missing)}")
    sources = [path.resolve() for path in args.sources] + macro_models()
    build_dir = BUILD_ROOT / args.build
    sim = get_runner("icarus")
    sim.build(sources=sources, hdl_toplevel="gpf_top", build_dir=build_dir, timescale=("1ns", "1ps"),
              build_args=["-g2012"], always=True)

    # The cocotb runner exits on a failed test and raises on a stopped simulator
    try:
        results = sim.test(test_module="tests.top.gls_stream", hdl_toplevel="gpf_top", build_dir=build_dir,
                           test_dir=build_dir / "run")
    except SystemExit as stop:
        sys.exit(f"gls FAILED: the gate-level tests failed (exit {stop.code}), log above")
    except RuntimeError as error:
        sys.exit(f"gls FAILED: the simulation stopped ({error})")
    num_tests, num_failed = get_results(results)
    if num_tests != 2 or num_failed:
        sys.exit(f"gls FAILED: {num_failed} of {num_tests} gate-level tests failed, 2 expected to run")


if __name__ == "__main__":
    main()
