import os
import re
import shutil
import subprocess
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[2]
FLOW_HOME = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
MACRO_LIBS = [FLOW_HOME / "platforms" / "asap7" / "lib" / "NLDM" / f"{name}.lib"
              for name in ("fakeregfile_128x64", "fakeregfile_64x64")]

# Largest memory the layout flow accepts without a macro
MEMORY_LIMIT_BITS = 4096
NUM_TRACKS = 32
LANES_PER_SLICE = 8


def package_value(name):
    text = (REPO / "rtl" / "gpf_pkg.sv").read_text()
    match = re.search(rf"localparam int unsigned {name} = (\w+);", text)
    assert match, f"{name} not found in gpf_pkg"
    return match.group(1)


@pytest.fixture(scope="module")
def elaborated(tmp_path_factory):
    """Memories and cone instances of the synthesis build, as Yosys reads it."""
    assert shutil.which("yosys"), "yosys is not on PATH"
    for lib in MACRO_LIBS:
        assert lib.is_file(), f"macro library {lib} is missing (FLOW_HOME={FLOW_HOME})"
    work = tmp_path_factory.mktemp("synthesis_rules")
    memories, cones = work / "memories.txt", work / "cones.txt"
    script = [f"read_liberty -lib {lib}" for lib in MACRO_LIBS] + [
        "read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions "
        "--top gpf_top -f rtl/gpf_syn.f",
        "hierarchy -check -top gpf_top",
        "proc",
        "memory_collect",
        f"tee -q -o {memories} dump t:$mem_v2",
        f"tee -q -o {cones} select -list t:gpf_puppi_cone*",
    ]
    (work / "rules.ys").write_text("\n".join(script) + "\n")
    result = subprocess.run(["yosys", "-q", "-l", str(work / "yosys.log"), str(work / "rules.ys")],
                            cwd=REPO, capture_output=True, text=True, timeout=600)
    assert result.returncode == 0, f"yosys failed:\n{result.stderr[-2000:]}"
    assert memories.is_file() and cones.is_file(), "yosys wrote no result files"
    return memories.read_text(), cones.read_text()


def test_no_inferred_memory_above_limit(elaborated):
    dump, _ = elaborated
    found = re.findall(r"cell \$mem_v2 (\S+)\n((?:\s+parameter .*\n)+)", dump)
    assert found, "no inferred memory was parsed from the Yosys dump"
    over = []
    for name, parameters in found:
        width = re.search(r"parameter \\WIDTH (\d+)", parameters)
        size = re.search(r"parameter \\SIZE (\d+)", parameters)
        assert width and size, f"memory {name} has no WIDTH or SIZE parameter"
        bits = int(width.group(1)) * int(size.group(1))
        if bits > MEMORY_LIMIT_BITS:
            over.append(f"{name}: {width.group(1)} x {size.group(1)} = {bits} bits")
    assert not over, "inferred memories above the limit:\n" + "\n".join(over)


def test_puppi_cone_in_slices(elaborated):
    _, cones = elaborated
    instances = [line for line in cones.splitlines() if line.strip()]
    assert package_value("LanesPerSlice") == str(LANES_PER_SLICE)
    assert len(instances) == NUM_TRACKS // LANES_PER_SLICE, f"cone instances: {instances}"
