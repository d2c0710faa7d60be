#!/usr/bin/env bash
# usage: dv/mutants/review_faults.sh [TABLE]
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 2
table=${1:-dv/mutants/review_faults.tsv}
out=$root/build/review_faults
rm -rf "$out"
mkdir -p "$out"

status=0
printf '%-6s %-28s %s\n' id test result
while IFS=$'\t' read -r id file line old new test fault; do
  [[ $id =~ ^(CR|DM)-[0-9]+$ ]] || continue
  dir=$out/$id
  mkdir -p "$dir"
  cp -a rtl "$dir/rtl"
  if [[ $(sed -n "${line}p" "$dir/$file") != "$old" ]]; then
    result="not applied: line $line of $file has changed"
    status=1
  else
    NEW=$new N=$line awk 'NR == ENVIRON["N"] { print ENVIRON["NEW"]; next } { print }' \
      "$dir/$file" >"$dir/mutated" && mv "$dir/mutated" "$dir/$file"
    TEST_TIMEOUT=${TEST_TIMEOUT:-300} make test-one T="$test" RTL_DIR="$dir/rtl" TEST_OUT="$dir/tests" \
      >"$dir/make.log" 2>&1
    case $(cat "$dir/tests/$test.rc" 2>/dev/null || echo none) in
      0) result="passed: the test misses the fault"; status=1 ;;
      1) result="failed: caught" ;;
      3) result="timed out: a wall-clock limit catches nothing"; status=1 ;;
      *) result="did not run"; status=1 ;;
    esac
    # a failure counts only if the test passes on the real RTL
    if [[ $result == failed* ]]; then
      TEST_TIMEOUT=${TEST_TIMEOUT:-300} make test-one T="$test" TEST_OUT="$out/baseline" >"$dir/baseline.log" 2>&1
      if [[ $(cat "$out/baseline/$test.rc" 2>/dev/null) != 0 ]]; then
        result="undecided: $test fails on rtl/ as well"
        status=1
      fi
    fi
  fi
  printf '%-6s %-28s %s\n' "$id" "$test" "$result"
done <"$table"
exit $status
