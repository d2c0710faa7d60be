#!/usr/bin/env bash
# tools/run_test.sh: run one simulation test.
#
#   run_test.sh NAME FILELIST TOP SEED "EXTRA ARGS" [RANDINIT_MODULE]
#
# EXTRA ARGS: +plusargs, -G P=V parameter overrides, -D defines (one string, split
# on blanks). RANDINIT_MODULE: start that module from a random two-state state.
# Environment: RTL_DIR (absolute RTL folder; file lists read ${RTL_DIR}),
# TEST_OUT (output folder, default build/tests), TEST_TIMEOUT (wall seconds, 600),
# SIM / SIM_FLAGS (from tools/tools.mk, through make).
#
# Writes TEST_OUT/NAME.log, TEST_OUT/NAME.status (the simulator's status),
# TEST_OUT/NAME.rc (this script's exit code) and TEST_OUT/NAME.cmd.
# Exit: 0 pass; 1 test failure (including the testbench's watchdog, a crash or a
# missing "TEST PASSED"); 2 build failure (compile or elaboration refused);
# 3 wall-clock timeout (a failure, but no verdict on the design).
# A test passes only if the simulator exits 0, the log has the line TEST PASSED,
# and no TEST FAILED, $error, $fatal or assertion failure.
set -uo pipefail

if [[ $# -lt 5 ]]; then
  echo "usage: $0 NAME FILELIST TOP SEED \"EXTRA ARGS\" [RANDINIT_MODULE]" >&2
  exit 2
fi
name=$1 files=$2 top=$3 seed=$4 extra=$5 randinit=${6:-}

root=$(cd "$(dirname "$0")/.." && pwd)
export RTL_DIR=${RTL_DIR:-$root/rtl}
out=${TEST_OUT:-$root/build/tests}
timeout_s=${TEST_TIMEOUT:-600}
read -r -a sim <<<"${SIM:-poppy sim}"
read -r -a sim_flags <<<"${SIM_FLAGS:---timescale 1ns/1ps}"
read -r -a extra_args <<<"$extra"

mkdir -p "$out"
log=$out/$name.log status=$out/$name.status rcfile=$out/$name.rc
rm -f "$log" "$status" "$rcfile"

finish() {
  echo "$1" >"$rcfile"
  exit "$1"
}

if [[ ! -f $files ]]; then
  echo "run_test: $name: no file list $files" | tee "$log" >&2
  finish 2
fi

cmd=("${sim[@]}" "${sim_flags[@]}" -F "$files" --top "$top" --seed "$seed"
  --status "$status" --status-ended "${extra_args[@]}")
if [[ -n $randinit ]]; then
  cmd+=(--two-state="random:$seed" --two-state-module "$randinit")
fi
printf '%q ' "${cmd[@]}" >"$out/$name.cmd"
echo >>"$out/$name.cmd"

cd "$root" || finish 2
timeout --kill-after=10 "$timeout_s" "${cmd[@]}" >"$log" 2>&1 </dev/null
rc=$?

if [[ $rc -eq 124 || $rc -eq 137 ]]; then
  echo "run_test: wall-clock timeout after ${timeout_s}s" >>"$log"
  finish 3
fi
first=$(head -n 1 "$status" 2>/dev/null || true)
if [[ $first == refused* ]]; then
  finish 2
fi
if [[ $rc -ne 0 ]]; then
  finish 1
fi
if grep -Eq '^(ERROR|FATAL)|TEST FAILED|ProcAssertFail|[Aa]ssertion (failed|error)' "$log"; then
  finish 1
fi
if ! grep -Eq '^[[:space:]]*TEST PASSED[[:space:]]*$' "$log"; then
  echo "run_test: no TEST PASSED line" >>"$log"
  finish 1
fi
finish 0
