#!/usr/bin/env bash
# =============================================================================
# summarize.sh : pass and fail count over the test logs
# =============================================================================
# Usage: summarize.sh LOG_DIR [KNOWN_FAILURE ...]
set -u
log_dir=$1
shift
known=" $* "

passed=0
failed=0
known_failed=0

for log in "$log_dir"/*.log; do
  [ -e "$log" ] || { echo "no test logs in $log_dir"; exit 1; }
  name=$(basename "$log" .log)
  name=${name#unit_}
  name=${name#top_}

  # A test passes only on exit status 0 and its own closing line
  if grep -q '^exit 0$' "$log" && grep -q 'TEST PASSED' "$log" && ! grep -q 'TEST FAILED' "$log"; then
    passed=$((passed + 1))
    case "$known" in *" $name "*) echo "PASS  $name (listed as a known failure)";; *) echo "PASS  $name";; esac
  else
    reason=$(grep -m1 'TEST FAILED' "$log" | cut -c1-160)
    [ -n "$reason" ] || reason=$(grep -m1 -E 'Error|error|Assertion|FATAL|fatal' "$log" | cut -c1-160)
    case "$known" in
      *" $name "*)
        known_failed=$((known_failed + 1))
        echo "KNOWN $name: ${reason:-no closing line}";;
      *)
        failed=$((failed + 1))
        echo "FAIL  $name: ${reason:-no closing line}";;
    esac
  fi
done

echo "known failures: $known_failed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
