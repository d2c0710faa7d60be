#!/usr/bin/env bash
# Usage: run_sby.sh SBY_FILE WORKDIR SECONDS [TASK]
# Runs one proof, or one task of a file that has several, and prints each
# property's status. Only a proof whose every task ends in PASS passes, so a
# failure, a time-out, an error or an unknown result fails the target.
set -u -o pipefail

sby_file=$1
workdir=$2
limit=$3
task=${4:-}
name=$(basename "$sby_file" .sby)${task:+-$task}

for tool in sby yosys yosys-abc yices-smt2; do
  command -v "$tool" > /dev/null || { echo "$name: $tool is not installed" >&2; exit 1; }
done
[[ -f $sby_file ]] || { echo "$name: $sby_file is missing" >&2; exit 1; }

mkdir -p "$(dirname "$workdir")"
workdir=$(cd "$(dirname "$workdir")" && pwd)/$(basename "$workdir")
log=$workdir.log
start=$(date +%s)
# the file list in a .sby file is relative to its own folder
(cd "$(dirname "$sby_file")" &&
  TMPDIR=/tmp timeout --kill-after=10 "$limit" sby -f -d "$workdir" "$(basename "$sby_file")" $task) \
  > "$log" 2>&1
rc=$?
elapsed=$(( $(date +%s) - start ))

status=$(cat "$workdir/status" 2>/dev/null | awk '{print $1}')
# an option line may be limited to one task by a "task:" prefix
option() {
  sed -n -E "s/^(${task}:[[:space:]]*)?$1[[:space:]]+([^[:space:]]+).*/\2/p" "$sby_file" | head -1
}
depth=$(option depth)
mode=$(option mode)

cpu=$(sed -n 's/.*summary: Elapsed process time .*(\([0-9]*\))$/\1/p' "$log" | head -1)
echo "$name: mode $mode, depth ${depth:-none}, ${elapsed} s wall, ${cpu:-?} s processor, result ${status:-none}"
# a bounded check leaves every property it did not break unknown, so a pass
# is printed as holding to the depth
if [[ -d $workdir ]]; then
  sby --status --statusfmt csv --latest "$workdir" 2> /dev/null | awk -v result="${status:-none}" \
    -v mode="$mode" -v depth="${depth:-none}" '
    /^time,/ { csv = 1; next }
    {
      if (csv) { split($0, field, ","); name = field[5]; state = field[8] }
      else { name = $1; state = $2 }
      n = split(name, part, "."); name = part[n]
      if ((state == "UNKNOWN" || state == "PASS") && result == "PASS" && mode == "bmc") state = "holds to depth " depth
      if (!(name in seen)) order[++count] = name
      seen[name] = state
    }
    END { for (i = 1; i <= count; i++) printf "  %-24s %s\n", order[i], seen[order[i]] }'
fi

if (( rc == 124 || rc == 137 )); then
  echo "$name: stopped after $limit s" >&2
  exit 1
fi
if [[ $rc -ne 0 || $status != PASS ]]; then
  grep -E "Assert failed|summary: +failed|ERROR|Error|counterexample" "$log" | tail -5 |
    sed 's/^/  /' >&2
  echo "$name: FAILED (sby exit $rc, log $log)" >&2
  exit 1
fi
