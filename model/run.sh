#!/usr/bin/env bash
# ============================================================================
# run.sh : build and check one rumur model
# ============================================================================
#
# Usage: model/run.sh hrm_msg|hrm_pipe [CONST=VALUE ...]
# Environment: MODEL_BUILD_DIR (build folder), MODEL_TIMEOUT (seconds)

set -euo pipefail

name=${1:?usage: run.sh MODEL [CONST=VALUE ...]}
name=${name%.m}
shift
here=$(cd "$(dirname "$0")" && pwd)
src="$here/$name.m"
build=${MODEL_BUILD_DIR:-${TMPDIR:-/tmp}/hrm_model}
limit=${MODEL_TIMEOUT:-300}

# Tools
for tool in rumur cc timeout; do
  command -v "$tool" >/dev/null || { echo "run.sh: $tool not found" >&2; exit 2; }
done
[ -f "$src" ] || { echo "run.sh: no model $src" >&2; exit 2; }
mkdir -p "$build"

# Size overrides
tag=$name
cp "$src" "$build/$name.m"
for setting in "$@"; do
  key=${setting%%=*}
  value=${setting#*=}
  grep -qE "^  $key +: " "$build/$name.m" || { echo "run.sh: no constant $key" >&2; exit 2; }
  sed -i -E "s/^(  $key +: ).*;/\1$value;/" "$build/$name.m"
  tag="${tag}_$key$value"
done
[ "$tag" = "$name" ] || mv "$build/$name.m" "$build/$tag.m"

# Generate and compile
rumur --threads 1 --deadlock-detection stuck --output "$build/$tag.c" "$build/$tag.m"
cc -O2 -mcx16 -o "$build/$tag" "$build/$tag.c" -lpthread

# Check
status=0
start=$(date +%s)
timeout "$limit" "$build/$tag" > "$build/$tag.log" 2>&1 || status=$?
end=$(date +%s)

grep -E "states, .* rules fired" "$build/$tag.log" || true
echo "$tag: $((end - start)) s wall, log in $build/$tag.log"

if [ "$status" -eq 124 ]; then
  echo "$tag: FAIL, time-out after $limit s" >&2
  exit 1
fi
if [ "$status" -ne 0 ] || ! grep -q "No error found" "$build/$tag.log"; then
  grep -m1 -A2 "error trace" "$build/$tag.log" | tail -n 1 >&2 || true
  grep -E "not hit|violated" "$build/$tag.log" >&2 || true
  echo "$tag: FAIL" >&2
  exit 1
fi
echo "$tag: PASS"
