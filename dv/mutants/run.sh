#!/usr/bin/env bash
# Apply every mutant of table.rst to a copy of the tree and run its test
#   run.sh            all rows
#   run.sh m03 m07    the named rows
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
table=${MUTANT_TABLE:-dv/mutants/table.rst}
build=${BUILD:-build}/mutants
limit=${MUTANT_TIMEOUT:-900}
verilator=$(command -v /usr/local/bin/verilator verilator | head -n 1)
mkdir -p "$build"

# Rows as id, location, old text, new text, test (tab separated)
python3 - "$table" >"$build/rows.tsv" <<'EOF'
import csv, sys
for line in open(sys.argv[1]):
    if line.startswith('   "m'):
        row = next(csv.reader([line.strip()], skipinitialspace=True))
        strip = lambda text: text[2:-2] if text.startswith("``") else text
        print("\t".join([row[0], row[2], strip(row[4]), strip(row[5]), row[6]]))
EOF

: >"$build/results.tsv"

# One row: apply it to its own copy of the tree and run its test
run_row() {
  local id location old new test copy log file line found status result
  IFS=$'\t' read -r id location old new test <<<"$1"
  copy="$build/$id"
  log="$build/$id.log"
  rm -rf "$copy"
  mkdir -p "$copy"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -

  # The line must still be there, at its number or moved
  file=${location%:*}
  line=${location##*:}
  found=$(python3 - "$copy/$file" "$line" "$old" "$new" <<'EOF'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
try:
    lines = open(path).read().split("\n")
except OSError:
    sys.exit(0)
code = lambda text: text.split("//")[0].strip()
hits = [i for i, text in enumerate(lines) if code(text) == old]
index = number - 1 if number - 1 in hits else (hits[0] if len(hits) == 1 else None)
if index is not None:
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new
    open(path, "w").write("\n".join(lines))
    print(index + 1)
EOF
  )

  if [[ -z "$found" ]]; then
    result="line gone"
  elif ! (cd "$copy" && "$verilator" --lint-only -Wno-fatal -Wno-lint -Wno-style \
      --top-module fmg_ofdmrx -f rtl/fmg_ofdmrx.f) >"$log" 2>&1; then
    result="no build"
  elif [[ "$test" == dv/* && ! -f "$copy/${test%% *}" ]]; then
    result="no test"
  else
    (cd "$copy" && timeout "$limit" bash -c "BUILD=build $test") >>"$log" 2>&1
    status=$?
    if [[ $status -eq 124 ]]; then
      result="timeout"
    elif [[ $status -eq 0 ]]; then
      result="survived"
    elif grep -E '^FAIL: ' "$log" | grep -q -v -E '^FAIL: [^ ]+ build' ||
        grep -q -E 'Assertion failed|%Fatal' "$log"; then
      result="killed"
    else
      result="error, exit status $status"
    fi
  fi
  echo "$id $location: $result"
  printf '%s\t%s\n' "$id" "$result" >>"$build/results.tsv"
  rm -rf "$copy"
}
export -f run_row
export root build limit verilator

# Rows run side by side, each in its own copy
while IFS= read -r row; do
  id=${row%%$'\t'*}
  if [[ $# -gt 0 && " $* " != *" $id "* ]]; then
    continue
  fi
  printf '%s\0' "$row"
done <"$build/rows.tsv" | xargs -0 -r -P "${MUTANT_JOBS:-$(nproc)}" -I{} bash -c 'run_row "$1"' _ {}

# Results go back into the table
python3 - "$table" "$build/results.tsv" <<'EOF'
import csv, io, sys
table, results = sys.argv[1], dict(
    line.rstrip("\n").split("\t") for line in open(sys.argv[2]) if line.strip())
out = []
for line in open(table):
    if line.startswith('   "m'):
        row = next(csv.reader([line.strip()], skipinitialspace=True))
        if row[0] in results and not row[7].startswith(("waived", "equivalent")):
            row[7] = results[row[0]]
            buffer = io.StringIO()
            csv.writer(buffer, quoting=csv.QUOTE_ALL, lineterminator="").writerow(row)
            line = "   " + buffer.getvalue().replace('","', '", "') + "\n"
    out.append(line)
open(table, "w").write("".join(out))
EOF

echo "$(grep -c $'\tkilled$' "$build/results.tsv") killed of $(wc -l <"$build/results.tsv") run"

# Every row must be killed, unless the table waives it with a reason
python3 - "$table" <<'EOF'
import csv, sys
open_rows = []
for line in open(sys.argv[1]):
    if line.startswith('   "m'):
        row = next(csv.reader([line.strip()], skipinitialspace=True))
        if row[7] != "killed" and not row[7].startswith(("waived", "equivalent", "line gone", "no build")):
            open_rows.append(f"{row[0]} {row[7]}")
for text in open_rows:
    print(f"not killed: {text}")
sys.exit(1 if open_rows else 0)
EOF
