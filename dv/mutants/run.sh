#!/usr/bin/env bash
# =============================================================================
# run.sh : apply one mutant to a copy and run its test
# =============================================================================
# Usage: run.sh ID OUT_DIR   (reads the row of ID from mutants.tsv)
# Environment: MUTANT_TIMEOUT (wall-clock seconds for the test, default 900)
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
id=$1
out=$2
limit=${MUTANT_TIMEOUT:-900}
table="$root/dv/mutants/mutants.tsv"

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || { echo "$id NO_ROW"; exit 2; }
IFS=$'\t' read -r _ path line _ unit old new test <<< "$row"

for tool in python3 verilator timeout make; do
  command -v "$tool" > /dev/null || { echo "$id NO_TOOL $tool"; exit 2; }
done

copy="$out/$id"
rm -rf "$copy"
mkdir -p "$copy"
cp -r "$root/rtl" "$root/dv" "$root/tools" "$root/syn" "$root/pnr" "$root/formal" "$root/Makefile" "$copy/"

# The line is found by its old text (apply.py). A text that is gone or not
# unique leaves the row to be drawn again, which is neither a kill nor a survivor.
place=$(python3 "$root/dv/mutants/apply.py" "$id" "$copy" "$copy/$path.mutant")
[ -f "$copy/$path.mutant" ] && mv "$copy/$path.mutant" "$copy/$path"
[ -n "$place" ] || place="LINE_GONE no answer from the line search"
case "$place" in
  LINE_GONE*) echo "$id $place"; exit 0;;
esac

# A mutant that does not build is no kill. The lint reads the unit's RTL
# alone, without its testbench: the fault lies in the RTL, and the testbench
# of the acknowledgment unit took two minutes to lint where the unit takes
# seconds. The simulator's compile of the test is checked below as well.
grep -v '/dv/' "$copy/dv/unit/$unit/files.f" > "$copy/lint.f"
if ! HRM_ROOT="$copy" verilator --lint-only -Wno-fatal -Wno-lint -Wno-style \
     -f "$copy/lint.f" --top-module "hrm_$unit" > "$copy/build.log" 2>&1; then
  echo "$id NO_BUILD $place"
  exit 0
fi

# Only the testbench's own cycle watchdog kills a hung mutant. The wall-clock
# limit guards the flow, so a test cut off by it is no kill.
log="$copy/build/test/$test.log"
timeout -k 30 "$limit" make -C "$copy" -s BUILD=build "build/test/$test.log" > /dev/null 2>&1
status=$?
if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
  echo "$id TIMEOUT $place"
elif [ ! -f "$log" ] || ! grep -q '^exit ' "$log"; then
  echo "$id NO_RUN $place"
elif grep -qE '^[^ ]+:[0-9]+: error:' "$log"; then
  echo "$id NO_BUILD $place"
elif grep -q '^exit 0$' "$log" && grep -q 'TEST PASSED' "$log" && ! grep -q 'TEST FAILED' "$log"; then
  echo "$id SURVIVED $place"
else
  echo "$id KILLED $place"
fi
