#!/bin/bash
# Applies each mutant of dv/mutants/mutants.tsv to a scratch copy of the tree and
# runs its test there. Usage: run.sh [ID|UNIT ...]. MUT_BUILD, MUT_JOBS and
# MUT_TIMEOUT set the scratch folder, parallel rows and the wall-clock limit.
# Rows whose test is `top` run only with MUT_TOP=1, and MUT_BASELINE=0 skips the
# unmutated runs.
set -uo pipefail
cd "$(dirname "$0")/../.."
repo=$PWD
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
out=${MUT_BUILD:-$repo/build/mut}
limit=${MUT_TIMEOUT:-2400}
export MUT_BUILD=$out MUT_TIMEOUT=$limit

# Scratch copy of the tree
make_tree() {
  local dir=$1
  rm -rf "$dir"
  mkdir -p "$dir/tree"
  cp -r Makefile rtl dv tools "$dir/tree/"
}

run_test() {
  local dir=$1 target=$2 unit=${2#unit-}
  timeout "$limit" make -C "$dir/tree" "$target" BUILD=build JOBS=2 SEED=1 >"$dir/log" 2>&1
  local rc=$?
  if [ $rc -eq 124 ]; then echo timeout
  elif [ $rc -eq 0 ]; then echo passed
  elif [ "$target" != top ] && [ ! -x "$dir/tree/build/unit/$unit/sim" ]; then echo no-build
  else echo failed
  fi
}

# One row: id, unit, file, line, old, new, test
if [ "${1:-}" = --one ]; then
  IFS=$'\t' read -r id unit file line old new test < <(awk -F'\t' -v id="$2" '$1 == id' "$table")
  dir=$out/$id
  if [ "$test" = top ] && [ "${MUT_TOP:-0}" != 1 ]; then
    printf '%s\t%s\t%s:%s\tskipped\tneeds the top-level test\n' "$id" "$unit" "$file" "$line"
    exit 0
  fi
  if [ -e "$out/base-$test.failed" ]; then
    printf '%s\t%s\t%s:%s\tno-baseline\t%s fails unmutated\n' "$id" "$unit" "$file" "$line" "$test"
    exit 0
  fi
  make_tree "$dir"
  # The line may have moved: its old text must then occur exactly once
  at=$line
  if [ "$(sed -n "${line}p" "$file")" != "$old" ]; then
    at=$(grep -n -F -x -- "$old" "$file" | cut -d: -f1)
    if [ "$(echo "$at" | grep -c .)" != 1 ]; then
      printf '%s\t%s\t%s:%s\tline-gone\n' "$id" "$unit" "$file" "$line"
      exit 0
    fi
  fi
  NEW=$new perl -i -pe 'BEGIN { $at = shift @ARGV } $_ = "$ENV{NEW}\n" if $. == $at' "$at" "$dir/tree/$file"
  result=$(run_test "$dir" "$test")
  case $result in
    failed) result=killed ;;
    passed) result=survived ;;
  esac
  why=$(grep -E '%Error|%Fatal|MISMATCH|FAIL|[Ww]atchdog|differs|timed out' "$dir/log" | grep -v -m1 'Verilog \$stop' | cut -c1-100)
  printf '%s\t%s\t%s:%s\t%s\t%s\n' "$id" "$unit" "$file" "$at" "$result" "$why"
  exit 0
fi

if [ "${1:-}" = --base ]; then
  make_tree "$out/base-$2"
  result=$(run_test "$out/base-$2" "$2")
  [ "$result" = passed ] || touch "$out/base-$2.failed"
  printf 'baseline\t%s\t%s\n' "$2" "$result"
  exit 0
fi

# Rows selected by id or unit, all by default
mkdir -p "$out"
rm -f "$out"/base-*.failed
ids=$(grep -v '^#' "$table" | awk -F'\t' -v sel=" $* " 'sel == "  " || index(sel, " " $1 " ") || index(sel, " " $2 " ") { print $1 }')
tests=$(grep -v '^#' "$table" | awk -F'\t' -v ids=" $(echo $ids) " 'index(ids, " " $1 " ") && $7 != "top" { print $7 }' | sort -u)
start=$(date +%s)
[ "${MUT_BASELINE:-1}" = 0 ] || printf '%s\n' $tests | xargs -r -P "${MUT_JOBS:-4}" -I{} "$0" --base {}
printf '%s\n' $ids | xargs -r -P "${MUT_JOBS:-4}" -I{} "$0" --one {} | sort -n | tee "$out/results.tsv"

killed=$(awk -F'\t' '$4 == "killed"' "$out/results.tsv" | wc -l)
survived=$(awk -F'\t' '$4 == "survived"' "$out/results.tsv" | wc -l)
nobuild=$(awk -F'\t' '$4 == "no-build"' "$out/results.tsv" | wc -l)
echo "time: $(($(date +%s) - start)) s"
echo "mutants: $killed killed, $survived survived, $nobuild no-build"
awk -F'\t' '$4 ~ /timeout|line-gone|no-baseline/ { n[$4]++ } END { for (k in n) printf "%s: %d\n", k, n[k] }' "$out/results.tsv"

# Survivors and time-outs are not kills: each must be waived, and at most two may be
[ "$(grep -vc '^#' "$waivers")" -le 2 ] || { echo "more than two waivers"; exit 1; }
open=$(awk -F'\t' 'NR == FNR { if ($0 !~ /^#/) waived[$1] = 1; next } ($4 == "survived" || $4 == "timeout") && !waived[$1] { print $1 }' "$waivers" "$out/results.tsv")
[ -z "$open" ] || { echo "unwaived survivors or time-outs: $(echo $open)"; exit 1; }
