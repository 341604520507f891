#!/usr/bin/env bash
# Build and run the ingress, history and scheduler unit tests
set -uo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build="${BUILD:-$root/build}/front"
mkdir -p "$build"
cd "$root"

passed=0
failed=0

# run_test NAME TOP "PARAMETERS" FILES...
run_test() {
  local name=$1 top=$2 params=$3
  shift 3
  local dir="$build/$name"
  mkdir -p "$dir"
  if ! /usr/local/bin/verilator --binary --assert --timing -j 2 \
    -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
    --x-assign unique --x-initial unique \
    --top-module "$top" $params \
    --Mdir "$dir/obj_dir" -o sim \
    rtl/fmg_pkg.sv "$@" >"$dir/build.log" 2>&1; then
    echo "FAIL: $name build (see $dir/build.log)"
    failed=$((failed + 1))
    return
  fi
  "$dir/obj_dir/sim" +verilator+seed+1 +verilator+rand+reset+2 +verilator+quiet \
    >"$dir/run.log" 2>&1
  local status=$?
  local result
  result=$(grep -E "^(PASS|FAIL): " "$dir/run.log" | tail -n 1)
  if [[ $status -eq 0 && "$result" == "PASS: $name" ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  echo "${result:-FAIL: $name no result line}"
}

ingress_files="rtl/fmg_ram_1r1w.sv rtl/fmg_ingress.sv rtl/fmg_ingress_checker.sv
  dv/unit/front/tb_fmg_ingress.sv"
history_files="rtl/fmg_ram_sp.sv rtl/fmg_history.sv rtl/fmg_history_checker.sv
  dv/unit/front/tb_fmg_history.sv"
sched_files="rtl/fmg_ram_1r1w.sv rtl/fmg_stream_sched.sv rtl/fmg_stream_sched_checker.sv
  dv/unit/front/tb_fmg_stream_sched.sv"

run_test ingress_n8_w12 tb_fmg_ingress "-GNUM_STREAMS=8 -GSAMPLE_W=12" $ingress_files
run_test ingress_n32_w16 tb_fmg_ingress "-GNUM_STREAMS=32 -GSAMPLE_W=16" $ingress_files
run_test ingress_n1_w14 tb_fmg_ingress "-GNUM_STREAMS=1 -GSAMPLE_W=14" $ingress_files

run_test history_n8_w12 tb_fmg_history "-GNUM_STREAMS=8 -GSAMPLE_W=12" $history_files
run_test history_n32_w16 tb_fmg_history "-GNUM_STREAMS=32 -GSAMPLE_W=16" $history_files
run_test history_n1_w16 tb_fmg_history "-GNUM_STREAMS=1 -GSAMPLE_W=16" $history_files

run_test stream_sched_n8 tb_fmg_stream_sched "-GNUM_STREAMS=8 -GRUN_CYCLES=400000" $sched_files
run_test stream_sched_n32 tb_fmg_stream_sched "-GNUM_STREAMS=32 -GRUN_CYCLES=250000" $sched_files
run_test stream_sched_n1 tb_fmg_stream_sched "-GNUM_STREAMS=1 -GRUN_CYCLES=1000000" $sched_files

echo "front: $passed passed, $failed failed"
[[ $failed -eq 0 ]]
