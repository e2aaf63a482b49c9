#!/bin/bash
# Proves a mutant equivalent to the design, with eqy by dv/mutants/eqy/ID.eqy or with
# sby by dv/mutants/miter/ID.sby, a miter of both sides from reset. The gold side is
# rtl/, the gate side a copy with the row applied, and the script reads both from the
# scratch folder. Each side also gets ports/, every module's header as an empty black
# box, for proofs of a parent whose children need not be read whole. Usage: prove.sh
# ID. MUT_BUILD sets the scratch folder, PROVE_JOBS the partitions proved at once and
# PROVE_TIMEOUT the wall-clock limit in seconds.
set -uo pipefail
cd "$(dirname "$0")/../.."
repo=$PWD
id=${1:?usage: prove.sh ID}
config=$repo/dv/mutants/eqy/$id.eqy
[ -e "$config" ] || config=$repo/dv/mutants/miter/$id.sby
limit=${PROVE_TIMEOUT:-1800}
[ -e "$config" ] || { echo "row $id: no proof script" >&2; exit 2; }
out=${MUT_BUILD:-$repo/build/mut}
dir=$out/prove/$id
rm -rf "$dir"
mkdir -p "$dir/gold"
cp -r rtl "$dir/gold/"
cp dv/mutants/eqy/*.sv dv/mutants/miter/*.v "$dir/" 2>/dev/null
dv/mutants/run.sh --apply "$id" "$dir/gate" >/dev/null || exit 1
modules=$(ls rtl/mk_*.sv | xargs -n 1 basename | sed 's/\.sv$//' | grep -v '_pkg$')
for side in gold gate; do
  dv/mutants/ports.pl "$dir/$side/rtl" "$dir/$side/ports" $modules || exit 1
done

cd "$dir"
start=$(date +%s)
if [[ $config == *.sby ]]; then
  # The miter's files are named relative to the scratch folder
  log=sby.log
  cp "$config" .
  timeout "$limit" sby -f -d work "$(basename "$config")" >$log 2>&1
else
  log=eqy.log
  timeout "$limit" eqy -f -j "${PROVE_JOBS:-$(nproc)}" -d work "$config" >$log 2>&1
fi
rc=$?
elapsed=$(($(date +%s) - start))
if [ $rc -eq 0 ] && grep -q 'DONE (PASS' $log; then
  echo "row $id: proved equivalent in $elapsed s"
elif [ $rc -eq 124 ]; then
  echo "row $id: not decided within $((limit / 60)) minutes"
  rc=1
else
  reason=$(grep -m1 -E 'Could not prove|ERROR|DONE' $log | cut -c1-120)
  echo "row $id: not proved in $elapsed s: $reason"
  rc=1
fi
exit $rc
