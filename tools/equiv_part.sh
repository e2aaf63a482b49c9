#!/usr/bin/env bash
# One part of a unit synthesized with kept modules: gatesyn ref of the RTL
# module with the kept modules below it as boxes, the part cut out of the
# netlist, and an eqcheck job of mode replace between them.
#   equiv_part.sh OUT NETLIST TOP PATH MODULE PARAMS FILELIST
# EQ_KEEP lists the kept modules, EQ_LIB_FILES the libraries, EQ_THREADS and
# EQ_BUDGET_S the job's threads and wall budget, EQ_RSS_GB its memory budget.
set -u
out=$1 netlist=$2 top=$3 path=$4 module=$5 params=$6 filelist=$7

rm -rf "$out" && mkdir -p "$out/in"
boxes=()
for keep in $EQ_KEEP; do
  [ "$keep" = "$module" ] || boxes+=(--blackbox "$keep")
done
overrides=()
for param in ${params//,/ }; do
  overrides+=(-G "$param")
done
libs=()
for lib in $EQ_LIB_FILES; do
  libs+=(--lib "$lib")
done

gatesyn ref --top "$module" "${overrides[@]}" "${libs[@]}" "${boxes[@]}" --boxes-by-parameters --hierarchical \
  --ignore-assertions --findings "$out/in/findings.txt" -f "$filelist" -o "$out/in/ref.v" >"$out/ref.log" 2>&1 \
  || { tail -20 "$out/ref.log"; exit 1; }
python3 syn/netlist_part.py cut "$netlist" "$path" --top "$top" --boxes "$out/in/ref.v.boxes" \
  --reference "$out/in/ref.v" --name "$module" --params "$params" --record "$out/record.json" \
  -o "$out/in/net.v" || exit 1

lib_list=$(printf "'%s', " $EQ_LIB_FILES)
printf '%s\n' "input_paths:" "  - ['in/ref.v', 'in/ref.v.boxes']" "  - ['in/net.v', 'in/ref.v.boxes']" \
  "verilog_design1_top: '$module'" "verilog_design2_top: '$module'" "liberty_files: [${lib_list%, }]" \
  "mode: replace" "golden_x: free" "coarse_cells: true" "clock: ['clk_i']" \
  "threads: $EQ_THREADS" "budget_wall_s: $EQ_BUDGET_S" "budget_rss_gb: $EQ_RSS_GB" \
  "report_json: report.json" >"$out/job.yaml"

cd "$out" || exit 1
/usr/bin/time -f 'elapsed_s %e peak_kib %M' -o time.txt eqcheck --config job.yaml >eqcheck.log 2>&1
status=$?
grep -m1 'Verdict' eqcheck.log || tail -3 eqcheck.log
echo "eqcheck $module ($path) exit $status, $(cat time.txt | tail -1)"
if [ $status -ne 0 ]; then
  exit 1
fi
mv record.json proved.json
