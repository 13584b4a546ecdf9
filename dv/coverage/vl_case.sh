#!/usr/bin/env bash
# =============================================================================
# vl_case.sh : one unit test or top-level case under Verilator
# =============================================================================
# Usage: vl_case.sh unit|top NAME OUT_DIR SEED
set -u
kind=$1
name=$2
out=$3
seed=$4
root=${HRM_ROOT:?}

flags=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN
       --coverage-line --coverage-user --x-assign unique --x-initial unique
       -O1 -j 4 --top-module tb
       -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0")

if [ "$kind" = unit ]; then
  flist=(-f "$root/dv/unit/$name/files.f")
  defines=""
  plusargs=()
  # Unit tests start from X in the simulator, so from zero here
  init=0
else
  flist=(-f "$root/dv/tb/tb.f")
  args="$root/dv/tests/cases/$name.args"
  defines=$(grep '^+define' "$args" | sort | tr '\n' ' ')
  mapfile -t plusargs < <(grep -v '^+define' "$args" | grep -v '^\s*$')
  # Top-level cases start from a random state, as in the simulator,
  # except those that run from X there
  init=2
  grep -qx "$name" <(sed -e 's/#.*//' -e 's/[[:space:]]*$//' "$root/dv/tests/four_state.txt" 2>/dev/null) && init=0
fi

# One build per unit, and one per define set of the top level
key="${kind}_$( [ "$kind" = unit ] && echo "$name" || echo "$defines" | md5sum | cut -c1-8 )"
obj="$out/obj/$key"
mkdir -p "$obj" "$out/log" "$out/cov"

# A model is built again when a source it was made from has changed
stale() {
  [ -x "$obj/vtb" ] && [ -f "$obj/Vtb__ver.d" ] || return 0
  local dep
  for dep in $(sed -e 's/^[^:]*://' -e 's/\\$//' "$obj/Vtb__ver.d"); do
    [ "$dep" -nt "$obj/vtb" ] && return 0
  done
  return 1
}

(
  flock 9
  if stale; then
    # shellcheck disable=SC2086
    verilator "${flags[@]}" "${flist[@]}" $defines -Mdir "$obj" -o vtb > "$obj/build.log" 2>&1 ||
      { echo "build failed: see $obj/build.log"; exit 1; }
  fi
) 9> "$obj.lock" || { echo "exit 1" > "$out/log/${kind}_$name.log"; exit 1; }

log="$out/log/${kind}_$name.log"
"$obj/vtb" "${plusargs[@]}" +verilator+seed+"$seed" +verilator+rand+reset+"$init" \
  +verilator+coverage+file+"$out/cov/${kind}_$name.dat" > "$log" 2>&1
echo "exit $?" >> "$log"
