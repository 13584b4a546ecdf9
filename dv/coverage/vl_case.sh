#!/usr/bin/env bash
# =============================================================================
# vl_case.sh : Verilator models and runs for the coverage target
# =============================================================================
# Usage: vl_case.sh rules OUT_DIR
#        vl_case.sh build MODEL OUT_DIR
#        vl_case.sh run unit|top NAME OUT_DIR SEED
set -u
root=${HRM_ROOT:?}
cases=$root/dv/tests/cases

# Verilator joins its .cpp files into as many units as there are build jobs,
# and the acknowledgment unit test made one unit of 263 MB, whose compiler
# ran out of memory. --output-groups 0 keeps each file a unit of its own.
flags=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN
       --coverage-line --coverage-user --x-assign unique --x-initial unique
       --output-groups 0 --top-module tb -j "${VL_BUILD_JOBS:-1}")

# The C++ of a top-level model is compiled at -O1, which ran the cases about
# ten times as fast as -O0 for twice the build time. A unit model is compiled
# at -O0. Verilator inlines every task call into the main process of a unit
# testbench, and -O1 took over ten minutes on that one function.
top_make=(-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1")
unit_make=(-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1")

# Defines of a top-level case, less those that set a build parameter to
# its default
defines_of() {
  grep '^+define+' "$cases/$1.args" | sort |
    grep -vxF -f <(sed -n -e 's/^`define \(HRM_[A-Z_]*\) \(.*\)$/+define+\1=\2/p' \
                     "$root/dv/tb/hrm_tb_base_pkg.sv")
}

# Model of a top-level case, named after its defines ("top" without any)
model_of() {
  local name
  name=$(defines_of "$1" | sed -e 's/^+define+HRM_//' | tr 'A-Z=\n' 'a-z- ' | sed -e 's/ *$//')
  echo "top${name:+_${name// /_}}"
}

case $1 in

  # ---------------------------------------------------------------------------
  # Make rules: one model per unit testbench and per define set
  # ---------------------------------------------------------------------------
  rules)
    out=$2
    mkdir -p "$out/obj"
    for dir in "$root"/dv/unit/*/; do
      name=$(basename "$dir")
      echo "$out/log/unit_$name.log: $out/obj/unit_$name/vtb"
    done

    # Measurement cases first, since they run longest
    for args in $(ls "$cases"/perf_*.args; ls "$cases"/*.args | grep -v '/perf_'); do
      name=$(basename "$args" .args)
      model=$(model_of "$name")
      defines_of "$name" > "$out/obj/$model.defines.new"
      if ! cmp -s "$out/obj/$model.defines.new" "$out/obj/$model.defines" 2>/dev/null; then
        mv "$out/obj/$model.defines.new" "$out/obj/$model.defines"
      else
        rm -f "$out/obj/$model.defines.new"
      fi
      echo "$out/log/top_$name.log: $out/obj/$model/vtb"
      echo "VL_TOP_LOGS += $out/log/top_$name.log"
    done
    for dir in "$root"/dv/unit/*/; do
      echo "VL_UNIT_LOGS += $out/log/unit_$(basename "$dir").log"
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
      sources=(-f "$root/dv/unit/${model#unit_}/files.f" "${unit_make[@]}")
    else
      mapfile -t defines < "$out/obj/$model.defines"
      sources=(-f "$root/dv/tb/tb.f" "${defines[@]}" "${top_make[@]}")
    fi
    mkdir -p "$obj"

    # Built again when the command or a source it read has changed
    command="${flags[*]} ${sources[*]}"
    if [ -x "$obj/vtb" ] && [ -f "$obj/Vtb__ver.d" ] &&
       [ "$(cat "$obj/command" 2>/dev/null)" = "$command" ]; then
      stale=0
      for dep in $(sed -e 's/^[^:]*://' -e 's/\\$//' "$obj/Vtb__ver.d"); do
        [ "$dep" -nt "$obj/vtb" ] && { stale=1; break; }
      done
      [ "$stale" -eq 0 ] && exit 0
    fi
    echo "verilator $model"
    rm -f "$obj/vtb"
    start=$(date +%s)
    # A failed build leaves no model, and every case of it fails its run
    if ! verilator "${flags[@]}" "${sources[@]}" -Mdir "$obj" -o vtb > "$obj/build.log" 2>&1; then
      rm -f "$obj/vtb"
      echo "verilator $model: build failed, see $obj/build.log"
      exit 0
    fi
    echo "$command" > "$obj/command"
    echo "verilator $model: built in $(( $(date +%s) - start )) s"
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
      mapfile -t plusargs < <(grep -v '^+define' "$cases/$name.args" | grep -v '^\s*$')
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
    "$out/obj/$model/vtb" "${plusargs[@]}" +verilator+seed+"$seed" +verilator+rand+reset+"$init" \
      +verilator+coverage+file+"$cov" > "$log" 2>&1
    status=$?
    echo "run time $(( $(date +%s) - start )) s" >> "$log"
    echo "exit $status" >> "$log"
    echo "verilator $kind $name: exit $status after $(( $(date +%s) - start )) s"
    ;;

  *)
    echo "usage: vl_case.sh rules|build|run ..." >&2
    exit 2
    ;;
esac
