#!/usr/bin/env bash
# usage: step_time.sh "STEP=FILE..." ...
# Prints the processor time of each step from the .cpu files of its runs, each
# the last line of bash's times (user and system time of the run's children).
# A run without its file is counted and named, so a missing time never reads
# as a small one. A file named with a leading "-" is taken off the step, for a
# run that another step's time also holds.
set -uo pipefail
total=0 missing_all=0
printf '%-16s %10s %6s\n' step "cpu min" runs
for arg in "$@"; do
  step=${arg%%=*}
  read -r -a files <<<"${arg#*=}"
  result=$(for f in "${files[@]}"; do
    sign=+
    if [[ $f == -* ]]; then
      sign=-
      f=${f#-}
    fi
    if [[ -s $f ]]; then
      sed "s/^/$sign /" "$f"
    else
      echo "missing $f"
    fi
  done | awk '
    function sec(t,   m) { m = t; sub(/m.*/, "", m); sub(/^[0-9]+m/, "", t); sub(/s$/, "", t); return m * 60 + t }
    $1 == "missing" { miss++; next }
    NF == 3 && $1 == "+" { s += sec($2) + sec($3); n++; next }
    NF == 3 && $1 == "-" { s -= sec($2) + sec($3); next }
    { bad++ }
    END { printf "%.3f %d %d %d\n", s / 60, n, miss + 0, bad + 0 }')
  read -r minutes runs missing bad <<<"$result"
  note=""
  if (( missing + bad > 0 )); then
    note="  ($missing without a time, $bad unreadable)"
    missing_all=$((missing_all + missing + bad))
  fi
  printf '%-16s %10.1f %6d%s\n' "$step" "$minutes" "$runs" "$note"
  total=$(awk -v a="$total" -v b="$minutes" 'BEGIN { printf "%.3f", a + b }')
done
if (( $# > 1 )); then
  printf '%-16s %10.1f\n' total "$total"
fi
if (( missing_all > 0 )); then
  echo "step_time: $missing_all runs without a time" >&2
fi
true
