#!/usr/bin/env bash
# Build and run the RAM wrapper test, macro builds against behavioural ones
set -uo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build="${BUILD:-$root/build}/ram"
mkdir -p "$build"
cd "$root"

verilator=/usr/local/bin/verilator

# Each wrapper is preprocessed with FMG_ASAP7_MACROS and renamed, so that
# both builds of it can sit in one simulation.
for wrapper in fmg_ram_sp fmg_ram_1r1w; do
  "$verilator" -E -P +define+FMG_ASAP7_MACROS "rtl/$wrapper.sv" |
    sed -E "s/^module $wrapper\b/module ${wrapper}_macro/" >"$build/${wrapper}_macro.sv"
  if [[ $(grep -c "^module ${wrapper}_macro\b" "$build/${wrapper}_macro.sv") -ne 1 ]]; then
    echo "FAIL: ram_unit no macro build of $wrapper"
    exit 1
  fi
done

if ! "$verilator" --binary --assert --timing -j 2 \
  -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  --x-assign unique --x-initial unique \
  --top-module tb_fmg_ram \
  --Mdir "$build/obj_dir" -o tb_fmg_ram \
  rtl/fmg_ram_sp.sv \
  rtl/fmg_ram_1r1w.sv \
  "$build/fmg_ram_sp_macro.sv" \
  "$build/fmg_ram_1r1w_macro.sv" \
  -f rtl/macros/fmg_asap7_macros.f \
  dv/unit/ram/tb_fmg_ram_pkg.sv \
  dv/unit/ram/tb_fmg_ram_tile_probe.sv \
  dv/unit/ram/tb_fmg_ram_sp_pair.sv \
  dv/unit/ram/tb_fmg_ram_1r1w_pair.sv \
  dv/unit/ram/tb_fmg_ram.sv >"$build/build.log" 2>&1; then
  tail -n 20 "$build/build.log"
  echo "FAIL: ram_unit build"
  exit 1
fi

"$build/obj_dir/tb_fmg_ram" +verilator+seed+5 +verilator+rand+reset+2 +verilator+quiet \
  >"$build/run.log" 2>&1
status=$?
cat "$build/run.log"

[[ $status -eq 0 ]] &&
  grep -q "^PASS: ram_sp_macros$" "$build/run.log" &&
  grep -q "^PASS: ram_1r1w_macros$" "$build/run.log"
