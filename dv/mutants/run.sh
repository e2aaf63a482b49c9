#!/bin/bash
# Applies each mutant of dv/mutants/mutants.tsv to a scratch copy of the tree and
# runs its test there. Usage: run.sh [--summary] [ID|UNIT ...], or run.sh --apply
# ID DIR to write a mutated copy of rtl/ to DIR/rtl. MUT_BUILD, MUT_JOBS and
# MUT_TIMEOUT set the scratch folder, parallel runs and the wall-clock limit of one run.
set -uo pipefail
cd "$(dirname "$0")/../.."
repo=$PWD
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
proved=dv/mutants/proved.tsv
out=${MUT_BUILD:-$repo/build/mut}
mkdir -p "$out"
out=$(cd "$out" && pwd)
limit=${MUT_TIMEOUT:-1800}
jobs=${MUT_JOBS:-$(($(nproc) / 2 > 0 ? $(nproc) / 2 : 1))}
export MUT_BUILD=$out MUT_TIMEOUT=$limit

row() {
  awk -F'\t' -v id="$1" '$1 == id' "$table"
}

# Mutated copy of rtl/ in $2; prints the line used, or nothing when the line no longer holds the row's text
apply() {
  local id=$1 dir=$2 unit file line old new test at
  IFS=$'\t' read -r id unit file line old new test < <(row "$id")
  mkdir -p "$dir"
  rm -rf "$dir/rtl"
  cp -r rtl "$dir/"
  # The row names its line exactly; relocate.py moves rows after an RTL change
  at=$line
  [ "$(sed -n "${line}p" "$file")" = "$old" ] || return 0
  NEW=$new perl -i -pe 'BEGIN { $at = shift @ARGV } $_ = "$ENV{NEW}\n" if $. == $at' "$at" "$dir/$file"
  echo "$at"
}

# Scratch copy of the tree, sharing one Python environment for the top-level tests
make_tree() {
  local dir=$1
  rm -rf "$dir"
  mkdir -p "$dir/tree/build"
  cp -r Makefile rtl dv tools "$dir/tree/"
  ln -s "$out/venv" "$dir/tree/build/venv"
}

# passed, failed, timeout or no-build
run_test() {
  local dir=$1 target=$2 tests="" files=rtl/build_default.f rc
  # A top-level row names its tests after a colon, separated by commas, and its
  # build in the target (top-event-dp1); large jobs run on the layout build
  if [[ $target == top-event*:* ]]; then
    tests=${target#*:}
    tests=${tests//,/ }
    target=${target%%:*}
  fi
  case $target in
    top-event-fstep) files=rtl/build_layout.f ;;
    top-event-*) files=rtl/build_${target#top-event-}.f ;;
  esac
  if [[ $target == top-event* ]]; then
    # The top-level tests compile once per test, so lint finds a build error first
    (cd "$dir/tree" && verilator --lint-only -Wno-fatal -Wno-lint -Wno-style -f $files \
      --top-module mk_engine) >"$dir/build.log" 2>&1 || { echo no-build; return; }
  fi
  timeout "$limit" make -C "$dir/tree" "$target" BUILD=build JOBS=2 SEED=1 ${tests:+TOP_TESTS="$tests"} \
    ${tests:+FSTEP_TESTS="$tests"} ${AGU_VECTORS:+AGU_VECTORS="$AGU_VECTORS"} >"$dir/log" 2>&1
  rc=$?
  if [ $rc -eq 124 ]; then echo timeout
  elif [ $rc -eq 0 ]; then echo passed
  elif [[ $target != top-event* ]] && [ ! -x "$dir/tree/build/unit/${target#unit-}/sim" ]; then echo no-build
  else echo failed
  fi
}

case "${1:-}" in
  --apply)
    [ -n "$(row "$2")" ] || { echo "no row $2" >&2; exit 2; }
    at=$(apply "$2" "$3")
    [ -n "$at" ] || { echo "row $2: line gone" >&2; exit 1; }
    exit 0
    ;;

  # One mutant: id, unit, file:line, outcome, first failure
  --one)
    IFS=$'\t' read -r id unit file line old new test < <(row "$2")
    dir=$out/$id
    make_tree "$dir"
    at=$(apply "$id" "$dir/tree")
    if [ -z "$at" ]; then
      printf '%s\t%s\t%s:%s\tline-gone\t\n' "$id" "$unit" "$file" "$line"
      exit 0
    fi
    start=$(date +%s)
    result=$(run_test "$dir" "$test")
    case $result in
      failed) result=killed ;;
      passed) result=survived ;;
    esac
    why=$(grep -h -E '%Error|%Fatal|MISMATCH|FAIL|[Ww]atchdog|differs|timed out' "$dir/log" \
      "$dir"/tree/build/top/*.log 2>/dev/null | grep -v 'Verilog \$stop' | head -1 | cut -c1-100)
    printf '%s\t%s\t%s:%s\t%s\t%s s\t%s\n' "$id" "$unit" "$file" "$at" "$result" \
      "$(($(date +%s) - start))" "$why"
    exit 0
    ;;

  # One test on the unmutated tree
  --base)
    dir=$out/base-${2//[:,]/-}
    make_tree "$dir"
    start=$(date +%s)
    result=$(run_test "$dir" "$2")
    printf 'baseline\t%s\t%s\t%s s\n' "$2" "$result" "$(($(date +%s) - start))"
    exit 0
    ;;
esac

# Rows selected by id or unit, all by default. --summary only reports the last run again.
summary_only=0
if [ "${1:-}" = --summary ]; then
  summary_only=1
  shift
fi
ids=$(grep -v '^#' "$table" | awk -F'\t' -v sel=" $* " 'sel == "  " || index(sel, " " $1 " ") || index(sel, " " $2 " ") { print $1 }')
tests=$(grep -v '^#' "$table" | awk -F'\t' -v ids=" $(echo $ids) " 'index(ids, " " $1 " ") { print $7 }' | sort -u)

# Baselines and mutants share one queue, the slowest builds first
rank() {
  case $1 in
    unit-bu) echo 0 ;;
    unit-agu) echo 1 ;;
    top-event*) echo 2 ;;
    *) echo 3 ;;
  esac
}

if [ $summary_only = 0 ]; then
  date +%s >"$out/start"
  if echo "$tests" | grep -q "^top-event" && [ ! -e "$out/venv/.done" ]; then
    make BUILD="$out" "$out/venv/.done" >"$out/venv.log" 2>&1 || { cat "$out/venv.log"; exit 1; }
  fi
  # Every address generator run shares one set of vectors: those of make test
  # when they are newer than the schedule model, else a set made here
  if echo "$tests" | grep -q "^unit-agu$"; then
    if [ -z "${AGU_VECTORS:-}" ] || [ ! "$AGU_VECTORS/.done" -nt dv/unit/agu/schedule.py ]; then
      AGU_VECTORS=$out/agu-vectors
      if [ ! "$AGU_VECTORS/.done" -nt dv/unit/agu/schedule.py ]; then
        python3 dv/unit/agu/schedule.py --vectors "$AGU_VECTORS" >"$out/agu-vectors.log" 2>&1 &&
          touch "$AGU_VECTORS/.done" || { cat "$out/agu-vectors.log"; exit 1; }
      fi
    fi
    export AGU_VECTORS
  fi
  {
    for t in $tests; do printf '%s\t--base %s\n' "$(rank "$t")" "$t"; done
    for id in $ids; do printf '%s\t--one %s\n' "$(rank "$(row "$id" | cut -f7)")" "$id"; done
  } | sort -s -k1,1n | cut -f2- | xargs -r -P "$jobs" -L 1 "$0" >"$out/runs.tsv"
  date +%s >"$out/end"
fi

# A mutant whose test fails unmutated has no result
grep '^baseline' "$out/runs.tsv" | sort
grep -v '^baseline' "$out/runs.tsv" | sort -n |
  awk -F'\t' -v OFS='\t' -v table="$table" '
    BEGIN { while ((getline line < table) > 0) if (line !~ /^#/) { split(line, f, "\t"); test[f[1]] = f[7] } }
    NR == FNR { if ($1 == "baseline" && $3 != "passed") broken[$2] = 1; next }
    !($1 in test) { next }
    broken[test[$1]] { $4 = "no-baseline" }
    { print }' "$out/runs.tsv" - >"$out/results.tsv"

# Survivors and time-outs must be proved or waived, at most two waived
awk -F'\t' -v OFS='\t' '
  FILENAME ~ /proved/ { if ($0 !~ /^#/) proved[$1] = 1; next }
  FILENAME ~ /waivers/ { if ($0 !~ /^#/) waived[$1] = 1; next }
  { how = "" }
  ($4 == "survived" || $4 == "timeout") && proved[$1] { how = "proved" }
  ($4 == "survived" || $4 == "timeout") && waived[$1] { how = "waived" }
  { print $1, $2, $3, $4, how, $5, $6 }' "$proved" "$waivers" "$out/results.tsv" >"$out/outcomes.tsv"
cat "$out/outcomes.tsv"

count() { awk -F'\t' -v k="$1" -v h="${2:-}" '$4 == k && (h == "" || $5 == h)' "$out/outcomes.tsv" | wc -l; }
echo "time: $(($(cat "$out/end") - $(cat "$out/start"))) s with $jobs jobs"
printf 'mutants: %d killed, %d survived (%d proved, %d waived), %d no-build, %d timeout' \
  "$(count killed)" "$(count survived)" "$(count survived proved)" "$(count survived waived)" \
  "$(count no-build)" "$(count timeout)"
other=$(awk -F'\t' '$4 !~ /^(killed|survived|no-build|timeout)$/' "$out/outcomes.tsv" | wc -l)
[ "$other" = 0 ] && echo || echo ", $other without a result"

status=0
[ "$(grep -vc '^#' "$waivers")" -le 2 ] || { echo "more than two waivers"; status=1; }
# Survivors listed in open.tsv are known issues: reported, not failed
known=$(grep -v '^#' dv/mutants/open.tsv | cut -f1 | tr '\n' ' ')
open=$(awk -F'\t' -v known=" $known" '($4 == "survived" || $4 == "timeout") && $5 == "" &&
  index(known " ", " " $1 " ") == 0 { print $1 }' "$out/outcomes.tsv")
listed=$(awk -F'\t' -v known=" $known" '($4 == "survived" || $4 == "timeout") && $5 == "" &&
  index(known " ", " " $1 " ") > 0 { print $1 }' "$out/outcomes.tsv")
[ -z "$listed" ] || echo "open survivors, listed as known issues: $(echo $listed)"
[ -z "$open" ] || { echo "survivors or time-outs neither proved nor waived: $(echo $open)"; status=1; }
bad=$(awk -F'\t' '$4 !~ /^(killed|survived|timeout)$/ { print $1 "(" $4 ")" }' "$out/outcomes.tsv")
[ -z "$bad" ] || { echo "rows without a verdict: $(echo $bad)"; status=1; }
exit $status
