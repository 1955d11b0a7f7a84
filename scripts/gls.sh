#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."

: "${FLOW_HOME:?must point to the OpenROAD flow scripts}"
netlist=$PWD/build/synth/results/asap7/gpf_top/base/1_2_yosys.v
cells=("$FLOW_HOME"/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v)
work=$PWD/build/gls
if [[ ! -f $netlist ]]; then
  echo "gls FAILED: $netlist is missing, run make synth first" >&2
  exit 1
fi
if [[ ! -f ${cells[0]} ]]; then
  echo "gls FAILED: no ASAP7 cell models in $FLOW_HOME/platforms/asap7/verilog/stdcell" >&2
  exit 1
fi
# The register files must come from their models in dv/models, never a stub
for macro in fakeregfile_64x64 fakeregfile_128x64; do
  if grep -q "^module $macro\b" "$netlist"; then
    echo "gls FAILED: the netlist defines $macro itself" >&2
    exit 1
  fi
done

# ELABORATION
# Icarus only warns on a port of the wrong width or an unknown port, so any
# warning fails. The cell models give a "sorry" for their ifnone edge paths,
# which is harmless because specify blocks are not simulated.
mkdir -p "$work"
if ! iverilog -g2012 -tnull -s gpf_top "$netlist" dv/models/*.sv "${cells[@]}" >"$work/elab.log" 2>&1 ||
  grep -v 'sorry: ifnone with an edge-sensitive path' "$work/elab.log" | grep -q .; then
  grep -v 'sorry: ifnone' "$work/elab.log" | head -20 >&2
  echo "gls FAILED: Icarus elaboration gave errors or warnings (log: $work/elab.log)" >&2
  exit 1
fi

# SIMULATION
# The cell models hold user-defined primitives, which Verilator does not take
echo "== gls: $netlist"
cd dv
if ! PYTHONPATH=$PWD python3 -m tests.top.gls_stream --build gls "$netlist" "${cells[@]}"; then
  echo "gls FAILED (log above, run folder: $work/run)" >&2
  exit 1
fi
echo "gls passed: stream test and reset check on the synthesized netlist of gpf_top"
