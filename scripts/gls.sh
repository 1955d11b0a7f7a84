#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."
source scripts/common.sh

: "${FLOW_HOME:?must point to the OpenROAD flow scripts}"
flat=${GPF_GLS_FLAT:-gates}
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
if ! list=$(hard_blocks_of gpf_top) || [[ -z $list ]]; then
  echo "gls FAILED: no list of the blocks of gpf_top from syn/config.mk" >&2
  exit 1
fi
read -ra blocks <<<"$list"

# The flat part of gpf_top comes from the assembly's routed netlist. A mixed
# run takes it from the RTL through Yosys instead, for bring-up before the
# assembly has been routed, and never counts as the gate-level result.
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

# KEPT LAYOUTS
# Every routed netlist comes from syn/blocks and must have been made from the
# sources of this tree. All of them are checked before the run fails.
layouts=("${blocks[@]}")
if [[ $flat == gates ]]; then
  layouts+=(gpf_top)
fi
stale=()
for layout in "${layouts[@]}"; do
  if check_kept "$layout"; then
    gzip -dc "syn/blocks/$layout/$layout.v.gz" >"$netlists/$layout.v"
  else
    stale+=("$layout")
  fi
done
if ((${#stale[@]})); then
  echo "$name FAILED: no current routed netlist of ${stale[*]}" >&2
  exit 1
fi

# NETLISTS
if [[ $flat == gates ]]; then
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
