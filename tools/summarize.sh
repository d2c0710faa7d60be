#!/usr/bin/env bash
# usage: summarize.sh [--quiet] OUT_DIR "KNOWN_FAIL" TEST...
set -uo pipefail
quiet=0
if [[ ${1:-} == --quiet ]]; then
  quiet=1
  shift
fi
out=$1 known=" $2 "
shift 2
passed=0 failed=0 known_n=0 fixed=0
declare -A seen=()
for t in "$@"; do
  if [[ -n ${seen[$t]:-} ]]; then
    echo "FAIL  $t (registered twice)"
    failed=$((failed + 1))
    continue
  fi
  seen[$t]=1
  rc=$(cat "$out/$t.rc" 2>/dev/null || echo none)
  case $rc in
    0) why="" ;;
    1) why="test failure" ;;
    2) why="build failure" ;;
    3) why="wall-clock timeout" ;;
    *) why="no result" ;;
  esac
  if [[ $known == *" $t "* ]]; then
    if [[ $rc == 0 ]]; then
      echo "FIXED $t (in KNOWN_FAIL but passed: take it out)"
      fixed=$((fixed + 1))
      passed=$((passed + 1))
    else
      echo "KNOWN $t ($why; $out/$t.log)"
      known_n=$((known_n + 1))
    fi
  elif [[ $rc == 0 ]]; then
    echo "PASS  $t"
    passed=$((passed + 1))
  else
    echo "FAIL  $t ($why; $out/$t.log)"
    failed=$((failed + 1))
  fi
done
if [[ $quiet == 0 ]]; then
  if [[ $known_n -gt 0 || $fixed -gt 0 ]]; then
    echo "known failures: $known_n still failing, $fixed fixed (not counted as failed)"
  fi
  echo "$passed passed, $failed failed"
fi
[[ $failed -eq 0 ]]
