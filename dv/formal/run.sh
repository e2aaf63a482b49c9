#!/bin/bash
# Runs every proof under dv/formal, each for at most FORMAL_TIMEOUT seconds (3600).
# Usage: run.sh [BUILD_DIR] [JOBS]
set -uo pipefail
here=$(cd "$(dirname "$0")" && pwd)
build=$(mkdir -p "${1:-build/formal}" && cd "${1:-build/formal}" && pwd)
jobs=${2:-4}

prove() {
  local sby=$1 name log depth result reached seconds
  name=$(basename "$sby" .sby)
  log=$build/$name.log
  depth=$(sed -n 's/^depth *//p' "$sby")
  (cd "$(dirname "$sby")" && timeout "${FORMAL_TIMEOUT:-3600}" sby -f -d "$build/$name" "$(basename "$sby")" >"$log" 2>&1)
  result=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$log" | tail -1)
  seconds=$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' "$log" | tail -1)
  if [ "$result" != PASS ]; then
    reached=$(sed -n 's/.*Checking assertions in step \([0-9]*\).*/\1/p' "$log" | tail -1)
    result="FAIL (${result:-ERROR}${reached:+, reached step $reached})"
  fi
  printf '%-20s %-8s %s, %s s\n' "$name" "${depth:-full}" "$result" "${seconds:-?}"
}
export -f prove
export build

find "$here" -name '*.sby' | sort | xargs -P "$jobs" -I{} bash -c 'prove {}' | tee "$build/summary.txt"
passed=$(grep -c ' PASS,' "$build/summary.txt")
failed=$(grep -vc ' PASS,' "$build/summary.txt")
echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
