#!/usr/bin/env bash
# Equivalence of a routed unit with its RTL

set -u

if [ $# -lt 3 ]; then
  echo "usage: equiv.sh UNIT NETLIST FOLDER [DEFINE...]"
  exit 4
fi
unit=$1
netlist=$2
folder=$3
shift 3
defines=("$@")

platform=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7
lib_dir=$platform/lib/NLDM
root=$(pwd)
budget=${EQUIV_BUDGET_S:-3600}
threads=${EQUIV_THREADS:-2}

libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/fakeregfile_128x64.lib"
)

rm -rf "$folder"
mkdir -p "$folder/design"

# Copy the netlist into a folder below the one that eqcheck runs in
cp "$netlist" "$folder/design/net.v"

# Write the reference from the RTL, with the macros as boxes
echo "equiv: $unit: writing the reference"
define_args=()
for name in "${defines[@]}"; do
  define_args+=("-D$name")
done
if ! gatesyn ref --top "$unit" "${define_args[@]}" --lib "$lib_dir/fakeregfile_128x64.lib" \
    --findings "$folder/findings.txt" -o "$folder/design/ref.v" \
    -F "$root/rtl/gob.f" "$root/rtl/common/gob_ram_tiled.sv" >"$folder/ref.log" 2>&1; then
  tail -20 "$folder/ref.log"
  echo "equiv: $unit: the reference was not written"
  exit 4
fi

# Let an x of the reference take any value where the RTL leaves bits open
golden_x=free
if grep -q -E '^(x|undriven|full_case|parallel_case)\b' "$folder/findings.txt"; then
  golden_x=dont_care
  echo "equiv: $unit: the reference leaves values open, so its x may take any value"
fi

# Take the synthesis stages as hints where they exist
hints=""
if [ -n "${EQUIV_STAGES:-}" ] && [ -d "$EQUIV_STAGES" ]; then
  cp -r "$EQUIV_STAGES" "$folder/design/stages"
  hints="hints: ['design/stages']"
fi

lib_list=$(printf "'%s', " "${libs[@]}")
cat >"$folder/job.yaml" <<JOB
input_paths:
  - ['design/ref.v', 'design/ref.v.boxes']
  - ['design/net.v', 'design/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
ignored_cells: ['TAPCELL_ASAP7_75t_R', 'FILLERxp5_ASAP7_75t_R', 'FILLER_ASAP7_75t_R', 'DECAPx1_ASAP7_75t_R', 'DECAPx2_ASAP7_75t_R', 'DECAPx4_ASAP7_75t_R', 'DECAPx6_ASAP7_75t_R', 'DECAPx10_ASAP7_75t_R']
$hints
budget_wall_s: $budget
threads: $threads
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

# Prove
echo "equiv: $unit: proving, wall budget ${budget} s"
(cd "$folder" && eqcheck --config job.yaml >run.log 2>&1)
status=$?
echo "$status" >"$folder/status"
tail -5 "$folder/run.log"
case $status in
  0) echo "equiv: $unit: equivalent" ;;
  1) echo "equiv: $unit: not equivalent" ;;
  2) echo "equiv: $unit: no answer within the budget" ;;
  *) echo "equiv: $unit: refused or not run (exit $status)" ;;
esac
exit $status
