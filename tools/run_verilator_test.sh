#!/usr/bin/env bash
# usage: run_verilator_test.sh NAME BINARY SEED "PLUSARGS"
# Runs one test on a testbench built by Verilator and writes NAME.rc as
# tools/run_test.sh does: 0 pass, 1 test failure, 2 build failure, 3 timeout.
set -uo pipefail
(( $# == 4 )) || { echo "usage: $0 NAME BINARY SEED \"PLUSARGS\"" >&2; exit 2; }
name=$1 binary=$2 seed=$3 plusargs=$4

out=${TEST_OUT:?TEST_OUT is not set}
timeout_s=${TEST_TIMEOUT:-600}
read -r -a args <<<"$plusargs"
mkdir -p "$out"
log=$out/$name.log rcfile=$out/$name.rc
rm -f "$log" "$rcfile"

finish() {
  echo "$1" >"$rcfile"
  exit "$1"
}

if [[ ! -x $binary ]]; then
  echo "run_verilator_test: $name: no testbench $binary" | tee "$log" >&2
  finish 2
fi

cmd=("$binary" "+verilator+seed+$seed" "${args[@]}")
printf '%q ' "${cmd[@]}" >"$out/$name.cmd"
echo >>"$out/$name.cmd"

timeout --kill-after=10 "$timeout_s" "${cmd[@]}" >"$log" 2>&1 </dev/null
rc=$?
# times must run in this shell, because a pipeline's subshell has no children to count
times >"$out/$name.times"
tail -n 1 "$out/$name.times" >"$out/$name.cpu"
rm -f "$out/$name.times"

if [[ $rc -eq 124 || $rc -eq 137 ]]; then
  echo "run_verilator_test: wall-clock timeout after ${timeout_s}s" >>"$log"
  finish 3
fi
if [[ $rc -ne 0 ]]; then
  finish 1
fi
if grep -Eq '^%(Error|Warning)|^\[[0-9]+\] %Error|TEST FAILED|Assertion failed' "$log"; then
  finish 1
fi
if ! grep -Eq '^[[:space:]]*TEST PASSED[[:space:]]*$' "$log"; then
  echo "run_verilator_test: no TEST PASSED line" >>"$log"
  finish 1
fi
finish 0
