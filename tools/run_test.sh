#!/usr/bin/env bash
# usage: run_test.sh NAME FILELIST TOP SEED "EXTRA ARGS" [RANDINIT_MODULE]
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
read -r -a sim_flags <<<"${SIM_FLAGS:---timescale 1ns/1ps --threads 1 --build-threads 1}"
read -r -a extra_args <<<"$extra"

mkdir -p "$out"
log=$out/$name.log status=$out/$name.status rcfile=$out/$name.rc

# With TEST_ONCE=1 a run that the mutant runner has already made into the same
# folder, under the same lock, is kept and not made again.
if [[ ${TEST_ONCE:-0} == 1 ]]; then
  exec 9>"$out/$name.lock"
  flock 9
  if [[ -f $rcfile ]]; then
    exit "$(cat "$rcfile")"
  fi
fi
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
timeout --kill-after=10 "$timeout_s" "${cmd[@]}" >"$log" 2>&1 </dev/null 9>&-
rc=$?
# processor time of the run; times writes to a file, because in a pipe it runs
# in a subshell, which has no children
times >"$out/$name.times"
tail -n 1 "$out/$name.times" >"$out/$name.cpu"
rm -f "$out/$name.times"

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
