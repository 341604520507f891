#!/usr/bin/env bash
# Draw one-line RTL faults into table.rst; "draw.sh 30" once, "draw.sh --add N" later,
# "draw.sh --add N --since REV" from the RTL lines added since REV only
set -euo pipefail

cd "$(dirname "$0")/../.."
table=${MUTANT_TABLE:-dv/mutants/table.rst}
operators=dv/mutants/operators.txt
base_seed=20261220
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

since=""
if [[ "${1:-}" == "--add" ]]; then
  count=${2:?number of rows to add}
  if [[ "${3:-}" == "--since" ]]; then
    since=${4:?revision}
  fi
else
  count=${1:-30}
  if grep -q '^   "m[0-9]' "$table" 2>/dev/null; then
    echo "$table already has rows; use --add N to draw more"
    exit 1
  fi
fi
# Rows can leave the table, so new ids follow the highest one, not the count
existing=$(grep -o '^   "m[0-9]*' "$table" 2>/dev/null | tr -dc '0-9\n' | sort -n | tail -n 1 || true)
existing=$((10#${existing:-0}))
seed=$((base_seed + existing))

# Seed and how many lines to keep
seeded_shuf() {
  shuf -n "$2" --random-source=<(yes "$1")
}

test_for() {
  case $(basename "$1") in
    fmg_regs* | fmg_ref_ram*) echo dv/unit/regs/run.sh ;;
    fmg_fft*) echo dv/unit/fft/run.sh ;;
    fmg_win_reader*) echo dv/unit/win_reader/run.sh ;;
    fmg_ingress* | fmg_history* | fmg_stream_sched*) echo dv/unit/front/run.sh ;;
    fmg_correlator* | fmg_cfo* | fmg_nco* | fmg_cordic*) echo dv/unit/corr/run.sh ;;
    fmg_fine_timing* | fmg_ft_*) echo dv/unit/ft/run.sh ;;
    fmg_chan_* | fmg_equalizer* | fmg_recip* | fmg_out_buf*) echo dv/unit/sym/run.sh ;;
    *) echo "make test" ;;
  esac
}

# Unit logic only: no packages, top-level wiring, wrappers or constant tables
grep -v -E '_pkg\.sv$|/fmg_ofdmrx\.sv$|/fmg_ram_|/fmg_sync_|_rom\.sv$' rtl/fmg_ofdmrx.f \
  >"$work/files"

# Candidate lines with the operators that change them:
# file, line, class, operators, text
perl -e '
  my @ops;
  open(my $fh, "<", shift @ARGV) or die;
  while (<$fh>) {
    next if /^\s*(#|$)/;
    my ($name, $code) = /^(\S+)\s+(.*)$/;
    my $apply = eval "sub { my \$l = shift; \$l =~ $code; return \$l; }" or die $@;
    push @ops, [$name, $apply];
  }
  my $control = qr/state|valid|ready|enable|busy|count|pop|push|full|empty|first|last|grant|epoch|req|done|pending|pointer|ptr|captured|restart|build|start|stall|late|slot|idle|write|read|clear|_go\b|wait|stale|drop|evict|level/;
  for my $file (@ARGV) {
    open(my $in, "<", $file) or die;
    while (my $text = <$in>) {
      chomp $text;
      next if $text =~ m{^\s*(//|/\*|\*)};
      next if $text =~ /^\s*(logic|input|output|inout|localparam|parameter|typedef|import|module|endmodule|genvar|int|for|function|task|return|\.|`)/;
      next if $text =~ /\$|"|rst_n|begin\s*:/;
      next if $text =~ /^\s*[A-Z][A-Z0-9_]*\s*=.*,\s*$/;
      (my $code = $text) =~ s{//.*$}{};
      $code =~ s/^\s+|\s+$//g;
      next if $code eq "";
      my @hit = map { $_->[0] } grep { $_->[1]->($code) ne $code } @ops;
      next unless @hit;
      my $class = $code =~ $control ? "control" : "datapath";
      print join("\t", $file, $., $class, join(",", @hit), $code), "\n";
    }
  }
' "$operators" $(cat "$work/files") >"$work/candidates"

# Lines added since a revision, as file and line number
if [[ -n "$since" ]]; then
  git diff -U0 "$since" -- rtl | awk '
    /^\+\+\+ b\// { file = substr($0, 7) }
    /^@@/ {
      split(substr($3, 2), range, ",")
      lines = (range[2] == "") ? 1 : range[2]
      for (i = 0; i < lines; i++) print file "\t" range[1] + i
    }' >"$work/added"
  awk -F'\t' 'NR == FNR { added[$1 FS $2]; next } ($1 FS $2) in added' \
    "$work/added" "$work/candidates" >"$work/kept"
  mv "$work/kept" "$work/candidates"
fi

# Leave out lines already in the table
if [[ -f "$table" ]]; then
  grep -o '"rtl/[^"]*:[0-9]*"' "$table" | tr -d '"' >"$work/taken" || true
  awk -F'\t' 'NR == FNR { taken[$1]; next } !(($1 ":" $2) in taken)' \
    "$work/taken" "$work/candidates" >"$work/free"
else
  cp "$work/candidates" "$work/free"
fi

# Half control, half datapath
control_count=$(((count + 1) / 2))
datapath_count=$((count - control_count))
{
  grep -P '\tcontrol\t' "$work/free" | seeded_shuf "$seed" "$control_count"
  # shuf -n 0 closes the pipe at once, which pipefail would take as an error
  if ((datapath_count > 0)); then
    grep -P '\tdatapath\t' "$work/free" | seeded_shuf "$((seed + 1))" "$datapath_count"
  fi
} >"$work/drawn"

if [[ ! -f "$table" ]]; then
  cat >"$table" <<'HEADER'
Mutant table
============

Every row is a deliberate one-line bug put into a copy of the RTL to check
that the named test notices it. The RTL in the repository never carries these
changes. Lines were drawn by ``dv/mutants/draw.sh`` with a fixed seed, half
from control logic and half from datapath, and each fault comes from
``dv/mutants/operators.txt``. ``dv/mutants/run.sh`` applies each row to a copy
of the tree under ``build/mutants/``, runs its test and writes the result. A
mutant is killed when the test fails on its own checks, assertions or
watchdog. A build error or a wall-clock timeout does not count as a kill.
Later draws only add rows, and a row leaves the table only when its mutant
does not build or its line is gone.

.. csv-table::
   :header: "Id", "Class", "Location", "Operator", "Old text", "New text", "Test", "Result"

HEADER
fi

number=$existing
while IFS=$'\t' read -r file line class ops code; do
  number=$((number + 1))
  id=$(printf 'm%02d' "$number")
  operator=$(tr ',' '\n' <<<"$ops" | seeded_shuf "$seed-$id" 1)
  substitution=$(awk -v name="$operator" '$1 == name { $1 = ""; sub(/^ +/, ""); print }' \
    "$operators")
  mutated=$(printf '%s\n' "$code" | perl -pe "$substitution")
  quote() { printf '"``%s``"' "${1//\"/\"\"}"; }
  printf '   "%s", "%s", "%s:%s", "%s", %s, %s, "%s", "not run"\n' \
    "$id" "$class" "$file" "$line" "$operator" "$(quote "$code")" "$(quote "$mutated")" \
    "$(test_for "$file")" >>"$table"
done <"$work/drawn"

echo "$table: $((number - existing)) rows added, $number in all"
