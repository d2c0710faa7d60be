#!/usr/bin/env bash
# Usage: run_sby.sh SBY_FILE WORKDIR SECONDS
# Runs one proof and prints each property's status. Only a proof whose every
# task ends in PASS passes, so a failure, a time-out, an error or an unknown
# result fails the target.
set -u -o pipefail

sby_file=$1
workdir=$2
limit=$3
name=$(basename "$sby_file" .sby)

for tool in sby yosys yices-smt2; do
  command -v "$tool" > /dev/null || { echo "$name: $tool is not installed" >&2; exit 1; }
done
[[ -f $sby_file ]] || { echo "$name: $sby_file is missing" >&2; exit 1; }

mkdir -p "$(dirname "$workdir")"
log=$workdir.log
start=$(date +%s)
TMPDIR=/tmp timeout --kill-after=10 "$limit" sby -f -d "$workdir" "$sby_file" > "$log" 2>&1
rc=$?
elapsed=$(( $(date +%s) - start ))

status=$(cat "$workdir/status" 2>/dev/null | awk '{print $1}')
depth=$(sed -n 's/^depth[[:space:]]*//p' "$sby_file" | head -1)
mode=$(sed -n 's/^mode[[:space:]]*//p' "$sby_file" | head -1)

echo "$name: mode $mode, depth ${depth:-none}, $elapsed s, result ${status:-none}"
# a bounded check leaves every property it did not break unknown, so a pass
# is printed as holding to the depth
if [[ -d $workdir ]]; then
  sby --status --statusfmt csv "$workdir" 2> /dev/null | awk -v result="${status:-none}" \
    -v mode="$mode" -v depth="${depth:-none}" '
    { split($1, part, "."); prop = part[length(part)]; state = $2 }
    state == "UNKNOWN" && result == "PASS" && mode == "bmc" { state = "holds to depth " depth }
    { printf "  %-24s %s\n", prop, state }'
fi

if (( rc == 124 || rc == 137 )); then
  echo "$name: stopped after $limit s" >&2
  exit 1
fi
if [[ $rc -ne 0 || $status != PASS ]]; then
  grep -E "Assert failed|summary: +failed|ERROR|counterexample" "$log" | sed 's/^/  /' >&2
  echo "$name: FAILED (sby exit $rc, log $log)" >&2
  exit 1
fi
