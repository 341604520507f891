#!/usr/bin/env bash
# Generic cell and flop count of one unit: yosys synth -flatten -noabc at
# the default build, RAM macros as black boxes. Prints "unit cells flops macros".
set -euo pipefail

unit=$1
out=$2
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$(dirname "$out")"

macros=$(sed "s|^|$root/|" "$root/rtl/macros/fmg_asap7_macros.f" | tr '\n' ' ')
sources=$(sed "s|^|$root/|" "$root/rtl/fmg_ofdmrx.f" | tr '\n' ' ')
macro_names=$(xargs -n1 basename -s .sv <"$root/rtl/macros/fmg_asap7_macros.f" | tr '\n' ' ')

TMPDIR=/tmp yosys -q -l "$out.log" -p "
  read_verilog -sv -lib $macros
  read_slang -D SYNTHESIS -D FMG_ASAP7_MACROS --top $unit $sources
  hierarchy -top $unit
  synth -flatten -noabc -top $unit
  tee -o $out.stat stat
" >/dev/null

# The top module's totals; flops are every \$_DFF*/\$_SDFF*/\$_ALDFF* cell
awk -v unit="$unit" -v macros="$macro_names" '
  BEGIN { n = split(macros, names, " "); for (i = 1; i <= n; i++) is_macro[names[i]] = 1 }
  /^=== / { in_top = ($2 == unit) }
  in_top && $2 == "cells" && cells == "" { cells = $1 }
  in_top && $2 ~ /^\$_(S|AL)?DFF/ { flops += $1 }
  in_top && ($2 in is_macro) { count_macros += $1 }
  END {
    if (cells == "") { print unit " FAILED: no cell count"; exit 1 }
    printf "%-22s %9d %8d %4d\n", unit, cells, flops, count_macros
  }' "$out.stat"
