#!/bin/bash
# Draws mutant lines with shuf and writes dv/mutants/mutants.tsv.
# Usage: draw.sh [CONTROL DATAPATH SEED] | --list. A table that exists is only added to.
set -euo pipefail
cd "$(dirname "$0")/../.."
control=${1:-15}
datapath=${2:-15}
seed=${3:-20261220}
table=dv/mutants/mutants.tsv
cap=2 # lines per unit and class, so a draw spreads over the units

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
  ' $(ls rtl/mk_*.sv | grep -v -e mk_pkg -e mk_fifo -e mk_ram_)
}

if [ "${1:-}" = --list ]; then
  candidates
  exit 0
fi

if [ ! -e "$table" ]; then
  {
    echo "# Deliberate test bugs: each row is applied only to a scratch copy of rtl/ by dv/mutants/run.sh, never to the product."
    echo "# Drawn by dv/mutants/draw.sh with shuf seed $seed. A row leaves only if it does not build or its line is gone; later draws only add rows."
    printf '#id\tunit\tfile\tline\told\tnew\ttest\n'
  } > "$table"
fi
next_id=$(($(grep -v '^#' "$table" | cut -f1 | sort -n | tail -1) + 1))

# Lines already in the table are not drawn again
candidates | shuf --random-source=<(yes "$seed") |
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
  ' "$next_id" >> "$table"
grep -v '^#' "$table" | wc -l
