#!/usr/bin/env bash
# Build and run the window reader unit test; exits non-zero unless it passes
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build="$root/build/win_reader"
mkdir -p "$build"
cd "$root"

/usr/local/bin/verilator --binary --assert --timing -j 2 \
  -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
  --x-assign unique --x-initial unique \
  --top-module tb_fmg_win_reader \
  --Mdir "$build/obj_dir" -o tb_fmg_win_reader \
  rtl/fmg_pkg.sv \
  rtl/fmg_ram_1r1w.sv \
  rtl/fmg_ram_sp.sv \
  rtl/fmg_sine_rom.sv \
  rtl/fmg_nco_lane.sv \
  rtl/fmg_win_reader_select.sv \
  rtl/fmg_win_reader_buffer.sv \
  rtl/fmg_win_reader.sv \
  rtl/fmg_win_reader_checker.sv \
  rtl/fmg_win_reader_buffer_checker.sv \
  dv/unit/win_reader/tb_fmg_win_reader.sv >"$build/build.log"

"$build/obj_dir/tb_fmg_win_reader" +verilator+seed+3 +verilator+rand+reset+2 +verilator+quiet |
  tee "$build/run.log"

tail -n 20 "$build/run.log" | grep -q "^PASS: win_reader_unit$"
