#!/bin/bash
# Draws mutant lines with shuf and writes dv/mutants/mutants.tsv.
# Usage: draw.sh [--only NAME,...] SEED [CONTROL DATAPATH] | [--only NAME,...] --list.
# A table that exists is only added to, with a seed of its own. Without counts, a draw
# fills the table to 30 rows, half of them control as far as the rows already there
# allow. --only draws from the named units (fstep) or files (rtl/mk_fstep.sv) alone.
set -euo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
size=30
cap=2 # lines per unit and class, so a draw spreads over the units

only=""
if [ "${1:-}" = --only ]; then
  only=${2:?usage: draw.sh --only NAME,... SEED [CONTROL DATAPATH]}
  shift 2
fi

# Control or datapath, from the code of a line without its comment
classify() {
  perl -ne '
    chomp; (my $code = $_) =~ s{//.*}{};
    print $code =~ /valid|ready|state|count|ptr|done|busy|flush|abort|last|empty|full|credit|issue|grant/i
      ? "control\n" : "datapath\n";
  '
}

# Candidate lines: unit, file, line, class, text
candidates() {
  perl -ne '
    BEGIN { require "./dv/mutants/operators.pl" }
    if (++$n{$ARGV} == 1) { $skip = 0; $depth = 0; $gen = /Generated/; }
    next if $gen;
    chomp; my $text = $_; (my $code = $text) =~ s{//.*}{};
    if ($skip) { $skip++ if $code =~ /^\s*`if(n)?def/; $skip-- if $code =~ /^\s*`endif/; next; }
    if ($code =~ /^\s*`(ifdef\s+(FORMAL|MK_ASSERT_ON)|ifndef\s+SYNTHESIS)\b/) { $skip = 1; next; }
    if ($depth > 0 || $code =~ /`MK_/) { $depth += tr/(// - tr/)// for $code; $depth = 0 if $depth < 0; next; }
    next if $code =~ /^\s*(`|\/\*|\*|(typedef|localparam|parameter|input|output|inout|logic|wire|reg|bit|int|integer|genvar|module|import|function|task|for|while|assert|assume|cover|property)\b)/;
    next if $code =~ /^\s*[\w:]+(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*[,;]\s*$/;
    next if $code =~ /\$(display|error|fatal|warning|info)|rst_ni|^\s*\.[A-Z]/;
    next unless defined mutate($code, 0);
    (my $unit = $ARGV) =~ s{.*/mk_}{}; $unit =~ s/\.sv$//; $unit =~ s/_.*//; $unit = "spm" if $unit eq "secded";
    my $class = $code =~ /valid|ready|state|count|ptr|done|busy|flush|abort|last|empty|full|credit|issue|grant/i ? "control" : "datapath";
    print join("\t", $unit, $ARGV, $n{$ARGV}, $class, $text), "\n";
  ' $(ls rtl/mk_*.sv | grep -v -e mk_pkg -e mk_fifo -e mk_ram_) |
    awk -F'\t' -v only=",$only," 'only == ",," || index(only, "," $1 ",") || index(only, "," $2 ",")'
}

if [ "${1:-}" = --list ]; then
  candidates
  exit 0
fi

seed=${1:?usage: draw.sh SEED [CONTROL DATAPATH] | --list}
[[ $seed =~ ^[0-9]+$ ]] || { echo "seed must be a number: $seed" >&2; exit 2; }

if [ ! -e "$table" ]; then
  {
    echo "# Deliberate test bugs: each row is applied only to a scratch copy of rtl/ by dv/mutants/run.sh, never to the product."
    echo "# A row leaves only if it does not build or its line is gone; later draws only add rows."
    printf '#id\tunit\tfile\tline\told\tnew\ttest\n'
  } >"$table"
fi

# Every draw has its own seed, recorded in the header
if grep -q "^# Draw .* shuf seed $seed " "$table"; then
  echo "seed $seed was already used for a draw of this table" >&2
  exit 2
fi

rows=$(grep -vc '^#' "$table" || true)
if [ $# -ge 3 ]; then
  control=$2
  datapath=$3
else
  have=$(grep -v '^#' "$table" | cut -f5 | classify | grep -c '^control$' || true)
  control=$((size / 2 - have))
  [ "$control" -ge 0 ] || control=0
  [ "$control" -le $((size - rows)) ] || control=$((size - rows))
  datapath=$((size - rows - control))
  [ "$datapath" -ge 0 ] || datapath=0
fi
if [ $((control + datapath)) -eq 0 ]; then
  echo "nothing to draw: the table has $rows rows"
  exit 0
fi
# A draw from few units may take more lines of each than the cap
units=$(candidates | cut -f1 | sort -u | grep -c . || true)
[ "$units" -gt 0 ] || { echo "no candidate lines in $only" >&2; exit 1; }
most=$((control > datapath ? control : datapath))
[ $(((most + units - 1) / units)) -le $cap ] || cap=$(((most + units - 1) / units))
next_id=$(($(grep -v '^#' "$table" | cut -f1 | sort -n | tail -1 || echo 0) + 1))

# Lines already in the table are not drawn again
drawn=$(candidates | shuf --random-source=<(yes "$seed") |
  awk -F'\t' -v c="$control" -v d="$datapath" -v cap="$cap" '
    NR == FNR { if ($0 !~ /^#/) taken[$3 FS $4] = 1; next }
    taken[$2 FS $3] { next }
    { want = ($4 == "control") ? c : d; key = $1 FS $4 }
    n[$4] < want && used[key] < cap { n[$4]++; used[key]++; print }' "$table" - |
  sort -t$'\t' -k4,4 -k1,1 -k2,2 -k3,3n |
  perl -ne '
    BEGIN { require "./dv/mutants/operators.pl"; $id = shift @ARGV }
    chomp; my ($unit, $file, $line, $class, $text) = split /\t/, $_, 5;
    my $new = mutate($text, $id);
    my $test = ($unit eq "seq" || $unit eq "engine") ? "top-event" : "unit-$unit";
    print join("\t", $id++, $unit, $file, $line, $text, $new, $test), "\n";
  ' "$next_id")
count=$(printf '%s' "$drawn" | grep -c . || true)
[ "$count" -gt 0 ] || { echo "no candidate lines left" >&2; exit 1; }
last_id=$((next_id + count - 1))

# Header line of this draw goes above the column names, the rows at the end
note="# Draw of rows $next_id to $last_id: draw.sh with shuf seed $seed ($control control, $datapath datapath asked)${only:+ from ${only//,/ and }} on the RTL of commit $(git rev-parse --short HEAD)$(git diff --quiet HEAD -- rtl || echo ' with uncommitted changes')."
NOTE=$note perl -i -pe 'print "$ENV{NOTE}\n" if /^#id\t/' "$table"
printf '%s\n' "$drawn" >>"$table"
echo "drew $count rows ($next_id to $last_id) with seed $seed; the table has $(grep -vc '^#' "$table") rows"
