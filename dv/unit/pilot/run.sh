#!/usr/bin/env bash
# Build and run the pilot tracker unit test; exits non-zero unless it passes
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build="${BUILD:-$root/build}/pilot"
mkdir -p "$build"
cd "$root"

/usr/local/bin/verilator --binary --assert --timing -j 2 \
  -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
  --x-assign unique --x-initial unique \
  --top-module tb_fmg_chan_pilot \
  --Mdir "$build/obj_dir" -o tb_fmg_chan_pilot \
  rtl/fmg_pkg.sv \
  rtl/fmg_chan_pkg.sv \
  rtl/fmg_ram_1r1w.sv \
  rtl/fmg_recip.sv \
  rtl/fmg_chan_vector.sv \
  rtl/fmg_chan_apply.sv \
  rtl/fmg_chan_pilot.sv \
  dv/unit/pilot/tb_fmg_chan_pilot.sv >"$build/build.log"

"$build/obj_dir/tb_fmg_chan_pilot" +verilator+seed+11 +verilator+rand+reset+2 +verilator+quiet |
  tee "$build/run.log"

tail -n 20 "$build/run.log" | grep -q "^PASS: chan_pilot_unit$"
