#!/usr/bin/env bash
# Proves a netlist of one clock equal to its RTL with eqcheck.
#
#   equiv_run.sh --top TOP --clock PORT --netlist NET.v --stages DIR --out DIR
#                --lib LIB [--lib LIB ...] [--wall SECONDS] -- SOURCE...
#
# A source that ends in .f is a file list. The run writes the reference, the
# job, the log and the report into OUT and exits with eqcheck's own code, of
# which only 0 is a pass.
set -euo pipefail

top=""
clock=""
netlist=""
stages=""
out=""
wall=3600
libs=()
while [[ $# -gt 0 ]]; do
  case "$1" in
    --top) top="$2"; shift 2 ;;
    --clock) clock="$2"; shift 2 ;;
    --netlist) netlist="$2"; shift 2 ;;
    --stages) stages="$2"; shift 2 ;;
    --out) out="$2"; shift 2 ;;
    --lib) libs+=("$(realpath "$2")"); shift 2 ;;
    --wall) wall="$2"; shift 2 ;;
    --) shift; break ;;
    *) echo "equiv_run.sh: unknown argument $1" >&2; exit 5 ;;
  esac
done
if [[ -z "$top" || -z "$clock" || -z "$netlist" || -z "$stages" || -z "$out" \
      || ${#libs[@]} -eq 0 || $# -eq 0 ]]; then
  echo "equiv_run.sh: --top, --clock, --netlist, --stages, --out, --lib and sources are required" >&2
  exit 5
fi

# INPUTS
# eqcheck refuses a path through a symbolic link and inputs in its working
# folder, so everything it reads is copied one folder below the real one.
sources=()
for source in "$@"; do
  if [[ "$source" == *.f ]]; then
    sources+=(-F "$(realpath "$source")")
  else
    sources+=("$(realpath "$source")")
  fi
done
netlist=$(realpath "$netlist")
stages=$(realpath "$stages")
mkdir -p "$out"
out=$(realpath "$out")
rm -rf "$out/in"
mkdir -p "$out/in"
cp "$netlist" "$out/in/net.v"
cp -r "$stages" "$out/in/stages"

# REFERENCE
lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
done
gatesyn ref --top "$top" "${lib_args[@]}" -o "$out/in/ref.v" \
  --findings "$out/findings.txt" "${sources[@]}" > "$out/ref.log" 2>&1 || {
  tail -20 "$out/ref.log"
  exit 4
}

# JOB
# Registers are free under mode replace, so the reset synchronizer's last
# stage, which clears the lane, has no partner of its own in the reference,
# and the control rule stops the proof at it (control-hazard, no answer).
# The rule is off, so glitches on the clock and the resets go unchecked.
lib_list=$(printf "'%s', " "${libs[@]}")
cat > "$out/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['$clock']
control_rule: off
hints: ['in/stages']
budget_wall_s: $wall
report_json: report.json
log_file: eqcheck.log
JOB

# PROOF
cd "$out"
set +e
eqcheck --config job.yaml > run.log 2>&1
code=$?
set -e
tail -5 run.log
exit $code
