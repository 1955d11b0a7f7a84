#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."
source scripts/common.sh

: "${FLOW_HOME:=/opt/orfs/flow}"
export FLOW_HOME GPF_TOP=${1:-gpf_top}
log=build/elab/$GPF_TOP.log

require_sources rtl/gpf_syn.f
mkdir -p build/elab

if ! yosys -q -l "$log" -c scripts/elab.tcl; then
  grep -E ': (error|warning): ' "$log" | head -40 >&2 || true
  echo "elab FAILED: latch, combinational loop, driver problem or elaboration error (log: $log)" >&2
  exit 1
fi
echo "elab passed: no latch, combinational loop, undriven or multiply driven net in $GPF_TOP (log: $log)"

# RESET CROSSINGS
if [[ $GPF_TOP != gpf_top ]]; then
  echo "elab: reset crossing check skipped, it needs TOP=gpf_top"
  exit 0
fi
log=build/elab/reset_crossing.log
if ! yosys -q -l "$log" -c scripts/reset_crossing.tcl; then
  sed -n '/flops cleared by rst_ni/,/^ERROR/p' "$log" | grep -v '^$' | tail -40 >&2
  echo "elab FAILED: a flop cleared by rst_ni at once, rst_ni itself or a memory lies within two flop stages of the exchange output group or a capture buffer, or a first-stage flop other than the expected single-bit enables samples rst_ni (log: $log)" >&2
  exit 1
fi
echo "elab passed: no flop cleared by rst_ni within two flop stages of the exchange output group or a capture buffer (log: $log)"
