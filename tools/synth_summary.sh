#!/usr/bin/env bash
# Prints a line for each synthesis folder from its summary and timing report; fails on a missing or unparsed one.
set -euo pipefail
printf '%-10s %8s %5s %10s %9s %11s %6s  %s\n' top cells boxes area wns_ps tns_ps depth 'worst path'
for dir in "$@"; do
  # A constraint that the tool could not apply is only a warning there (SDC-002), so it fails here
  if [[ -f $dir/synth.log ]] && grep -H 'SDC-002' "$dir/synth.log" >&2; then
    echo "constraints not applied in $dir" >&2
    exit 1
  fi
  summary=$(cat "$dir/summary.txt")
  if ! [[ $summary =~ ^top\ ([a-z0-9_]+)\ cells\ ([0-9]+)\ boxes\ ([0-9]+)\ area\ ([0-9.]+)\ wns\ (-?[0-9.e+]+)\ tns\ (-?[0-9.e+]+)$ ]]; then
    echo "unparsed summary in $dir: $summary" >&2
    exit 1
  fi
  fields=("${BASH_REMATCH[@]:1}")
  path=$(awk '/^Endpoint /{n++} n==1 && /^Endpoint /{end=$2; sub(/,$/, "", end)} n==1 && /^Startpoint /{start=$2; sub(/,$/, "", start)}
    n==1 && / -> /{depth++} /slack \(/{if (n==1) {print start, end, depth; exit}}' "$dir/timing.rpt")
  if ! [[ $path =~ ^[^\ ]+\ [^\ ]+\ [0-9]+$ ]]; then
    echo "unparsed worst path in $dir/timing.rpt" >&2
    exit 1
  fi
  read -r start end depth <<<"$path"
  printf '%-10s %8s %5s %10s %9s %11s %6s  %s -> %s\n' "${fields[@]}" "$depth" "$start" "$end"
done
