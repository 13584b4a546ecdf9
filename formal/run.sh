#!/usr/bin/env bash
# ============================================================================
# run.sh : run the SymbiYosys proofs and tabulate the results
# ============================================================================
#
# Usage: formal/run.sh [JOB ...]
#        formal/run.sh --list       (every job, one a line)
#        formal/run.sh --summary    (results of the last runs, without running)
# Environment: FORMAL_BUILD_DIR (build folder), FORMAL_JOBS (proofs at a time
# when several are given, each smtbmc proof runs its base case and induction
# side by side; make formal runs one proof a job instead),
# FORMAL_TIMEOUT (seconds per proof)

set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
build=${FORMAL_BUILD_DIR:-${TMPDIR:-/tmp}/hrm_formal}
parallel=${FORMAL_JOBS:-1}
limit=${FORMAL_TIMEOUT:-600}

# Proofs: job file and task, longest first by their run times
all_jobs=(
  hrm_fv_free:
  hrm_fv_ack:fair
  hrm_fv_class:bmc
  hrm_fv_ctx:bmc
  hrm_fv_ack:reach
  hrm_fv_window:win64
  hrm_fv_ack:prove
  hrm_fv_order:prove
  hrm_fv_lock:prove
  hrm_fv_ctx:reach
  hrm_fv_order:reach
  hrm_fv_class:reach
  hrm_fv_window:win8
  hrm_fv_window:reach8
  hrm_fv_lock:reach
)
mode=run
case ${1:-} in
  --list) printf '%s\n' "${all_jobs[@]}"; exit 0;;
  --summary) mode=summary; shift;;
esac
jobs=("${@:-${all_jobs[@]}}")

for tool in sby yosys timeout; do
  command -v "$tool" >/dev/null || { echo "run.sh: $tool not found" >&2; exit 2; }
done
mkdir -p "$build"

# One proof: status line into its own result file
run_one() {
  local job=$1 file=${1%%:*} task=${1#*:}
  local name=$file${task:+_$task}
  local start end status
  start=$(date +%s)
  (cd "$here" && timeout "$limit" sby -f -d "$build/$name" "$file.sby" $task) \
    > "$build/$name.log" 2>&1
  end=$(date +%s)
  status=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$build/$name.log" | tail -n 1)
  [ -n "$status" ] || status=TIMEOUT
  printf '%-24s %-8s %5d s\n' "$name" "$status" $((end - start)) > "$build/$name.result"
}
export -f run_one
export here build limit

# Results of an earlier run never stand in for this one
if [ "$mode" = run ]; then
  for job in "${jobs[@]}"; do
    file=${job%%:*}
    task=${job#*:}
    rm -f "$build/$file${task:+_$task}.result"
  done
  printf '%s\n' "${jobs[@]}" | xargs -P "$parallel" -I{} bash -c 'run_one {}'
fi

# Summary; anything but PASS fails the run
fail=0
echo "proof                    status    time"
for job in "${jobs[@]}"; do
  file=${job%%:*}
  task=${job#*:}
  name=$file${task:+_$task}
  if [ -f "$build/$name.result" ]; then
    cat "$build/$name.result"
    grep -q ' PASS ' "$build/$name.result" || fail=1
  else
    printf '%-24s %-8s\n' "$name" MISSING
    fail=1
  fi
done
exit $fail
