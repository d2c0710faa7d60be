#!/usr/bin/env bash
# usage: synth_table.sh --units BUILD_DIR "BOXED"
#        synth_table.sh --alone UNITS_DIR "KNOWN_FAIL" UNIT...
# Prints the figures by unit of one whole-design run (--units), or of the unit
# runs of one build (--alone), and writes them to units.txt in that folder.
# --alone exits 1 when a unit that is not a known failure missed the clock or
# did not synthesize.
set -uo pipefail
mode=$1 dir=$2 listed=" $3 "
shift 3

row='%-24s %5s %9s %9s %11s %9s %7s %9s %5s  %s\n'

if [[ $mode == --units ]]; then
  {
    if [[ ! -s $dir/units.tsv ]]; then
      echo "no figures by unit: $(tail -n 1 "$dir/status" 2>/dev/null || echo 'no status')"
    else
      printf "$row" unit count cells registers "area um2" endpoints failing slack depth "worst path"
      while IFS=$'\t' read -r unit count cells regs area ends failing slack depth from to; do
        [[ $unit == "(top)" ]] && from="" to=""
        printf "$row" "$unit" "$count" "$cells" "$regs" "$area" "$ends" "$failing" "${slack:--}" "${depth:--}" \
          "${from:+$from -> $to}"
      done < "$dir/units.tsv"
    fi
    for box in $listed; do
      printf '%-24s left out as a black box (syn/known_failures.mk)\n' "$box"
    done
  } | tee "$dir/units.txt"
  exit 0
fi

[[ $mode == --alone ]] || { echo "usage: $0 --units DIR BOXED | --alone DIR KNOWN UNIT..." >&2; exit 2; }
{
  failed=0
  printf "%-6s $row" "" unit "" cells registers "area um2" endpoints failing slack depth "worst path"
  for unit in "$@"; do
    run=$dir/$unit
    state=$(head -n 1 "$run/status" 2>/dev/null || echo "no result")
    if [[ $state == met || $state == missed ]]; then
      cells=$(awk '$1 == "cells" { print $2 }' "$run/results.rpt")
      regs=$(awk '$1 == "registers" { print $2 }' "$run/results.rpt")
      area=$(awk '$1 == "area" { printf "%.0f", $2 }' "$run/results.rpt")
      ends=$(grep -c '^Endpoint ' "$run/endpoints.rpt")
      failing=$(grep -c '^Endpoint .*, slack -' "$run/failing.rpt")
      IFS=$'\t' read -r _ slack depth _ from _ to < "$run/worst_paths.tsv"
      line=$(printf "$row" "$unit" "" "$cells" "$regs" "$area" "$ends" "$failing" "$slack" "$depth" "$from -> $to")
    else
      line=$(printf '%-24s %s' "$unit" "$state: $(tail -n +2 "$run/status" 2>/dev/null | head -n 1)")
    fi
    if [[ $listed == *" $unit "* ]]; then
      [[ $state == met ]] && verdict=FIXED || verdict=KNOWN
    elif [[ $state == met ]]; then
      verdict=PASS
    else
      verdict=FAIL
      failed=1
    fi
    printf '%-6s %s\n' "$verdict" "$line"
  done
  exit "$failed"
} | tee "$dir/units.txt"
exit "${PIPESTATUS[0]}"
