#!/bin/sh
# =============================================================================
# equiv.sh : eqcheck of one netlist against its RTL
# =============================================================================

# Arguments: output folder, top, file list, netlist, synthesis stages folder
# (or -), then NAME=VALUE parameters of the top. Exit 0 only on a proof.
set -u

if [ $# -lt 5 ]; then
  echo "usage: equiv.sh OUT_DIR TOP FILE_LIST NETLIST STAGES|- [NAME=VALUE ..]" >&2
  exit 2
fi

out_dir=$1
top=$2
file_list=$3
netlist=$4
stages=$5
shift 5

for tool in gatesyn eqcheck; do
  command -v "$tool" > /dev/null || { echo "equiv.sh: $tool not found" >&2; exit 2; }
done
[ -f "$netlist" ] || { echo "equiv.sh: no netlist $netlist" >&2; exit 2; }

# eqcheck refuses links in the path and inputs in its own folder
mkdir -p "$out_dir"
out_dir=$(cd "$out_dir" && pwd -P)
rm -rf "$out_dir/in" "$out_dir/result.json" "$out_dir/equiv.log"
mkdir -p "$out_dir/in"

lib_dir=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lib/NLDM
libs="$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
for macro in fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 fakeram7_2048x39 \
             fakeram7_256x256 fakeram7_256x32 fakeram7_128x64 fakeram7_64x256 fakeram7_64x28; do
  libs="$libs
$lib_dir/$macro.lib"
done

# -----------------------------------------------------------------------------
# Reference from the RTL, with the macros as library cells
# -----------------------------------------------------------------------------

lib_args=""
lib_list=""
for lib in $libs; do
  lib_args="$lib_args --lib $lib"
  lib_list="$lib_list${lib_list:+, }'$lib'"
done
param_args=""
for param in "$@"; do
  param_args="$param_args -G $param"
done

# shellcheck disable=SC2086
if ! gatesyn ref --top "$top" $lib_args -D HRM_RAM_MACROS $param_args -f "$file_list" \
     -o "$out_dir/in/ref.v" --findings "$out_dir/in/findings.txt" > "$out_dir/ref.log" 2>&1; then
  echo "equiv.sh: no reference, see $out_dir/ref.log" >&2
  exit 2
fi
[ -f "$out_dir/in/ref.v.boxes" ] || : > "$out_dir/in/ref.v.boxes"

# The routed netlist keeps its physical cells, which carry no logic
grep -v -E '^\s*(TAPCELL|FILLER|DECAP)[A-Za-z0-9_]*\s+\S+\s*\(\s*\)\s*;' "$netlist" > "$out_dir/in/net.v"

hints=""
if [ "$stages" != "-" ] && [ -d "$stages" ]; then
  cp -r "$stages" "$out_dir/in/stages"
  hints="hints: ['in/stages']"
fi

# Where the findings name unknown values, an x of the reference may be any value
golden_x=free
grep -q -E '^(x|undriven|full_case|parallel_case)' "$out_dir/in/findings.txt" 2>/dev/null && golden_x=dont_care

cat > "$out_dir/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk_i']
report_json: 'result.json'
budget_wall_s: ${EQUIV_WALL_S:-1800}
$hints
JOB

# -----------------------------------------------------------------------------
# Proof
# -----------------------------------------------------------------------------

cd "$out_dir" || exit 2
eqcheck --config job.yaml > equiv.log 2>&1
status=$?
case $status in
  0) verdict=equivalent ;;
  1) verdict="NOT EQUIVALENT" ;;
  2) verdict="no answer" ;;
  *) verdict="not run (exit $status)" ;;
esac
echo "$verdict" > verdict.txt
echo "$top: $verdict"
exit $status
