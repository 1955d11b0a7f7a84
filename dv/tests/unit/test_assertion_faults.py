import re
import shutil
from pathlib import Path

import cocotb
import pytest

from common import runner
from common.runner import REPO, run_cocotb
from test_cadence import CADENCE, NUM_LINKS, Stimulus, build_front, grid_events, run_front

HERE = Path(__file__).parent

# Parity 1 takes the missing flag whenever parity 0 is missing
FLAG_FAULT = (
    "rtl/gpf_link_rx.sv",
    "flags_q          <= flags_base | flags_set;",
    "flags_q          <= flags_base | flags_set | {flags_set[0] & 5'b01000, 5'b00000};",
)


# STIMULUS
@cocotb.test()
async def missing_headers(dut):
    # Link 0 sends no header in two events of opposite parity, and each follows an event it
    # completed, so one of them is missing in parity 0 while parity 1 holds no missing flag.
    stim = Stimulus()
    bx = 100
    for event in range(10):
        links = range(1, NUM_LINKS) if event in (4, 7) else range(NUM_LINKS)
        bx = grid_events(stim, 20 + event * CADENCE, 1, bx, links=links, objects=2)
    await run_front(dut, stim, 20 + 11 * CADENCE)


# FAULTS
def faulted_copy(folder, fault):
    path, old, new = fault
    shutil.copytree(REPO / "rtl", folder / "rtl")
    target = folder / path
    text = target.read_text()
    assert text.count(old) == 1, f"fault line not found once in {path}: {old}"
    target.write_text(text.replace(old, new))
    return folder / "rtl"


def failed_assertions(output):
    return re.findall(r"Assertion failed in (\S+?):", output)


def test_flag_rule_passes_unmodified():
    build_front("test_assertion_faults")


def test_flag_rule_fires_on_wrong_parity(tmp_path, capfd, monkeypatch):
    # A faulted copy never adds to the coverage of the product
    monkeypatch.setattr(runner, "COVERAGE", False)
    rtl = faulted_copy(tmp_path, FLAG_FAULT)
    with pytest.raises(AssertionError, match="stopped"):
        run_cocotb(
            name="faults/flag_rule",
            toplevel="tb_gpf_front",
            test_module="test_assertion_faults",
            filelist=None,
            sources=[rtl / "gpf_pkg.sv", rtl / "gpf_cadence.sv", rtl / "gpf_link_rx.sv",
                     HERE / "tb_gpf_front.sv"],
            includes=[rtl / "include"],
        )
    failed = failed_assertions(capfd.readouterr().out)
    assert failed, "the faulted run stopped without an assertion message"
    assert failed[0] == "tb_gpf_front.g_link[0].u_link_rx.g_flag_rules[1].FlagRule", failed
