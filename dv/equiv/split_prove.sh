#!/bin/bash
# Proves a module that was split in two equal to the same module before the split, with eqy.
# Usage: split_prove.sh NAME (seq_table). The gold side is the rtl/ of SPLIT_GOLD
# (default the commit on the proof script's "# Gold:" line, else aa943bc), the gate side the
# working tree's rtl/. EQUIV_BUILD sets the scratch folder,
# PROVE_JOBS the partitions proved at once, PROVE_TIMEOUT the limit in seconds.
set -uo pipefail
cd "$(dirname "$0")/../.."
repo=$PWD
name=${1:?usage: split_prove.sh NAME}
config=$repo/dv/equiv/split_$name.eqy
[ -e "$config" ] || { echo "split_$name: no proof script" >&2; exit 2; }
gold_line=$(sed -n 's/^# Gold: *\([0-9a-f]*\).*/\1/p' "$config" | head -1)
gold=${SPLIT_GOLD:-${gold_line:-aa943bc}}
limit=${PROVE_TIMEOUT:-3600}
dir=${EQUIV_BUILD:-$repo/build/equiv}/split_$name
rm -rf "$dir"
mkdir -p "$dir/gold" "$dir/gate"
git archive "$gold" rtl | tar -x -C "$dir/gold" || exit 1
cp -r rtl "$dir/gate/"

cd "$dir"
start=$(date +%s)
timeout "$limit" eqy -f -j "${PROVE_JOBS:-4}" -d work "$config" >eqy.log 2>&1
rc=$?
elapsed=$(($(date +%s) - start))
if [ $rc -eq 0 ] && grep -q 'DONE (PASS' eqy.log; then
  echo "split_$name: proved equal to $gold in $elapsed s"
elif [ $rc -eq 124 ]; then
  echo "split_$name: not decided within $((limit / 60)) minutes"
  rc=1
else
  reason=$(grep -m1 -E 'Could not prove|ERROR|DONE' eqy.log | cut -c1-120)
  echo "split_$name: not proved in $elapsed s: $reason"
  rc=1
fi
exit $rc
