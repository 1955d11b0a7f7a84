#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."
source scripts/common.sh

: "${FLOW_HOME:?must point to the OpenROAD flow scripts}"
block=${1:?usage: scripts/pnr.sh <block> [flow variable=value ...]}
shift
work=$PWD/build/${GPF_PNR_DIR:-pnr}
export TMPDIR=/tmp NUM_CORES=${NUM_CORES:-3}

require_sources rtl/gpf_syn.f
mkdir -p "$work"

flow=(make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk"
  WORK_HOME="$work" FLOW_VARIANT=base BLOCK="$block" DESIGN_NAME="$block"
  DESIGN_NICKNAME="$block" "$@")
flow_var() {
  "${flow[@]}" "print-$1" | sed -n "s|^$1: ||p"
}
logs=$(flow_var LOG_DIR)
results=$(flow_var RESULTS_DIR)

# ABSTRACTS OF THE HARD BLOCKS
for abstract in $(flow_var ADDITIONAL_LEFS) $(flow_var WC_LIB_FILES) $(flow_var BC_LIB_FILES); do
  if [[ ! -f $abstract ]]; then
    echo "pnr FAILED: $abstract is missing, run make pnr on that block first" >&2
    exit 1
  fi
done

# SOURCE OF EACH ABSTRACT
# An early abstract leaves a note of its stage, a routed one leaves none.
hard_blocks=$(flow_var GPF_HARD_BLOCKS)
sources=
for hard_block in $hard_blocks; do
  stage=6_final
  if [[ -f $work/abstract/$hard_block.stage ]]; then
    stage=$(<"$work/abstract/$hard_block.stage")
  fi
  echo "== abstract of $hard_block from $stage"
  sources+="$hard_block $stage"$'\n'
done
if [[ -n $hard_blocks ]]; then
  printf '%s' "$sources" >"$work/abstracts_$block.txt"
fi

# EARLY ABSTRACT
# With GPF_ABSTRACT_STAGE set (3_place, 4_cts or 5_1_grt) the block is not laid
# out. Its abstract is written from that stage of a layout in the work home
# GPF_ABSTRACT_FROM (default our own), which is only read. The models come from
# one OpenROAD run per corner, because the flow's BC model carries WC delays.
if [[ -n ${GPF_ABSTRACT_STAGE:-} ]]; then
  if [[ -n $hard_blocks ]]; then
    echo "pnr FAILED: $block has no abstract, it is the assembly" >&2
    exit 1
  fi
  stage=$GPF_ABSTRACT_STAGE
  from=${GPF_ABSTRACT_FROM:-$work}/${results#"$work"/}
  for file in "$from/$stage.odb" "$from/$stage.sdc"; do
    if [[ ! -f $file ]]; then
      echo "pnr FAILED: $file is missing, the layout of $block has not reached $stage" >&2
      exit 1
    fi
  done
  mkdir -p "$results" "$work/abstract"
  if [[ $(realpath "$from") != $(realpath "$results") ]]; then
    cp -p "$from/$stage.odb" "$from/$stage.sdc" "$results/"
  fi
  for corner in WC BC; do
    log=$work/abstract_${block}_$corner.log
    echo "== $block: abstract from $stage at $corner (log: $log)"
    if ! "${flow[@]}" CORNERS= CORNER=$corner ABSTRACT_SOURCE=$stage do-generate_abstract >"$log" 2>&1; then
      tail -30 "$log" >&2
      echo "pnr FAILED writing the abstract (log: $log)" >&2
      exit 1
    fi
    mv "$results/${block}_typ.lib" "$work/abstract/${block}_$corner.lib"
  done
  echo "$stage" >"$work/abstract/${block}.stage"
  exit 0
fi

# LAYOUT TO DETAILED ROUTE AND EXTRACTION
log=$work/flow_$block.log
echo "== $block: OpenROAD flow to detailed route (log: $log)"
if ! "${flow[@]}" "$logs/6_report.log" >"$log" 2>&1; then
  tail -30 "$log" >&2
  echo "pnr FAILED in the flow (log: $log)" >&2
  exit 1
fi

# ABSTRACT LEF
# The flow writes a timing model per scene too, but its BC model came out with
# the WC delays, so OpenSTA writes each model below from its own corner alone.
# The assembly has no parent and gets no abstract.
if [[ -z $hard_blocks ]] && ! "${flow[@]}" do-generate_abstract >"$work/abstract_$block.log" 2>&1; then
  tail -30 "$work/abstract_$block.log" >&2
  echo "pnr FAILED writing the abstract (log: $work/abstract_$block.log)" >&2
  exit 1
fi

# TIMING WITH EXTRACTED PARASITICS AND THE MODEL OF EACH CORNER
mkdir -p "$work/abstract"
time_corner() {
  local corner=$1 check=$2 model=()
  if [[ -z $hard_blocks ]]; then
    model=(GPF_MODEL="$work/abstract/${block}_$corner.lib")
  fi
  env GPF_TOP=$block GPF_CORNER=$corner GPF_CHECK=$check GPF_NETLIST=$results/6_final.v \
    GPF_SPEF=$results/6_final.spef GPF_LIBS="$(flow_var "${corner}_LIB_FILES")" \
    "${model[@]}" \
    GPF_PATHS="$work/paths_${block}_${corner}_$check.rpt" \
    sta -no_init -no_splash -exit scripts/sta.tcl >"$work/sta_${block}_$corner.log" 2>&1 || true
}
time_corner WC max
time_corner BC min
rm -f "$work/abstract/$block.stage"

# FIGURES
scripts/pnr_report.py "$work" "$block"
