#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."

: "${FLOW_HOME:?must point to the OpenROAD flow scripts}"
layout=${GPF_LAYOUT_DIR:-$PWD/build/pnr}
assembly=${GPF_ASSEMBLY_DIR:-$layout}
flat=${GPF_GLS_FLAT:-gates}
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
blocks=(gpf_puppi_cone gpf_had_linker gpf_em_linker gpf_pf_arbiter gpf_sorter gpf_regionizer gpf_regs)

# The flat part of gpf_top comes from the assembly's synthesized netlist. A
# mixed run takes it from the RTL through Yosys instead, for bring-up before
# the assembly has been synthesized, and never counts as the gate-level result.
case $flat in
  gates) build=gls name="gls" ;;
  rtl) build=gls_mixed name="gls MIXED (flat part of gpf_top from RTL)" ;;
  *)
    echo "gls FAILED: GPF_GLS_FLAT is '$flat', not gates or rtl" >&2
    exit 1
    ;;
esac
work=$PWD/build/$build
netlists=$work/netlist
rm -rf "$netlists"
mkdir -p "$netlists"

# A netlist is copied only after its synthesis step has finished, because a
# layout run writes 1_synth.odb after the netlist.
copy_netlist() {
  local results=$1/results/asap7/$2/base
  if [[ ! -f $results/1_2_yosys.v || ! $results/1_synth.odb -nt $results/1_2_yosys.v ]]; then
    echo "gls FAILED: no finished synthesis of $2 in $results, run make pnr BLOCK=$2" >&2
    exit 1
  fi
  cp "$results/1_2_yosys.v" "$netlists/$2.v"
}

# NETLISTS
for block in "${blocks[@]}"; do
  copy_netlist "$layout" "$block"
done
if [[ $flat == gates ]]; then
  copy_netlist "$assembly" gpf_top

  # A block or macro must reach the simulation as its own model, never as a stub
  for module in "${blocks[@]}" fakeregfile_64x64 fakeregfile_128x64; do
    if grep -q "^module $module\b" "$netlists/gpf_top.v"; then
      echo "gls FAILED: the assembly netlist defines $module itself" >&2
      exit 1
    fi
  done
else
  rtl=$(sed -e 's|//.*||' -e '/^+/d' rtl/gpf_syn.f | tr -s '\n' ' ')
  blackboxes=$(printf -- ' --blackboxed-module %s' "${blocks[@]}" fakeregfile_64x64 fakeregfile_128x64)
  yosys -m slang -q -l "$work/flat_rtl.log" -p "
    read_slang -D GPF_MACRO_RAM -D SYNTHESIS -I rtl/include --top gpf_top $blackboxes $rtl dv/models/*.sv
    hierarchy -top gpf_top
    proc
    opt_clean
    bwmuxmap
    write_verilog -noattr $netlists/gpf_top.v"

  # Slang hands the block instances their elaborated parameters, which the
  # block netlists do not have.
  perl -0pi -e 's/^  (gpf_\w+) #\(\n(?:    \..*\n)*  \)/  $1/mg' "$netlists/gpf_top.v"
fi
(cd "$netlists" && sha256sum ./*.v >SHA256SUMS)

# ELABORATION
# Icarus only warns on a port of the wrong width or an unknown port, so any
# warning fails here. The SEQ models give a "sorry" for their ifnone edge
# paths, which is harmless because specify blocks are not simulated.
sources=("$netlists"/*.v dv/models/*.sv "$cells"/asap7sc7p5t_*.v)
echo "== $name: netlists in $netlists"
if ! iverilog -g2012 -tnull -s gpf_top "${sources[@]}" >"$work/elab.log" 2>&1 ||
  grep -v 'sorry: ifnone with an edge-sensitive path' "$work/elab.log" | grep -q .; then
  grep -v 'sorry: ifnone' "$work/elab.log" | head -20 >&2
  echo "$name FAILED: Icarus elaboration gave errors or warnings (log: $work/elab.log)" >&2
  exit 1
fi

# SIMULATION
# The cell models hold user-defined primitives, which Verilator does not take
cd dv
status=0
PYTHONPATH=$PWD nice -n 5 python3 -m tests.top.gls_stream --build "$build" "$netlists"/*.v \
  "$cells"/asap7sc7p5t_*.v ||
  status=$?
if ((status)); then
  echo "$name FAILED (log: $work/run)" >&2
  exit "$status"
fi
echo "$name passed"
