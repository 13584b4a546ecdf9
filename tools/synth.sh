#!/bin/sh
# =============================================================================
# synth.sh : gatesyn run of one block and its summary line
# =============================================================================

# Arguments: output folder, block name, top, file list, constraints, then
# NAME=VALUE parameters of the top
set -u

if [ $# -lt 5 ]; then
  echo "usage: synth.sh OUT_DIR NAME TOP FILE_LIST SDC [NAME=VALUE ..]" >&2
  exit 2
fi

out_dir=$1
name=$2
top=$3
file_list=$4
sdc=$5
shift 5

tools_dir=$(cd "$(dirname "$0")" && pwd)
gatesyn=${SYNTH:-gatesyn}

mkdir -p "$out_dir"
for result in summary.txt paths.txt netlist.v results.txt estimate.txt memories.txt cells.txt; do
  rm -f "$out_dir/$result"
done

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------

start=$(date +%s)
"$gatesyn" "$tools_dir/synth.tcl" "$out_dir" "$top" "$file_list" "$sdc" "$@" \
  > "$out_dir/synth.log" 2>&1
status=$?
seconds=$(( $(date +%s) - start ))

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

# FLOW-040 gives cells, registers, area and the worst slack by the estimate
# of the layout; the estimate report of the top gives the worst paths
flow040=$(grep -m1 '\[FLOW-040\]' "$out_dir/synth.log")
cells=$(echo "$flow040" | sed -n 's/.*\] \([0-9]*\) cells.*/\1/p')
registers=$(echo "$flow040" | sed -n 's/.* \([0-9]*\) of them registers.*/\1/p')
area=$(echo "$flow040" | sed -n 's/.*, area \([0-9.]*\);.*/\1/p')
slack=$(echo "$flow040" | sed -n \
  -e 's/.* is met with \([0-9.]*\) ps to spare.*/\1/p' \
  -e 's/.* is missed by \([0-9.]*\) ps.*/-\1/p')
misses=$(echo "$flow040" | sed -n 's/.* is missed by [0-9.]* ps, at \(.*\), by an estimate.*/\1/p')
macros=0
if [ -f "$out_dir/cells.txt" ]; then
  macros=$(awk '$3 ~ /^fake/ { n += $1 } END { print n + 0 }' "$out_dir/cells.txt")
fi

if [ -f "$out_dir/estimate.txt" ]; then
  awk '
    /^Module / { module++ }
    module == 1 && /^Path from / {
      if (path != "") print path, levels
      from = $3; to = $5; sub(/:$/, "", to)
      slack = $NF
      path = sprintf("%10.1f  %s -> %s", slack, from, to)
      levels = -1
      next
    }
    module == 1 && path != "" && /^ +[0-9.]+ +[0-9.]+ +[0-9.]+ +[0-9]+ / { levels++ }
    END { if (path != "") print path, levels }
  ' "$out_dir/estimate.txt" | sort -n -k1,1 | awk '{ printf "%10.1f  %3d  %s %s %s\n", $1, $NF, $2, $3, $4 }' \
    > "$out_dir/paths.txt"
fi

if [ $status -ne 0 ] || [ -z "$slack" ]; then
  reason=$(grep -m1 '^ERROR' "$out_dir/synth.log" | sed -e 's/^ERROR: //' -e 's#/[^ :]*/##' | cut -c1-110)
  printf '%-16s %-16s failed: %s\n' "$name" "$top" "${reason:-exit $status}" > "$out_dir/summary.txt"
  cat "$out_dir/summary.txt"
  exit 1
fi

worst=$(head -n 1 "$out_dir/paths.txt" 2>/dev/null | awk '{ print $3, $4, $5, "(" $2 " levels)" }')
if [ -n "$misses" ]; then
  slack="$slack ($misses)"
fi
printf '%-16s %-16s %9s %9s %6s %10s %6ss  %-8s  %s\n' \
  "$name" "$top" "$cells" "$registers" "$macros" "$area" "$seconds" "$slack" "$worst" \
  > "$out_dir/summary.txt"
cat "$out_dir/summary.txt"
