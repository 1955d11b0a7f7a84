import fcntl
import os
import re
from collections.abc import Mapping, Sequence
from pathlib import Path

import cocotb_tools.runner
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles
from cocotb_tools.check_results import get_results

REPO = Path(__file__).resolve().parents[2]
BUILD_ROOT = Path(os.environ.get("GPF_BUILD_DIR", REPO / "build")).resolve()
COVERAGE = os.environ.get("GPF_COVERAGE", "0") == "1"
COVERAGE_ROOT = BUILD_ROOT / "coverage"
DEFAULT_SEED = 1
BUILD_JOBS = 2
CLOCK_PERIOD_PS = 3125

cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS

# Checkers bound into a unit, compiled into every build that holds the unit
CHECKERS = {
    "gpf_hist.sv": REPO / "dv" / "tests" / "checks" / "gpf_hist_checks.sv",
    "gpf_jet_chain.sv": REPO / "dv" / "tests" / "checks" / "gpf_jet_chain_checks.sv",
    "gpf_link_rx.sv": REPO / "dv" / "tests" / "checks" / "gpf_link_rx_checks.sv",
    "gpf_regs.sv": REPO / "dv" / "tests" / "checks" / "gpf_regs_checks.sv",
    "gpf_spy.sv": REPO / "dv" / "tests" / "checks" / "gpf_spy_checks.sv",
    "gpf_store_slots.sv": REPO / "dv" / "tests" / "checks" / "gpf_store_slots_checks.sv",
    "gpf_tau_seeds.sv": REPO / "dv" / "tests" / "checks" / "gpf_tau_checks.sv",
    "gpf_tau_chain.sv": REPO / "dv" / "tests" / "checks" / "gpf_tau_checks.sv",
    "gpf_tau_framer.sv": REPO / "dv" / "tests" / "checks" / "gpf_tau_checks.sv",
}


def repo_path(path):
    path = Path(path)
    return path if path.is_absolute() else REPO / path


def read_filelist(filelist):
    """Return (sources, include dirs, defines) of an .f file, paths from the repository root."""
    sources, includes, defines = [], [], {}
    missing = []
    for raw in repo_path(filelist).read_text().splitlines():
        line = raw.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("+incdir+"):
            includes += [repo_path(d) for d in line[len("+incdir+") :].split("+") if d]
        elif line.startswith("+define+"):
            for item in line[len("+define+") :].split("+"):
                name, _, value = item.partition("=")
                defines[name] = value if value else 1
        elif line.startswith(("-", "+")):
            raise ValueError(f"{filelist}: unsupported option '{line}'")
        else:
            source = repo_path(line)
            if not source.is_file():
                missing.append(line)
            sources.append(source)
    if missing:
        raise FileNotFoundError(f"{filelist} lists missing source(s): {', '.join(missing)}")
    return sources, includes, defines


def macro_models():
    """Simulation models of the register-file macros, for builds of rtl/gpf_syn.f."""
    models = sorted((REPO / "dv" / "models").glob("*.sv"))
    if not models:
        raise FileNotFoundError("no macro model (dv/models/*.sv) for the GPF_MACRO_RAM build")
    return models


def _run_name():
    current = os.environ.get("PYTEST_CURRENT_TEST", "standalone").split(" ")[0]
    path, _, test = current.partition("::")
    return re.sub(r"[^\w.-]+", "_", f"{Path(path).stem}.{test}" if test else path)


def _coverage_file(name):
    """A data file of its own for every simulation run, kept when a test runs several models."""
    folder = COVERAGE_ROOT / "dat"
    folder.mkdir(parents=True, exist_ok=True)
    stem = _run_name() + "." + re.sub(r"[^\w.-]+", "_", name)
    for count in range(1000):
        path = folder / (f"{stem}.dat" if count == 0 else f"{stem}.{count}.dat")
        try:
            path.touch(exist_ok=False)
            return path
        except FileExistsError:
            continue
    raise FileExistsError(f"no free coverage file name for {stem} in {folder}")


def run_cocotb(
    name: str,
    toplevel: str,
    test_module: str,
    filelist: str | None = "rtl/gpf.f",
    sources: Sequence = (),
    includes: Sequence = (),
    defines: Mapping[str, object] | None = None,
    parameters: Mapping[str, object] | None = None,
    random_init: bool = True,
    timing: bool = False,
    build_args: Sequence[str] = (),
    testcase: str | Sequence[str] | None = None,
    seed: int | None = None,
    plusargs: Sequence[str] = (),
    extra_env: Mapping[str, str] | None = None,
    waves: bool = False,
) -> Path:
    """Build a Verilator model of toplevel in build/<name>/ and run one cocotb test module on it.

    The model is rebuilt only when a source or an option changed, so tests that
    pass the same name and build options share one build. A different set of
    build options needs its own name.
    """
    all_sources, all_includes, all_defines = [], [repo_path("rtl/include")], {}
    if filelist is not None:
        all_sources, listed_includes, all_defines = read_filelist(filelist)
        all_includes += listed_includes
    all_includes += [repo_path(d) for d in includes]
    all_defines.update(defines or {})
    for source in sources:
        source = repo_path(source)
        if not source.is_file():
            raise FileNotFoundError(f"source {source} does not exist")
        if source not in all_sources:
            all_sources.append(source)
    for source in list(all_sources):
        checker = CHECKERS.get(source.name)
        if checker is not None and checker not in all_sources:
            all_sources.append(checker)

    args = ["--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style"]
    if random_init:
        args += ["--x-initial", "unique", "--x-assign", "unique"]
    if timing:
        args += ["--timing"]
    args += list(build_args)

    # Coverage models build apart from the normal ones and never share a build with them
    build_dir = BUILD_ROOT / name
    if COVERAGE:
        args += ["--coverage-line", "--coverage-user"]
        build_dir = COVERAGE_ROOT / "models" / name
    build_dir.mkdir(parents=True, exist_ok=True)
    sim = cocotb_tools.runner.get_runner("verilator")

    # Parallel pytest workers may share a build, so one of them builds at a time
    with open(build_dir / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        sim.build(
            sources=all_sources,
            includes=all_includes,
            defines=all_defines,
            parameters=dict(parameters or {}),
            build_args=args,
            hdl_toplevel=toplevel,
            build_dir=build_dir,
            timescale=("1ns", "1ps"),
            waves=waves,
        )

    seed = int(os.environ.get("GPF_SEED", DEFAULT_SEED if seed is None else seed))
    run_plusargs = [f"+verilator+seed+{seed}"]
    if random_init:
        run_plusargs += ["+verilator+rand+reset+2"]
    run_plusargs += list(plusargs)
    if COVERAGE:
        run_plusargs += [f"+verilator+coverage+file+{_coverage_file(name)}"]

    # The cocotb runner exits on a failed test and raises on a stopped simulator
    try:
        results = sim.test(
            test_module=test_module,
            hdl_toplevel=toplevel,
            hdl_toplevel_lang="verilog",
            testcase=testcase,
            seed=seed,
            plusargs=run_plusargs,
            extra_env=dict(extra_env or {}),
            build_dir=build_dir,
            test_dir=build_dir / "run" / _run_name(),
            waves=waves,
        )
    except SystemExit as stop:
        raise AssertionError(
            f"cocotb tests of {test_module} on {toplevel} failed (exit {stop.code}), log above"
        ) from None
    except RuntimeError as error:
        raise AssertionError(
            f"simulation of {toplevel} for {test_module} stopped ({error}), "
            "for example on an RTL assertion, log above"
        ) from None

    num_tests, num_failed = get_results(results)
    assert num_tests > 0, f"{test_module} ran no cocotb test on {toplevel}"
    assert num_failed == 0, f"{num_failed} of {num_tests} cocotb tests failed"
    return results


def start_clock(signal, period_ps: int = CLOCK_PERIOD_PS):
    """Drive the 320 MHz clock, whose period in picoseconds is odd."""
    return Clock(signal, period_ps, unit="ps", period_high=period_ps // 2).start()


async def watchdog(clock, cycles: int, what: str = "test"):
    """Fail the running test when it has not finished after cycles rising clock edges.

    Start it with cocotb.start_soon(watchdog(dut.clk_i, 20_000)).
    """
    await ClockCycles(clock, cycles)
    raise AssertionError(f"watchdog: {what} did not finish within {cycles} clock cycles")
