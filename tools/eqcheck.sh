#!/usr/bin/env bash
# ============================================================================
# eqcheck.sh  Equivalence of a netlist with the RTL
# ============================================================================
# Usage: eqcheck.sh WORK NETLIST STAGES [DEFINE..]
# WORK is a fresh folder; the reference, the netlist and the synthesis stages
# are placed one folder below it, because the checker refuses inputs in its
# working folder and paths through links. Only exit 0 is a pass.
set -eu
work=$1
netlist=$2
stages=$3
shift 3

gatesyn=${GATESYN:-gatesyn}
eqcheck=${EQCHECK:-eqcheck}
threads=${EQ_THREADS:-2}
lib_dir=${ASAP7_LIB_DIR:-$FLOW_HOME/platforms/asap7/lib/NLDM}

libs="$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
$lib_dir/fakeram7_256x256.lib
$lib_dir/fakeram7_64x256.lib"

rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")

# ---- Reference -------------------------------------------------------------------
lib_args=()
lib_list=""
for lib in $libs; do
  lib_args+=(--lib "$lib")
  lib_list="$lib_list${lib_list:+, }'$lib'"
done
define_args=()
for define in "$@"; do
  define_args+=(-D "$define")
done
# shellcheck disable=SC2046
"$gatesyn" ref --top hk_top "${lib_args[@]}" "${define_args[@]}" \
  --blackbox fakeram7_256x256 --blackbox fakeram7_64x256 \
  -o "$work/in/ref.v" --findings "$work/in/ref.found" \
  rtl/sim/fakeram7_256x256.sv rtl/sim/fakeram7_64x256.sv $(cat rtl/hk.f) \
  >"$work/ref.log" 2>&1

cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/st"

# ---- Job ---------------------------------------------------------------------------
# The reference holds x constants (ref.found), which synthesis may give any
# value, so golden_x is dont_care.
cat >"$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: 'hk_top'
verilog_design2_top: 'hk_top'
liberty_files: [$lib_list]
mode: replace
golden_x: dont_care
coarse_cells: true
clock: ['clk']
hints: ['in/st']
threads: $threads
budget_wall_s: ${EQ_WALL_S:-3600}
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

cd "$work"
status=0
"$eqcheck" --config job.yaml >run.log 2>&1 || status=$?
grep -i "verdict" run.log | tail -n 1
exit $status
