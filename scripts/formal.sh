#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/.."

work=build/formal
jobs_max=${JOBS:-2}
mkdir -p "$work"
failed=()

# Every task must end in PASS, an undecided or failed proof is a failure
run_task() {
  local sby=$1 task=$2
  local name
  name=$(basename "$sby" .sby)_$task
  rm -f "$work/$name.result"
  if ! (cd formal && sby -f -d "../$work/$name" "$(basename "$sby")" "$task") >"$work/$name.log" 2>&1; then
    echo FAIL >"$work/$name.result"
    return
  fi
  if [[ $(cat "$work/$name/status" 2>/dev/null) != PASS* ]]; then
    echo FAIL >"$work/$name.result"
    return
  fi
  echo PASS >"$work/$name.result"
}

# A proof file without tasks would run nothing, so it fails
names=()
for sby in formal/*.sby; do
  tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^$/d;p}' "$sby")
  if [[ -z $tasks ]]; then
    echo "formal: $sby has no [tasks] section" >&2
    failed+=("$(basename "$sby" .sby)")
    continue
  fi
  for task in $tasks; do
    while (($(jobs -rp | wc -l) >= jobs_max)); do
      wait -n
    done
    echo "== formal $(basename "$sby" .sby)_$task"
    run_task "$sby" "$task" &
    names+=("$(basename "$sby" .sby)_$task")
  done
done
wait

# RESULTS
for name in "${names[@]}"; do
  if [[ $(cat "$work/$name.result" 2>/dev/null) == PASS ]]; then
    grep -E 'summary: Elapsed clock|DONE' "$work/$name.log"
  else
    tail -20 "$work/$name.log" >&2
    failed+=("$name")
  fi
done

if ((${#failed[@]})); then
  printf 'formal FAILED: %s\n' "${failed[@]}"
  exit 1
fi
echo "formal passed: every task proved (logs: $work)"
