#!/bin/bash
# Proves a unit with the shared RAM FIFO equal to the same unit before the change, with eqy.
# Usage: fifo_prove.sh UNIT (dma_pack, twg_queue, swr or crr). The gold side is the rtl/ of
# FIFO_GOLD (default 45e0e31), the gate side the working tree's rtl/. EQUIV_BUILD sets the
# scratch folder, PROVE_JOBS the partitions proved at once, PROVE_TIMEOUT the limit in seconds.
set -uo pipefail
cd "$(dirname "$0")/../.."
repo=$PWD
unit=${1:?usage: fifo_prove.sh UNIT}
config=$repo/dv/equiv/fifo_$unit.eqy
[ -e "$config" ] || { echo "fifo_$unit: no proof script" >&2; exit 2; }
gold=${FIFO_GOLD:-45e0e31}
limit=${PROVE_TIMEOUT:-1800}
dir=${EQUIV_BUILD:-$repo/build/equiv}/fifo_$unit
rm -rf "$dir"
mkdir -p "$dir/gold" "$dir/gate"
git archive "$gold" rtl | tar -x -C "$dir/gold" || exit 1
cp -r rtl "$dir/gate/"

cd "$dir"
start=$(date +%s)
timeout "$limit" eqy -f -j "${PROVE_JOBS:-2}" -d work "$config" >eqy.log 2>&1
rc=$?
elapsed=$(($(date +%s) - start))
if [ $rc -eq 0 ] && grep -q 'DONE (PASS' eqy.log; then
  echo "fifo_$unit: proved equal to $gold in $elapsed s"
elif [ $rc -eq 124 ]; then
  echo "fifo_$unit: not decided within $((limit / 60)) minutes"
  rc=1
else
  reason=$(grep -m1 -E 'Could not prove|ERROR|DONE' eqy.log | cut -c1-120)
  echo "fifo_$unit: not proved in $elapsed s: $reason"
  rc=1
fi
exit $rc
