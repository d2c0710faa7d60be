#!/usr/bin/env bash
set -uo pipefail
(( $# >= 4 )) || { echo "usage: tools/synth.sh OUT_DIR TOP SDC FILE_LIST [NAME=VALUE ..]" >&2; exit 2; }
out=$1 top=$2 sdc=$3 list=$4
shift 4
name=$(basename "$out")
rm -rf "$out" && mkdir -p "$out"

fail() { echo "synth $name: FAILED: $* ($out)" >&2; exit 2; }

if ! gatesyn tools/synth.tcl "$out" "$top" "$sdc" "$list" "$@" > "$out/synth.log" 2>&1; then
  grep -E '^ERROR|^Warning' "$out/synth.log" | head -40 >&2
  fail "synthesis stopped, see synth.log"
fi

# a constraint that was not applied leaves paths untimed
if grep -q 'SDC-002' "$out/synth.log"; then
  grep 'SDC-002' "$out/synth.log" >&2
  fail "a constraint was not applied"
fi

# report sections
test -s "$out/$top.v" || fail "no netlist"
grep -q '^cells [0-9]' "$out/results.rpt" || fail "no cell count in results.rpt"
grep -q '^area [0-9]' "$out/results.rpt" || fail "no area in results.rpt"
grep -q 'Chip area' "$out/cells.rpt" || fail "no cell usage in cells.rpt"
grep -q '^worst slack -\?[0-9]' "$out/wns.rpt" || fail "no worst slack in wns.rpt"
grep -q '^Startpoint ' "$out/paths.rpt" || fail "no timed path in paths.rpt"
grep -qE '^Endpoint |^no path is found' "$out/failing.rpt" || fail "no endpoint list in failing.rpt"
grep -q 'FLOW-040' "$out/synth.log" || fail "no result note in synth.log"

cells=$(awk '$1 == "cells" { print $2 }' "$out/results.rpt")
registers=$(awk '$1 == "registers" { print $2 }' "$out/results.rpt")
area=$(awk '$1 == "area" { print $2 }' "$out/results.rpt")
wns=$(awk '/^worst slack/ { print $3 }' "$out/wns.rpt")
failing=$(grep -c '^Endpoint .*, slack -' "$out/failing.rpt")
estimate=$(grep -o 'the clock of .*, by an estimate' "$out/synth.log" | sed 's/, by an estimate//')

# a pin's unit is its scope down to the first instance (u_*)
unit='function unit(pin,   n, part, i, path) {
  sub(/\/[^\/]*$/, "", pin); n = split(pin, part, ".")
  for (i = 1; i < n; i++) { path = path (i > 1 ? "." : "") part[i]; if (part[i] ~ /^u_/) break }
  return (n > 1) ? path : "(top)"
}'

# worst paths, with the cells between launch and capture as depth
awk "$unit"'
  function flush() { if (end != "") printf "%d\t%s\t%d\t%s\t%s\t%s\t%s\n", rank, slack, depth, unit(start), start, unit(end), end }
  /^Endpoint / { flush(); rank++; end = $2; sub(/,$/, "", end); slack = $4; depth = 0; next }
  /^Startpoint / { start = $2; sub(/,$/, "", start); if (start ~ /\//) depth = -1; next }
  / -> .*\(/ { depth++ }
  END { flush() }' "$out/paths.rpt" > "$out/worst_paths.tsv"
test -s "$out/worst_paths.tsv" || fail "no paths read from paths.rpt"

# failing endpoints by unit
awk "$unit"'
  /^Endpoint .*, slack -/ {
    end = $2; sub(/,$/, "", end); slack = $4; sub(/,$/, "", slack); u = unit(end)
    if (!(u in count)) worst[u] = slack "\t" end "\t" $6
    count[u]++
  }
  END { for (u in count) printf "%d\t%s\t%s\n", count[u], u, worst[u] }' "$out/failing.rpt" | sort -rn > "$out/failing_units.tsv"

# exit 0 when the clock is met, 1 when it is missed, 2 when synthesis or a report failed
verdict=met
status=0
if awk -v w="$wns" 'BEGIN { exit !(w < 0) }'; then verdict=missed; status=1; fi
if grep -q 'FLOW-042' "$out/synth.log"; then verdict="out of reach, relaxed by synthesis"; status=1; fi

{
  echo "design      $top $*"
  echo "cells       $cells ($registers registers)"
  echo "area        $area um2"
  echo "worst slack $wns ns"
  echo "failing     $failing endpoints"
  echo "clock       $verdict"
  echo "estimate    $estimate"
  echo
  printf 'rank\tslack\tdepth\tstart unit\tstart\tend unit\tend\n'
  cat "$out/worst_paths.tsv"
  echo
  printf 'failing\tend unit\tworst slack\tworst end\tits start\n'
  cat "$out/failing_units.tsv"
} > "$out/summary.txt"

echo "synth $name: $cells cells, area $area um2, worst slack $wns ns, $failing failing endpoints, clock $verdict"
exit $status
