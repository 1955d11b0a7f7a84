#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."
source scripts/common.sh

unit=${1:-}
step=${GPF_PNR_STEP:-flow}
fail() {
  echo "pnr FAILED: $*" >&2
  exit 1
}
if [[ -z $unit ]]; then
  fail "no unit given, run make pnr BLOCK=<unit>"
fi
if [[ $unit == gpf_top ]]; then
  fail "gpf_top is laid out unit by unit (make pnr BLOCK=<unit>), there is no assembled layout." \
    "make synth synthesizes and times the whole instance"
fi
if [[ ! -f rtl/$unit.sv ]]; then
  fail "no unit $unit (rtl/$unit.sv)"
fi
if [[ $step != flow && $step != report ]]; then
  fail "GPF_PNR_STEP is '$step', not flow or report"
fi
: "${FLOW_HOME:?must point to the OpenROAD flow scripts}"
work=${GPF_PNR_DIR:-pnr_$unit}
if [[ $work != /* ]]; then
  work=$PWD/build/$work
fi
export TMPDIR=/tmp NUM_CORES=${NUM_CORES:-3}

flow=(make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk"
  WORK_HOME="$work" FLOW_VARIANT=base BLOCK="$unit" DESIGN_NAME="$unit" DESIGN_NICKNAME="$unit")
flow_var() {
  "${flow[@]}" "print-$1" | sed -n "s|^$1: ||p"
}
results=$work/results/asap7/$unit/base

# The git revision, whether the tree had uncommitted changes, and each flow
# variable that the run changed, from the make command line or, for the ?=
# defaults of config.mk, from the environment
record() {
  local status word words=() overrides=()
  status=$(git status --porcelain) || fail "git cannot read the state of the tree"
  # make passes its command-line variables on after " -- " in MAKEFLAGS, with
  # blanks escaped by a backslash, which read takes as part of the word
  if [[ ${MAKEFLAGS:-} == *' -- '* ]]; then
    # shellcheck disable=SC2162
    read -a words <<<"${MAKEFLAGS#* -- }"
  fi
  for word in "${words[@]}"; do
    [[ $word == BLOCK=* || $word == NUM_CORES=* || $word == GPF_* ]] || overrides+=("make $word")
  done
  for word in CORE_UTILIZATION PLACE_DENSITY; do
    [[ -z ${!word+set} || " ${overrides[*]} " == *" make $word="* ]] ||
      overrides+=("environment $word=${!word}")
  done
  echo "revision $(git rev-parse HEAD)"
  echo "modified $([[ -n $status ]] && echo yes || echo no)"
  if ((${#overrides[@]})); then
    printf 'override %s\n' "${overrides[@]}"
  else
    echo "overrides none"
  fi
}

if [[ $step == flow ]]; then
  require_sources rtl/gpf_syn.f
  # The flow reruns a step only when a source changed, so results of an
  # earlier configuration would be mixed in. They go first.
  rm -rf "$results" "$work"/{logs,reports,objects}/asap7/"$unit" "$work"/{sta,paths}_"$unit"_* \
    "$work"/{source,timing}_"$unit".txt
  mkdir -p "$work"
  record >"$work/source_$unit.txt"
  log=$work/flow_$unit.log
  echo "== $unit: OpenROAD flow to detailed route and extraction (log: $log)"
  if ! "${flow[@]}" "$work/logs/asap7/$unit/base/6_report.log" >"$log" 2>&1; then
    tail -30 "$log" >&2
    fail "the flow stopped (log: $log)"
  fi
elif [[ ! -f $results/6_final.spef ]]; then
  fail "$results/6_final.spef is missing, $work holds no routed layout of $unit"
fi

# TIMING with the extracted parasitics at each corner
record >"$work/timing_$unit.txt"
for corner in WC BC; do
  check=$([[ $corner == WC ]] && echo max || echo min)
  echo "== $unit: OpenSTA at $corner (log: $work/sta_${unit}_$corner.log)"
  GPF_TOP=$unit GPF_CORNER=$corner GPF_CHECK=$check GPF_NETLIST=$results/6_final.v \
    GPF_SPEF=$results/6_final.spef GPF_LIBS="$(flow_var "${corner}_LIB_FILES")" \
    GPF_PATHS="$work/paths_${unit}_${corner}_$check.rpt" \
    sta -no_init -no_splash -exit scripts/sta.tcl >"$work/sta_${unit}_$corner.log" 2>&1 || true
done
scripts/pnr_report.py "$work" "$unit"
