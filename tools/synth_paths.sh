#!/usr/bin/env bash
# Prints the worst path inside each kept module and the worst path leaving each kept instance, from the
# reports that paths.txt lists, then the worst path between units; fails on a missing or unparsed report.
set -euo pipefail
dir=$1
test -s "$dir/paths.txt" || { echo "no paths.txt in $dir" >&2; exit 1; }
printf '%-7s %-14s %-34s %9s %6s  %s\n' kind module instance slack_ps depth 'worst path'
worst_border=
while read -r kind module inst name; do
  report=$dir/$name
  test -f "$report" || { echo "missing report $report" >&2; exit 1; }
  if grep -q '^no path is found' "$report"; then
    printf '%-7s %-14s %-34s %9s %6s  %s\n' "$kind" "$module" "$inst" none - -
    continue
  fi
  path=$(awk '/^Endpoint /{n++; if (n == 1) {end = $2; sub(/,$/, "", end); slack = $4}}
    n == 1 && /^Startpoint /{start = $2; sub(/,$/, "", start)}
    n == 1 && / -> /{depth++} / slack \(/{if (n == 1) {print slack, depth, start, end; exit}}' "$report")
  if ! [[ $path =~ ^-?[0-9.]+\ [0-9]+\ [^\ ]+\ [^\ ]+$ ]]; then
    echo "unparsed worst path in $report" >&2
    exit 1
  fi
  read -r slack depth start end <<<"$path"
  printf '%-7s %-14s %-34s %9.1f %6s  %s -> %s\n' "$kind" "$module" "$inst" "$slack" "$depth" "$start" "$end"
  if [[ $kind == border ]] && { [[ -z $worst_border ]] || awk -v a="$slack" -v b="${worst_border%% *}" 'BEGIN {exit !(a < b)}'; }; then
    worst_border="$slack $depth $start -> $end"
  fi
done <"$dir/paths.txt"
test -n "$worst_border" || { echo "no path between units in $dir" >&2; exit 1; }
read -r slack depth rest <<<"$worst_border"
printf '%-7s %-14s %-34s %9.1f %6s  %s\n' between units all "$slack" "$depth" "$rest"
