#!/bin/sh
# Equivalence of a netlist to its RTL
#
# Run from the project folder as
#   tools/equiv.sh RUN_DIR TOP FILES.f NETLIST STAGES_DIR WALL_S "NAME=VALUE.." LIB..
# The checker refuses inputs in its working folder and paths through symbolic
# links, so it runs in the real RUN_DIR with its inputs copied into RUN_DIR/in.
# Only its exit code 0 is a pass: 2 (no answer) can hide a real difference.
set -eu

if [ $# -lt 8 ]; then
  echo "equiv: usage: tools/equiv.sh RUN_DIR TOP FILES.f NETLIST STAGES_DIR WALL_S PARAMS LIB.." >&2
  exit 2
fi
run_dir=$1
top=$2
files=$3
netlist=$4
stages=$5
wall=$6
params=$7
shift 7

# Check the inputs
for input in "$files" "$netlist" "$@"; do
  if [ ! -s "$input" ]; then
    echo "equiv: FAIL, $input is missing or empty" >&2
    exit 1
  fi
done
if [ ! -d "$stages" ]; then
  echo "equiv: FAIL, the stages folder $stages is missing" >&2
  exit 1
fi

# Lay out the real run folder with its inputs one level below
rm -rf "$run_dir"
mkdir -p "$run_dir/in"
run_dir=$(realpath "$run_dir")
cp "$netlist" "$run_dir/in/net.v"
cp -r "$stages" "$run_dir/in/stages"

# Write the reference at the same parameters
param_args=""
for param in $params; do
  param_args="$param_args -G $param"
done
lib_args=""
lib_list=""
for lib in "$@"; do
  lib_args="$lib_args --lib $lib"
  lib_list="$lib_list${lib_list:+, }'$(realpath "$lib")'"
done
echo "equiv: writing the reference of $top ($params)"
# shellcheck disable=SC2086
gatesyn ref --top "$top" $param_args $lib_args --findings "$run_dir/in/findings.txt" \
  -o "$run_dir/in/ref.v" -f "$files" > "$run_dir/ref.log" 2>&1 || {
  tail -20 "$run_dir/ref.log"
  echo "equiv: FAIL, the reference was not written" >&2
  exit 1
}

# Job with the one clock and a wall budget
cat > "$run_dir/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: $wall
threads: ${EQUIV_THREADS:-2}
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

echo "equiv: proving $netlist against the RTL, at most $wall s"
status=0
(cd "$run_dir" && eqcheck --config job.yaml) > "$run_dir/run.log" 2>&1 || status=$?
tail -20 "$run_dir/run.log"
case $status in
  0) echo "equiv: PASS, $top netlist equals its RTL" ;;
  1) echo "equiv: FAIL, not equivalent (exit 1)" ;;
  2) echo "equiv: FAIL, no answer (exit 2)" ;;
  *) echo "equiv: FAIL, the check did not run (exit $status)" ;;
esac
[ "$status" -eq 0 ]
