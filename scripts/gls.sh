#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."

: "${FLOW_HOME:?must point to the OpenROAD flow scripts}"
netlist=$PWD/build/synth/results/asap7/gpf_top/base/1_2_yosys.v
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
if [[ ! -f $netlist ]]; then
  echo "gls FAILED: $netlist is missing, run make synth first" >&2
  exit 1
fi

# The cell models hold user-defined primitives, which Verilator does not take
cd dv
PYTHONPATH=$PWD python3 -m tests.top.gls_stream "$netlist" "$cells"/asap7sc7p5t_*.v
