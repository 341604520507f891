#!/usr/bin/env bash
# Build and run the register file tests at 1, 8 and 32 streams
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/build/regs/unit"
mkdir -p "$build"
cd "$root"

status=0
for streams in ${REGS_STREAMS:-1 8 32}; do
  name="regs_unit_s$streams"
  obj="$build/obj_s$streams"
  log="$build/$name.log"

  if ! /usr/local/bin/verilator --binary --assert --timing -j 2 \
      -Wno-fatal -Wno-lint -Wno-style \
      -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
      --x-assign unique --x-initial unique \
      --top-module tb_fmg_regs -GNUM_STREAMS="$streams" \
      --Mdir "$obj" -o tb_fmg_regs \
      rtl/fmg_pkg.sv \
      rtl/fmg_ram_1r1w.sv \
      rtl/fmg_ref_ram.sv \
      rtl/fmg_regs_counters.sv \
      rtl/fmg_regs.sv \
      rtl/fmg_regs_checker.sv \
      rtl/fmg_ref_ram_checker.sv \
      dv/unit/regs/tb_fmg_regs.sv >"$build/$name.build.log" 2>&1; then
    tail -n 20 "$build/$name.build.log"
    echo "FAIL: $name build"
    status=1
    continue
  fi

  "$obj/tb_fmg_regs" +verilator+seed+7 +verilator+rand+reset+2 >"$log" 2>&1 || true
  result=$(grep -E '^(PASS|FAIL): ' "$log" | tail -n 1 || true)
  if [[ "$result" != "PASS: $name" ]]; then
    tail -n 20 "$log"
    status=1
  fi
  echo "${result:-FAIL: $name no result}"
done

exit $status
