#!/usr/bin/env bash
# Target runs: parts of a large case in parallel, then the figures of the
# design and the model. Usage: targets.sh CASE FIRST_PART LAST_PART [JOBS]
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
case_name=${1:-target_sui3}
first=${2:-0}
last=${3:-3}
jobs=${4:-4}
build="$root/build/tb"
out="$build/targets/$case_name"
mkdir -p "$out"
cd "$root"

make --no-print-directory -C dv/tb "$build/s8/Vfmg_tb_top" >/dev/null

run_part() {
  local part=$1
  local name="${case_name}_$part"
  local dir="$out/$name"
  mkdir -p "$dir"
  python3 dv/model/gen_cases.py --case "$case_name" --large --part "$part" --out "$dir" >"$dir/gen.log"
  cp "$dir/$case_name.beats" "$out/$name.beats"
  for ext in cfg exp truth table; do cp "$dir/$case_name.$ext" "$out/$name.$ext"; done
  rm -rf "$dir"
  "$build/s8/Vfmg_tb_top" +test="$name" +case="$out/$name" +frame_log="$out/$name.frames" \
    +verilator+rand+reset+2 +verilator+seed+"$((part + 1))" +seed="$((part + 1))" \
    +verilator+quiet >"$out/$name.log" 2>&1 || true
  rm -f "$out/$name.beats"
  grep -E '^(PASS|FAIL): ' "$out/$name.log" || echo "FAIL: $name no verdict"
}
export -f run_part
export case_name out build

seq "$first" "$last" | xargs -P "$jobs" -I{} bash -c 'run_part {}'
parts=$(seq "$first" "$last" | sed "s/^/${case_name}_/")
python3 dv/tb/target_stats.py --cases "$out" --logs "$out" $parts
