import json
import os
import re
import shutil
import subprocess
from collections import defaultdict
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[2]
BUILD_ROOT = Path(os.environ.get("GPF_BUILD_DIR", REPO / "build")).resolve()
FLOW_HOME = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
MACROS = ("fakeregfile_128x64", "fakeregfile_64x64")
MACRO_LIBS = [FLOW_HOME / "platforms" / "asap7" / "lib" / "NLDM" / f"{name}.lib" for name in MACROS]

# The cadence is not laid out on its own, but it is synthesized alone with
# the block budgets and carries one of the unregistered outputs.
BLOCKS = [
    "gpf_puppi_cone",
    "gpf_had_linker",
    "gpf_em_linker",
    "gpf_pf_arbiter",
    "gpf_sorter",
    "gpf_regionizer",
    "gpf_regs",
    "gpf_cadence",
    "gpf_top",
]

# UNREGISTERED OUTPUTS
APB_READ = "APB read answers in the access phase without wait states"
UNREGISTERED = {
    ("gpf_regs", "prdata_o"): APB_READ,
    ("gpf_regs", "pslverr_o"): APB_READ,
    ("gpf_top", "prdata_o"): APB_READ,
    ("gpf_top", "pslverr_o"): APB_READ,
    ("gpf_cadence", "commit_take_o"): "the commit token is taken in the decision cycle",
}

# CELL CLASSES
FLOPS = {"$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff", "$aldffe",
         "$dffsr", "$dffsre", "$ff"}
GATE_FLOP = re.compile(r"^\$_(S|AL)?DFF")
BUFFERS = {"$pos", "$buf", "$_BUF_"}
INVERTERS = {"$not", "$_NOT_"}
BITWISE = {"$and", "$or", "$xor", "$xnor", "$not", "$pos", "$buf", "$mux", "$bwmux",
           "$_AND_", "$_OR_", "$_XOR_", "$_XNOR_", "$_NOT_", "$_BUF_", "$_MUX_"}


def parameter(cell, name):
    value = cell["parameters"].get(name, "0")
    return int(value, 2) if isinstance(value, str) else int(value)


def is_constant(bit):
    return isinstance(bit, str)


class Netlist:
    """Flattened block from the Yosys JSON writer, indexed by bit"""

    def __init__(self, path, top):
        module = json.loads(path.read_text())["modules"][top]
        self.ports = module["ports"]
        self.cells = module["cells"]
        self.names = {}
        self.driver = {}
        self.readers = defaultdict(list)
        self.depths = {}

        for name, net in module["netnames"].items():
            if not net.get("hide_name"):
                for index, bit in enumerate(net["bits"]):
                    self.names.setdefault(bit, f"{name}[{index}]" if len(net["bits"]) > 1 else name)

        for name, port in self.ports.items():
            if port["direction"] == "input":
                for index, bit in enumerate(port["bits"]):
                    if not is_constant(bit):
                        self.driver[bit] = (None, name, index)

        # Memories written only on a clock edge hold their words in flops
        writes = defaultdict(list)
        for cell in self.cells.values():
            if cell["type"] == "$memwr_v2":
                writes[cell["parameters"]["MEMID"]].append(parameter(cell, "CLK_ENABLE"))
        self.flop_memories = {memory for memory, clocked in writes.items() if all(clocked)}

        for name, cell in self.cells.items():
            for port, bits in cell.get("connections", {}).items():
                output = cell["port_directions"][port] == "output"
                for index, bit in enumerate(bits):
                    if is_constant(bit):
                        continue
                    if output:
                        self.driver[bit] = (name, port, index)
                    else:
                        self.readers[bit].append((name, port, index))

    def is_sequential(self, name):
        """Output launched by the clock"""
        cell = self.cells[name]
        kind = cell["type"]
        if kind in FLOPS or GATE_FLOP.match(kind) or kind in MACROS:
            return True
        if kind == "$memrd_v2":
            if parameter(cell, "CLK_ENABLE"):
                return True
            # A fixed word of a register array is a flop output
            fixed = all(is_constant(bit) for bit in cell["connections"]["ADDR"])
            return fixed and cell["parameters"]["MEMID"] in self.flop_memories
        return False

    def where(self, name):
        return self.cells[name].get("attributes", {}).get("src", "no source line")

    # OUTPUT TRACE
    def source(self, bit):
        """Driver of a bit behind wires, buffers and inverters"""
        while True:
            if is_constant(bit):
                return "constant", bit
            if bit not in self.driver:
                return "undriven", None
            name, port, index = self.driver[bit]
            if name is None:
                return "input", f"{port}[{index}]"
            if self.is_sequential(name):
                return "flop", name
            cell = self.cells[name]
            if cell["type"] not in BUFFERS | INVERTERS:
                return "logic", name
            operand = cell["connections"]["A"]
            if index < len(operand):
                bit = operand[index]
            elif parameter(cell, "A_SIGNED"):
                bit = operand[-1]
            else:
                return "constant", "extension"

    def fan_in(self, name, limit=6):
        """Inputs and flops behind a logic cell"""
        inputs, flops, seen = set(), set(), {name}
        pending = [name]
        while pending:
            cell = self.cells[pending.pop()]
            for port, bits in cell["connections"].items():
                if cell["port_directions"][port] == "output":
                    continue
                for bit in bits:
                    if is_constant(bit) or bit not in self.driver:
                        continue
                    driver, driver_port, _ = self.driver[bit]
                    if driver is None:
                        inputs.add(driver_port)
                    elif self.is_sequential(driver):
                        flops.add(self.names.get(bit, driver).split("[")[0])
                    elif driver not in seen:
                        seen.add(driver)
                        pending.append(driver)
        inputs, flops = sorted(inputs), sorted(flops)
        more = max(0, len(inputs) + len(flops) - limit)
        listed = (inputs + flops)[:limit]
        return ", ".join(listed) + (f" and {more} more" if more else ""), len(seen)

    # INPUT DEPTH
    def _edges(self, node):
        """Successors of a node, each with the cells it adds"""
        kind, key = node
        if kind == "cell":
            cell = self.cells[key]
            return [(1, ("bit", bit)) for port, bits in cell["connections"].items()
                    if cell["port_directions"][port] == "output" for bit in bits if not is_constant(bit)]
        edges = []
        for name, port, index in self.readers.get(key, ()):
            cell = self.cells[name]
            if self.is_sequential(name) or cell["type"] == "$memwr_v2":
                edges.append((0, None))
                continue
            reached = self._reached(cell, port, index)
            if reached is None:
                edges.append((0, ("cell", name)))
            else:
                edges.extend((1, ("bit", bit)) for bit in reached if not is_constant(bit))
        return edges

    def _reached(self, cell, port, index):
        """Output bits that one input bit of a cell reaches, None for all"""
        kind = cell["type"]
        outputs = cell["connections"].get("Y", [])
        operand = cell["connections"][port]
        if kind == "$demux" and port == "A":
            return outputs[index::len(operand)]
        if kind in ("$pmux", "$bmux") and port in ("A", "B"):
            return [outputs[index % len(outputs)]]
        if kind == "$bwmux" and port == "S":
            return outputs[index:index + 1]
        if kind not in BITWISE or port not in ("A", "B"):
            return None
        if index == len(operand) - 1 and parameter(cell, f"{port}_SIGNED"):
            return outputs[index:]
        return outputs[index:index + 1]

    def depth(self, start):
        """Most cells from a bit to a flop, memory write or macro"""
        memo = self.depths
        if start in memo:
            return memo[start]
        open_nodes = {start}
        stack = [[start, iter(self._edges(start)), None, None]]
        while stack:
            frame = stack[-1]
            node, edges, _, waiting = frame
            if waiting is not None:
                weight, target = waiting
                frame[2] = _longer(frame[2], weight, memo[target])
                frame[3] = None
            for weight, target in edges:
                if target is None:
                    frame[2] = _longer(frame[2], weight, 0)
                elif target in memo:
                    frame[2] = _longer(frame[2], weight, memo[target])
                elif target not in open_nodes:
                    frame[3] = (weight, target)
                    open_nodes.add(target)
                    stack.append([target, iter(self._edges(target)), None, None])
                    break
            else:
                memo[node] = frame[2]
                open_nodes.discard(node)
                stack.pop()
        return memo[start]


def _longer(best, weight, depth):
    if depth is None:
        return best
    return weight + depth if best is None else max(best, weight + depth)


def elaborate(top, work, sources="-f rtl/gpf_syn.f"):
    assert shutil.which("yosys"), "yosys is not on PATH"
    for lib in MACRO_LIBS:
        assert lib.is_file(), f"macro library {lib} is missing (FLOW_HOME={FLOW_HOME})"
    netlist = work / f"{top}.json"
    script = [f"read_liberty -lib {lib}" for lib in MACRO_LIBS] + [
        "read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions "
        f"--top {top} {sources}",
        f"hierarchy -check -top {top}",
        "proc",
        "flatten",
        "opt_clean",
        f"write_json {netlist}",
    ]
    (work / f"{top}.ys").write_text("\n".join(script) + "\n")
    result = subprocess.run(["yosys", "-q", "-l", str(work / f"{top}.log"), str(work / f"{top}.ys")],
                            cwd=REPO, capture_output=True, text=True, timeout=600)
    assert result.returncode == 0, f"yosys failed on {top}:\n{result.stderr[-2000:]}"
    assert netlist.is_file(), f"yosys wrote no netlist for {top}"
    return Netlist(netlist, top)


def bit_ranges(indices):
    ranges, start = [], indices[0]
    for previous, index in zip(indices, indices[1:] + [None]):
        if index != previous + 1:
            ranges.append(str(start) if start == previous else f"{start}..{previous}")
            start = index
    return ", ".join(ranges)


def write_input_depths(netlist, block):
    """Input depths for the layout notes"""
    rows = []
    for name, port in netlist.ports.items():
        if port["direction"] != "input" or name in ("clk_i", "rst_ni"):
            continue
        depths = [netlist.depth(("bit", bit)) for bit in port["bits"] if not is_constant(bit)]
        reached = [depth for depth in depths if depth is not None]
        rows.append((max(reached) if reached else -1, name, len(reached), len(depths)))
    rows.sort(reverse=True)
    report = BUILD_ROOT / "flop_outputs" / f"{block}_input_depth.txt"
    report.parent.mkdir(parents=True, exist_ok=True)
    lines = [f"{block}: cells from an input port to its first flop (word-level cells after proc, not gates)"]
    lines += [f"{depth:4d}  {name} ({reached} of {total} bits reach a flop)" if depth >= 0
              else f"   -  {name} (no bit reaches a flop)" for depth, name, reached, total in rows]
    report.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))


@pytest.mark.parametrize("block", BLOCKS)
def test_outputs_come_from_flops(block, tmp_path):
    netlist = elaborate(block, tmp_path)
    outputs = {name: port for name, port in netlist.ports.items() if port["direction"] == "output"}
    assert outputs, f"{block} has no output port in the netlist"

    faults, registered = [], set()
    for name, port in outputs.items():
        logic = defaultdict(list)
        for index, bit in enumerate(port["bits"]):
            kind, what = netlist.source(bit)
            if kind in ("flop", "constant"):
                continue
            if kind == "logic":
                logic[f"{netlist.cells[what]['type']} at {netlist.where(what)}", what].append(index)
            else:
                logic[f"{kind} {what or ''}".strip(), None].append(index)
        if not logic:
            registered.add(name)
        if (block, name) in UNREGISTERED:
            continue
        for (cause, cell), indices in logic.items():
            bits = f"[{bit_ranges(indices)}]" if len(port["bits"]) > 1 else ""
            message = f"{block}.{name}{bits} comes from {cause}"
            if cell is not None:
                fan_in, cells = netlist.fan_in(cell)
                message += f" ({cells} logic cell{'s' if cells > 1 else ''} back to {fan_in})"
            faults.append(message)

    for (listed, name), reason in UNREGISTERED.items():
        if listed != block:
            continue
        if name not in outputs:
            faults.append(f"{block}.{name} is listed as unregistered ({reason}) but is no output")
        elif name in registered:
            faults.append(f"{block}.{name} is listed as unregistered ({reason}) but is a flop output now")

    write_input_depths(netlist, block)
    assert not faults, "block outputs not driven by a flop:\n" + "\n".join(faults)


TRACE_CASES = """
module trace_cases (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic [3:0] data_i,
    output logic [4:0] buffered_o,
    output logic       logic_o,
    output logic       through_o,
    output logic [1:0] word_o,
    output logic [1:0] fixed_word_o
);
  logic [3:0] data_q;
  logic [1:0] words_q[4];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) data_q <= '0;
    else data_q <= data_i;
  end

  always_ff @(posedge clk_i) words_q[data_i[1:0]] <= data_i[3:2];

  assign buffered_o = {1'b0, ~data_q[3], data_q[2:0]};
  assign logic_o    = data_q[0] & data_q[1];
  assign through_o  = data_i[0];
  assign word_o     = words_q[data_q[1:0]];
  assign fixed_word_o = words_q[2];
endmodule
"""


def test_trace_tells_flops_from_logic(tmp_path):
    source = tmp_path / "trace_cases.sv"
    source.write_text(TRACE_CASES)
    netlist = elaborate("trace_cases", tmp_path, sources=str(source))
    kinds = {name: [netlist.source(bit)[0] for bit in port["bits"]]
             for name, port in netlist.ports.items() if port["direction"] == "output"}
    assert kinds == {
        "buffered_o": ["flop", "flop", "flop", "flop", "constant"],
        "logic_o": ["logic"],
        "through_o": ["input"],
        "word_o": ["logic", "logic"],
        "fixed_word_o": ["flop", "flop"],
    }
