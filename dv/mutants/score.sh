#!/usr/bin/env bash
# =============================================================================
# score.sh : mutant results against the table and waivers
# =============================================================================
# Usage: score.sh RESULTS
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
results=$1
waivers="$root/dv/mutants/waivers.txt"
rows=$(grep -c '^M' "$root/dv/mutants/mutants.tsv")

killed=0
open=0
waived=0
while read -r id verdict; do
  case "$verdict" in
    KILLED) killed=$((killed + 1));;
    SURVIVED|TIMEOUT)
      if [ -f "$waivers" ] && grep -q "^$id " "$waivers"; then
        waived=$((waived + 1))
        echo "$id $verdict, waived: $(grep "^$id " "$waivers" | cut -d' ' -f2-)"
      else
        open=$((open + 1))
        echo "$id $verdict"
      fi;;
    *)
      open=$((open + 1))
      echo "$id $verdict: take the row out of the table";;
  esac
done < <(sort "$results")

ran=$(wc -l < "$results")
echo "mutants: $rows in the table, $ran run, $killed killed, $waived waived, $open open"
[ "$rows" -gt 0 ] && [ "$ran" -eq "$rows" ] && [ "$open" -eq 0 ] && [ "$waived" -le 2 ]
