#!/usr/bin/env bash
# =============================================================================
# run.sh : apply one mutant to a copy and run its test
# =============================================================================
# Usage: run.sh ID OUT_DIR   (reads the row of ID from mutants.tsv)
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
id=$1
out=$2
table="$root/dv/mutants/mutants.tsv"

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || { echo "$id: no such row"; exit 2; }
IFS=$'\t' read -r _ path line _ unit old new test <<< "$row"

copy="$out/$id"
rm -rf "$copy"
mkdir -p "$copy"
cp -r "$root/rtl" "$root/dv" "$root/tools" "$root/syn" "$root/formal" "$root/Makefile" "$copy/"

# Apply on the drawn line only, and only where the old text is still there
python3 - "$copy/$path" "$line" "$old" "$new" <<'PY' || { echo "$id LINE_GONE"; exit 0; }
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
text = lines[line - 1]
if old not in text:
    sys.exit(1)
lines[line - 1] = text.replace(old, new, 1)
open(path, "w").write("\n".join(lines))
PY

# A mutant that does not build is no kill
if ! HRM_ROOT="$copy" verilator --lint-only -Wno-fatal -Wno-lint -Wno-style \
     -f "$copy/dv/unit/$unit/files.f" --top-module tb > "$copy/build.log" 2>&1; then
  echo "$id NO_BUILD"
  exit 0
fi

log="$copy/build/test/$test.log"
timeout 900 make -C "$copy" -s BUILD=build "build/test/$test.log" > /dev/null 2>&1
status=$?
if [ "$status" -eq 124 ]; then
  echo "$id TIMEOUT"
elif [ ! -f "$log" ] || ! grep -q '^exit ' "$log"; then
  echo "$id NO_RUN"
elif grep -q '^exit 0$' "$log" && grep -q 'TEST PASSED' "$log" && ! grep -q 'TEST FAILED' "$log"; then
  echo "$id SURVIVED"
else
  echo "$id KILLED"
fi
