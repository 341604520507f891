#!/usr/bin/env bash
# Target runs: parts of a large case in parallel, then the figures of the
# design and the model. Usage: targets.sh CASE FIRST_PART LAST_PART [JOBS [PLUSARGS...]]
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
case_name=${1:-target_sui3}
first=${2:-0}
last=${3:-3}
jobs=${4:-4}
plusargs="${*:5}"
build="$root/build/tb"
out="$build/targets/$case_name"
mkdir -p "$out"
cd "$root"

# generate PART: the part's case files under their part name
generate() {
  local part=$1
  local name="${case_name}_$part"
  local dir="$out/$name.gen"
  [[ -f "$out/$name.beats" ]] && return 0
  mkdir -p "$dir"
  python3 dv/model/gen_cases.py --case "$case_name" --large --part "$part" --out "$dir" >"$dir/gen.log"
  for ext in cfg exp truth table beats; do cp "$dir/$case_name.$ext" "$out/$name.$ext"; done
  rm -rf "$dir"
}

# The build follows the case's stream count and sample width
generate "$first"
setting() {
  local hex
  hex=$(awk -v key="$1" '$1 == key && $2 == -1 { print $3 }' "$out/${case_name}_$first.cfg")
  echo $((16#${hex:-0}))
}
streams=$(setting num_streams)
width=$(setting sample_w)
if [[ $streams -le 1 && $width -eq 16 ]]; then
  config=s1
elif [[ $streams -le 8 ]]; then
  config=$([[ $width -eq 12 ]] && echo s8w12 || echo s8)
else
  config=s32
fi
echo "$case_name: $streams streams, $width bits, build $config, parts $first to $last"
make --no-print-directory -C dv/tb "$build/$config/Vfmg_tb_top" >/dev/null

run_part() {
  local part=$1
  local name="${case_name}_$part"
  local status=0
  generate "$part"
  "$build/$config/Vfmg_tb_top" +test="$name" +case="$out/$name" +frame_log="$out/$name.frames" \
    +verilator+rand+reset+2 +verilator+seed+"$((part + 1))" +seed="$((part + 1))" \
    +verilator+quiet $plusargs >"$out/$name.log" 2>&1 || status=$?
  rm -f "$out/$name.beats"
  local verdict matched checked
  verdict=$(tail -n 1 "$out/$name.log")
  matched=$(sed -n 's/^INFO: frames matched \([0-9]*\) .*/\1/p' "$out/$name.log")
  checked=$(sed -n 's/^INFO: symbols compared .* latency checked \([0-9]*\)$/\1/p' "$out/$name.log")
  case "$verdict" in
    "PASS: $name") [[ $status -eq 0 ]] || verdict="FAIL: $name exit status $status" ;;
    "FAIL: $name"*) ;;
    *) verdict="FAIL: $name no verdict, exit status $status" ;;
  esac

  # Every matched FRAME must have had its decision latency checked
  if [[ $verdict == PASS* && (-z "$matched" || -z "$checked" || $checked -lt $matched) ]]; then
    verdict="FAIL: $name latency checked on ${checked:-no} of ${matched:-no} matched FRAMEs"
  fi
  echo "$name: frames matched ${matched:-none}, latency checked ${checked:-none}"
  echo "$verdict"
}
export -f generate run_part
export case_name out build config plusargs

seq "$first" "$last" | xargs -P "$jobs" -I{} bash -c 'run_part {}' | tee "$out/verdicts.txt"
parts=$(seq "$first" "$last" | sed "s/^/${case_name}_/")
stats=0
python3 dv/tb/target_stats.py --cases "$out" --logs "$out" $parts || stats=$?

# Every part must pass
passed=$(grep -c '^PASS: ' "$out/verdicts.txt" || true)
echo "$passed parts passed, $((last - first + 1 - passed)) failed"
[[ $passed -eq $((last - first + 1)) && $stats -eq 0 ]]
