#!/bin/bash
# Proves a unit's RTL equal to the same unit at an earlier commit.
# Usage: prove_widths.sh [--eqy] NAME [COMMIT]. gold/rtl is the commit's tree
# (45e0e31 unless given) and gate/rtl the working tree. By default Yosys runs
# dv/equiv/NAME.ys, whose equiv passes match registers and ports by name and
# prove every pair; --eqy runs eqy on dv/equiv/NAME.eqy instead, which splits
# the unit into one partition per matched net. EQUIV_BUILD sets the scratch
# folder, EQUIV_JOBS the eqy partitions proved at once and EQUIV_TIMEOUT the
# wall-clock limit in seconds.
set -uo pipefail
cd "$(dirname "$0")/../.."
repo=$PWD
engine=yosys
if [ "${1:-}" = --eqy ]; then
  engine=eqy
  shift
fi
name=${1:?usage: prove_widths.sh [--eqy] NAME [COMMIT]}
commit=${2:-45e0e31}
limit=${EQUIV_TIMEOUT:-1200}
config=$repo/dv/equiv/$name.$([ $engine = eqy ] && echo eqy || echo ys)
[ -e "$config" ] || { echo "$name: no $config" >&2; exit 2; }
dir=${EQUIV_BUILD:-$repo/build/equiv}/$name-$engine
rm -rf "$dir"
mkdir -p "$dir/gold" "$dir/gate"
git archive "$commit" rtl | tar -x -C "$dir/gold" || exit 1
cp -r rtl "$dir/gate/"

cd "$dir"
start=$(date +%s)
if [ $engine = eqy ]; then
  timeout "$limit" eqy -f -j "${EQUIV_JOBS:-2}" -d work "$config" >eqy.log 2>&1
  rc=$?
  grep -q 'DONE (PASS' eqy.log || [ $rc -ne 0 ] || rc=1
  log=eqy.log
else
  timeout "$limit" yosys -q -l yosys.log "$config" >/dev/null 2>&1
  rc=$?
  grep -q 'Equivalence successfully proven' yosys.log || [ $rc -ne 0 ] || rc=1
  log=yosys.log
fi
elapsed=$(($(date +%s) - start))
if [ $rc -eq 0 ]; then
  echo "$name: equal to $commit, proved by $engine in $elapsed s"
elif [ $rc -eq 124 ]; then
  echo "$name: not decided by $engine within $((limit / 60)) minutes"
  rc=1
else
  reason=$(grep -m1 -E 'unproven|Could not prove|ERROR|DONE' "$log" | cut -c1-120)
  echo "$name: not proved by $engine in $elapsed s: ${reason:-no result in $log}"
  rc=1
fi
exit $rc
