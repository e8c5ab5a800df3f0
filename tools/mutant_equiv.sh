#!/usr/bin/env bash
# ============================================================================
# mutant_equiv.sh  Sequential equivalence of a mutated copy of one unit
# ============================================================================
# Arguments: output folder, top module, original tree, mutated tree, then the
# sources relative to either tree. Cell libraries come in CELL_LIBS.
set -eu
out=$1
top=$2
golden_root=$3
candidate_root=$4
shift 4
[ -n "${CELL_LIBS:-}" ] || { echo "mutant_equiv: CELL_LIBS is empty"; exit 5; }

rm -rf "$out"
mkdir -p "$out/golden" "$out/candidate"
out=$(cd "$out" && pwd -P)

golden_src=()
candidate_src=()
for f in "$@"; do
  golden_src+=("$golden_root/$f")
  candidate_src+=("$candidate_root/$f")
done
lib_args=()
lib_list=""
for l in $CELL_LIBS; do
  lib_args+=(--lib "$l")
  lib_list="$lib_list${lib_list:+, }'$l'"
done

# RAM wrappers are boxes in both designs and compared at their pins.
gatesyn ref --top "$top" --blackbox hk_sram --boxes-by-parameters \
  -o "$out/golden/ref.v" "${golden_src[@]}" > "$out/ref.log" 2>&1
gatesyn --top "$top" "${lib_args[@]}" --blackbox hk_sram --boxes-by-parameters \
  --same-polarity -o "$out/candidate/net.v" "${candidate_src[@]}" > "$out/synth.log" 2>&1

cat > "$out/job.yaml" <<JOB
input_paths:
  - ['golden/ref.v', 'golden/ref.v.boxes']
  - ['candidate/net.v', 'golden/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: reset
reset: {rst_n: 0}
reset_cycles: 1
golden_x: free
coarse_cells: true
clock: ['clk']
budget_wall_s: 600
report_json: report.json
log_file: eqcheck.log
JOB

# The exit status is kept in the output folder as well, because make turns
# every failure into its own status: 0 equal, 1 a difference, else no answer.
cd "$out"
status=0
eqcheck --config job.yaml > verdict.log 2>&1 || status=$?
echo "$status" > status
grep "Verdict:" verdict.log || tail -n 5 verdict.log
exit $status
