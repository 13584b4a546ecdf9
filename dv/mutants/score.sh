#!/usr/bin/env bash
# =============================================================================
# score.sh : mutant results against the table and waivers
# =============================================================================
# Usage: score.sh RESULTS
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
results=$1
table="$root/dv/mutants/mutants.tsv"
waivers="$root/dv/mutants/waivers.txt"
rows=$(grep -c '^M' "$table")
[ -f "$results" ] || { echo "score.sh: no results in $results"; exit 1; }

# Waivers: at most two, each with its reason
waiver_count=0
bad_waivers=0
if [ -f "$waivers" ]; then
  while read -r id reason; do
    waiver_count=$((waiver_count + 1))
    if [ -z "$reason" ]; then
      echo "$id: waiver without a reason"
      bad_waivers=$((bad_waivers + 1))
    fi
  done < <(grep -v '^#' "$waivers" | grep -v '^\s*$')
fi
if [ "$waiver_count" -gt 2 ]; then
  echo "waivers.txt holds $waiver_count waivers, at most two are allowed"
  bad_waivers=$((bad_waivers + 1))
fi

waiver_of() {
  [ -f "$waivers" ] && grep "^$1 " "$waivers" | cut -d' ' -f2-
}

killed=0
survived=0
waived=0
broken=0
while read -r id verdict rest; do
  case "$verdict" in
    KILLED)
      killed=$((killed + 1))
      [ -n "$(waiver_of "$id")" ] && echo "$id KILLED, its waiver is no longer needed";;
    SURVIVED)
      reason=$(waiver_of "$id")
      if [ -n "$reason" ]; then
        waived=$((waived + 1))
        echo "$id SURVIVED $rest, waived: $reason"
      else
        survived=$((survived + 1))
        echo "$id SURVIVED $rest"
      fi;;
    LINE_GONE)
      broken=$((broken + 1))
      echo "$id LINE_GONE $rest: draw the row again";;
    *)
      # No build, no run, a wall-clock time-out or a missing tool is a fault
      # of the flow, never a kill
      broken=$((broken + 1))
      echo "$id $verdict $rest: flow fault, no verdict";;
  esac
done < <(sort "$results")

ran=$(grep -c '^M' "$results")
echo "mutants: $rows in the table, $ran run, $killed killed, $survived survived," \
  "$waived waived, $broken without a verdict"
[ "$rows" -gt 0 ] && [ "$ran" -eq "$rows" ] && [ "$survived" -eq 0 ] && [ "$broken" -eq 0 ] &&
  [ "$bad_waivers" -eq 0 ]
