#!/usr/bin/env bash
# Prints a line for each layout run from its sign-off report and the router's log;
# fails on a missing report, an unparsed line or a failed check of any run.
set -uo pipefail
keys=(cells macros area_um2 nets unrouted setup_WC hold_WC setup_BC hold_BC drc unconstrained_ports)
format='%-14s %7s %6s %9s %7s %8s %9s %8s %9s %8s %5s %9s %8s %7s\n'
printf "$format" unit cells macros area_um2 nets unrouted setup_WC hold_WC setup_BC hold_BC drc route_drc no_delay minutes
failed=0

# Wall minutes of a run's synthesis and flow, from the time files of the make target
minutes() {
  local total=0 file seconds
  for file in "$1/syn/time.txt" "$1/time.txt"; do
    seconds=$(awk '/^elapsed_s/ {print $2}' "$file" 2>/dev/null)
    [[ $seconds =~ ^[0-9]+(\.[0-9]+)?$ ]] || { echo -; return; }
    total=$(awk -v a="$total" -v b="$seconds" 'BEGIN {print a + b}')
  done
  awk -v s="$total" 'BEGIN {printf "%.1f", s / 60}'
}

# One run; returns non-zero on a missing or unparsed file, after its message
check_run() {
  local dir=$1 top base report route_log file key field rest route_drc bad=0
  top=$(basename "$dir")
  base="$dir/reports/asap7/$top/base"
  report="$base/signoff.rpt"
  route_log="$dir/logs/asap7/$top/base/5_2_route.log"
  for file in "$report" "$route_log"; do
    [[ -s $file ]] || { echo "$top: missing $file" >&2; return 1; }
  done
  declare -A value=()
  while read -r key field rest; do
    if [[ -n ${rest:-} || ! ${field:-} =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
      echo "$top: unparsed line in $report: $key ${field:-} ${rest:-}" >&2
      return 1
    fi
    value[$key]=$field
  done <"$report"
  for key in "${keys[@]}"; do
    [[ -n ${value[$key]:-} ]] || { echo "$top: no $key in $report" >&2; return 1; }
  done

  # The router's own count after its last iteration (DRT-0199)
  route_drc=$(awk '/DRT-0199/ {n = $NF; sub(/\.$/, "", n)} END {print n}' "$route_log")
  [[ $route_drc =~ ^[0-9]+$ ]] || { echo "$top: no violation count in $route_log" >&2; return 1; }
  grep -q 'DRT-0198' "$route_log" || { echo "$top: detailed route did not complete" >&2; return 1; }

  printf "$format" "$top" "${value[cells]}" "${value[macros]}" "${value[area_um2]}" "${value[nets]}" \
    "${value[unrouted]}" "${value[setup_WC]}" "${value[hold_WC]}" "${value[setup_BC]}" "${value[hold_BC]}" \
    "${value[drc]}" "$route_drc" "${value[unconstrained_ports]}" "$(minutes "$dir")"
  if ((value[unrouted] != 0 || value[drc] != 0 || route_drc != 0)); then
    echo "$top: unrouted nets or design-rule violations" >&2
    bad=1
  fi
  if ((value[unconstrained_ports] != 0)); then
    echo "$top: ${value[unconstrained_ports]} ports without an early or a late delay ($base/6_port_delays.rpt)" >&2
    bad=1
  fi
  for key in setup_WC hold_WC setup_BC hold_BC; do
    if [[ ${value[$key]} == -* ]]; then
      echo "$top: negative $key slack" >&2
      bad=1
    fi
  done
  return $bad
}

for dir in "$@"; do
  check_run "$dir" || failed=1
done
exit $failed
