#!/usr/bin/env bash
# =============================================================================
# vl_case.sh : Verilator models and runs for the coverage target
# =============================================================================
# Usage: vl_case.sh rules OUT_DIR CASE...
#        vl_case.sh build MODEL OUT_DIR
#        vl_case.sh run unit|top NAME OUT_DIR SEED
set -u
root=${HRM_ROOT:?}
cases=$root/dv/tests/cases
short=$root/dv/coverage/short.txt
known=$root/dv/coverage/known_failures.txt
test_only=$root/dv/coverage/test_only.txt

# Verilation runs on one thread. The C++ is compiled by a make of its own,
# which takes its jobs from the calling make's job server.
flags=(--main --exe --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN
       --coverage-line --coverage-user --x-assign unique --x-initial unique
       --verilate-jobs 1 --output-groups 0 --top-module tb)

# Each C++ file is compiled on its own (VM_PARALLEL_BUILDS). The acknowledgment
# unit test once joined its files into one unit of 263 MB, which ran the
# compiler out of memory.
common_make=(VM_PARALLEL_BUILDS=1)

# A top-level model is compiled at -O1, which ran the cases about ten times as
# fast as -O0 for twice the compile time. A unit model is compiled at -O0,
# because Verilator inlines every task call into the one function of a unit
# testbench's main process, and -O1 took over ten minutes on it.
top_make=(OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1)
unit_make=(OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1)

# Defines of a top-level case, less those that set a build parameter to
# its default
defines_of() {
  grep '^+define+' "$cases/$1.args" | sort |
    grep -vxF -f <(sed -n -e 's/^`define \(HRM_[A-Z_]*\) \(.*\)$/+define+\1=\2/p' \
                     "$root/dv/tb/hrm_tb_base_pkg.sv")
}

# Model of a top-level case: one per build, and one per other set of defines
model_of() {
  local name
  name=$(defines_of "$1" | sed -e 's/^+define+HRM_//' -e 's/^build_//I' |
         tr 'A-Z=\n' 'a-z- ' | sed -e 's/ *$//')
  echo "top_${name:-default}" | tr ' ' '_'
}

# Plusargs of a top-level case, with the shorter traffic of short.txt in
# place of the same plusargs of the case
plusargs_of() {
  local -a over=()
  local arg
  read -r -a over < <(awk -v c="$1" '$1 == c { $1 = ""; print }' "$short" 2>/dev/null)
  grep -v '^+define' "$cases/$1.args" | grep -v '^\s*$' | while read -r arg; do
    for o in "${over[@]}"; do
      [ "${arg%%=*}" = "${o%%=*}" ] && continue 2
    done
    echo "$arg"
  done
  printf '%s\n' "${over[@]}"
}

case $1 in

  # ---------------------------------------------------------------------------
  # Make rules
  # ---------------------------------------------------------------------------
  rules)
    out=$2
    mkdir -p "$out/obj"
    : > "$out/expected.txt"

    shift 2

    # Cases that fail under Verilator alone leave no coverage, because only
    # cases that pass are counted, so they run in make test only
    mapfile -t known_fail < <(sed -e 's/#.*//' "$known" 2>/dev/null | awk 'NF { print $1 }')
    is_known() {
      local k
      for k in "${known_fail[@]}"; do [ "$k" = "$1" ] && return 0; done
      return 1
    }

    # Cases left to make test for their run time
    mapfile -t only_test < <(sed -e 's/#.*//' "$test_only" 2>/dev/null | awk 'NF { print $1 }')
    is_test_only() {
      local k
      for k in "${only_test[@]}"; do [ "$k" = "$1" ] && return 0; done
      return 1
    }

    # Top-level cases in the order given, longest first. The sweep cases and
    # the cases with build parameters of their own stay in make test, since
    # each of their parameter sets would need a model.
    for name in "$@"; do
      if is_known "$name"; then
        echo "VL_KNOWN_CASES += top_$name"
        continue
      fi
      if is_test_only "$name"; then
        echo "VL_TEST_ONLY_CASES += $name"
        continue
      fi
      model=$(model_of "$name")
      if [[ $name == sweep_* ]]; then
        echo "VL_SWEEP_CASES += $name"
        continue
      fi
      case $model in
        top_large|top_small|top_default) ;;
        *) echo "VL_OWN_SET_CASES += $name"; continue;;
      esac
      defines_of "$name" > "$out/obj/$model.defines.new"
      if ! cmp -s "$out/obj/$model.defines.new" "$out/obj/$model.defines" 2>/dev/null; then
        mv "$out/obj/$model.defines.new" "$out/obj/$model.defines"
      else
        rm -f "$out/obj/$model.defines.new"
      fi
      echo "$out/log/top_$name.log: $out/obj/$model/vtb"
      echo "VL_TOP_LOGS += $out/log/top_$name.log"
      echo "top_$name" >> "$out/expected.txt"
    done
    for dir in "$root"/dv/unit/*/; do
      name=$(basename "$dir")
      if is_known "$name"; then
        echo "VL_KNOWN_CASES += unit_$name"
        continue
      fi
      echo "$out/log/unit_$name.log: $out/obj/unit_$name/vtb"
      echo "VL_UNIT_LOGS += $out/log/unit_$name.log"
      echo "unit_$name" >> "$out/expected.txt"
    done
    ;;

  # ---------------------------------------------------------------------------
  # Build a model unless it is newer than every source it was made from
  # ---------------------------------------------------------------------------
  build)
    model=$2
    out=$3
    obj=$out/obj/$model
    if [[ $model == unit_* ]]; then
      sources=(-f "$root/dv/unit/${model#unit_}/files.f")
      opt=("${unit_make[@]}")
    else
      mapfile -t defines < "$out/obj/$model.defines"
      sources=(-f "$root/dv/tb/tb.f" "${defines[@]}")
      opt=("${top_make[@]}")
    fi
    mkdir -p "$obj"

    # Built again when the command or a source it read has changed
    command="${flags[*]} ${sources[*]} ${opt[*]}"
    if [ -x "$obj/vtb" ] && [ -f "$obj/Vtb__ver.d" ] &&
       [ "$(cat "$obj/command" 2>/dev/null)" = "$command" ]; then
      stale=0
      for dep in $(sed -e 's/^[^:]*://' -e 's/\\$//' "$obj/Vtb__ver.d"); do
        [ "$dep" -nt "$obj/vtb" ] && { stale=1; break; }
      done
      [ "$stale" -eq 0 ] && exit 0
    fi
    echo "verilator $model"
    rm -f "$obj/vtb" "$obj/command"
    start=$(date +%s)

    # A failed build leaves no model, and every case of it fails its run
    if ! verilator "${flags[@]}" "${sources[@]}" -Mdir "$obj" -o vtb > "$obj/build.log" 2>&1; then
      echo "verilator $model: verilation failed, see $obj/build.log"
      exit 0
    fi
    verilated=$(date +%s)
    if ! make -C "$obj" -f Vtb.mk "${common_make[@]}" "${opt[@]}" vtb >> "$obj/build.log" 2>&1; then
      rm -f "$obj/vtb"
      echo "verilator $model: C++ compile failed, see $obj/build.log"
      exit 0
    fi
    echo "$command" > "$obj/command"
    end=$(date +%s)
    echo "$model $((verilated - start)) $((end - verilated))" > "$obj/build_time"
    echo "verilator $model: verilated in $((verilated - start)) s, compiled in $((end - verilated)) s"
    ;;

  # ---------------------------------------------------------------------------
  # Run one unit test or top-level case on its model
  # ---------------------------------------------------------------------------
  run)
    kind=$2
    name=$3
    out=$4
    seed=$5
    mkdir -p "$out/log" "$out/cov"
    log=$out/log/${kind}_$name.log
    cov=$out/cov/${kind}_$name.dat
    rm -f "$cov"
    if [ "$kind" = unit ]; then
      model=unit_$name
      plusargs=()
      # Unit tests start from X in the simulator, so from zero here
      init=0
    else
      model=$(model_of "$name")
      mapfile -t plusargs < <(plusargs_of "$name")
      # Top-level cases start from a random state, as in the simulator,
      # except those that run from X there
      init=2
      sed -e 's/#.*//' -e 's/[[:space:]]*$//' "$root/dv/tests/four_state.txt" |
        grep -qx "$name" && init=0
    fi
    if [ ! -x "$out/obj/$model/vtb" ]; then
      { echo "TEST FAILED: model $model was not built, see $out/obj/$model/build.log"; echo "exit 1"; } > "$log"
      echo "verilator $kind $name: no model"
      exit 0
    fi
    start=$(date +%s)
    { echo "model $model"; echo "plusargs ${plusargs[*]}"; } > "$log"
    "$out/obj/$model/vtb" "${plusargs[@]}" +verilator+seed+"$seed" +verilator+rand+reset+"$init" \
      +verilator+coverage+file+"$cov" >> "$log" 2>&1
    status=$?
    # A case that passed without writing its coverage fails
    if [ "$status" -eq 0 ] && [ ! -s "$cov" ]; then
      echo "TEST FAILED: no coverage file written"
      status=1
    fi >> "$log"
    echo "run time $(( $(date +%s) - start )) s" >> "$log"
    echo "exit $status" >> "$log"
    echo "verilator $kind $name: exit $status after $(( $(date +%s) - start )) s"
    ;;

  *)
    echo "usage: vl_case.sh rules|build|run ..." >&2
    exit 2
    ;;
esac
