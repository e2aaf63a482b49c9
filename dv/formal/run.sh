#!/bin/bash
# Runs the proofs under dv/formal in parallel and fails on any that does not pass.
# Usage: run.sh BUILD_DIR [JOBS] [ci|deep|all]
#
# Every .sby file below this folder is a CI proof unless deep.txt lists it.
# Each proof stops at the timeout of its own [options] (600 s if it names
# none), and the runner kills it 60 s after that. A proof passes only on
# DONE (PASS): undecided, timed-out, failed and broken proofs all fail.
set -uo pipefail
here=$(cd "$(dirname "$0")" && pwd)
build=$(mkdir -p "${1:-build/formal}" && cd "${1:-build/formal}" && pwd)
jobs=${2:-3}
set_name=${3:-ci}

case $set_name in
  ci | deep | all) ;;
  *)
    echo "run.sh: unknown proof set '$set_name'" >&2
    exit 2
    ;;
esac

for tool in sby yosys yosys-smtbmc yices-smt2 yosys-abc; do
  if ! command -v "$tool" >/dev/null; then
    echo "run.sh: required tool '$tool' is not installed" >&2
    exit 1
  fi
done

# Deep proofs, by path below this folder
deep=()
while read -r line; do
  line=${line%%#*}
  line=$(echo "$line" | xargs)
  [ -n "$line" ] || continue
  if [ ! -f "$here/$line" ]; then
    echo "run.sh: deep.txt lists $line, which does not exist" >&2
    exit 1
  fi
  deep+=("$line")
done <"$here/deep.txt"

is_deep() {
  local entry
  for entry in "${deep[@]}"; do
    [ "$entry" = "$1" ] && return 0
  done
  return 1
}

proofs=()
while read -r path; do
  rel=${path#"$here"/}
  if is_deep "$rel"; then
    [ "$set_name" = ci ] && continue
  else
    [ "$set_name" = deep ] && continue
  fi
  proofs+=("$rel")
done < <(find "$here" -name '*.sby' | sort)

if [ ${#proofs[@]} -eq 0 ]; then
  echo "run.sh: no proofs in set '$set_name'" >&2
  exit 1
fi

prove() {
  local rel=$1 sby name log mode depth limit result reached seconds start
  sby=$here/$rel
  name=$(echo "${rel%.sby}" | tr '/' '-')
  log=$build/$name.log
  mode=$(sed -n 's/^mode *//p' "$sby" | head -1)
  depth=$(sed -n 's/^depth *//p' "$sby" | head -1)
  limit=$(sed -n 's/^timeout *//p' "$sby" | head -1)
  limit=${limit:-600}
  start=$(date +%s)
  (cd "$(dirname "$sby")" && timeout $((limit + 60)) sby -f -d "$build/$name" "$(basename "$sby")" >"$log" 2>&1)
  seconds=$(($(date +%s) - start))
  result=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$log" | tail -1)
  if [ "$result" != PASS ]; then
    reached=$(sed -n 's/.*Checking assertions in step \([0-9]*\).*/\1/p' "$log" | tail -1)
    result="FAIL (${result:-KILLED}${reached:+, reached step $reached})"
  fi
  printf '%-28s %-6s %-6s %s, %s s\n' "$name" "${mode:-?}" "${depth:-none}" "$result" "$seconds"
}
export -f prove
export build here

printf '%s\n' "${proofs[@]}" | xargs -P "$jobs" -I{} bash -c 'prove {}' | tee "$build/summary-$set_name.txt"
passed=$(grep -c ' PASS, ' "$build/summary-$set_name.txt")
failed=$(grep -vc ' PASS, ' "$build/summary-$set_name.txt")
echo "formal $set_name: $passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -eq ${#proofs[@]} ]
