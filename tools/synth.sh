#!/usr/bin/env bash
set -uo pipefail
(( $# >= 4 )) || { echo "usage: tools/synth.sh OUT_DIR TOP SDC FILE_LIST [NAME=VALUE ..]" >&2; exit 2; }
out=$1 top=$2 sdc=$3 list=$4
shift 4
name=$(basename "$out")
rm -rf "$out" && mkdir -p "$out"

# the first line of status is met, missed or failed, the reason follows
fail() {
  printf 'failed\n%s\n' "$*" > "$out/status"
  echo "synth $name: FAILED: $* ($out)" >&2
  exit 2
}

if ! gatesyn tools/synth.tcl "$out" "$top" "$sdc" "$list" "$@" > "$out/synth.log" 2>&1; then
  grep -E '^ERROR|^Warning' "$out/synth.log" | head -40 >&2
  fail "synthesis stopped: $(grep -m1 '^ERROR' "$out/synth.log" | cut -c1-300)"
fi

# a constraint that was not applied leaves paths untimed
if grep -q 'SDC-002' "$out/synth.log"; then
  grep 'SDC-002' "$out/synth.log" >&2
  fail "a constraint was not applied"
fi

# the one clock at the stated period (CLOCK_PERIOD, from the Makefile)
test -n "${CLOCK_PERIOD:-}" || fail "CLOCK_PERIOD is not set"
grep -q '^clock ' "$out/clocks.rpt" || fail "no clock in clocks.rpt"
awk -v period="$CLOCK_PERIOD" '
  $1 == "clock" { count++; if ($2 != "clk" || ($4 - period) ^ 2 > 1e-8) wrong = 1 }
  END { exit (count != 1 || wrong) }' "$out/clocks.rpt" \
  || fail "the constraints set $(tr '\n' ' ' < "$out/clocks.rpt")rather than clk at $CLOCK_PERIOD ns"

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

grep -q '^Endpoint ' "$out/endpoints.rpt" || fail "no endpoint in endpoints.rpt"
grep -q '^=== ' "$out/modules.rpt" || fail "no module in modules.rpt"
endpoints=$(grep -c '^Endpoint ' "$out/endpoints.rpt")

# A pin's unit is the kept module instance that holds it (the first of two or
# more levels), "(top)" for the cells of the top module and "(ports)" for the
# output ports. Indexes of generate loops are folded, so the sectors add up
# to one unit.
unit='function unit(pin,   n, part) {
  n = split(pin, part, "/")
  if (n > 2) { sub(/^\\/, "", part[1]); gsub(/\[[0-9]+\]/, "[*]", part[1]); return part[1] }
  return (n == 2) ? "(top)" : "(ports)"
}'

# worst paths, with the cells between launch and capture as depth
paths() {
  awk "$unit"'
    function flush() { if (end != "") printf "%s\t%s\t%d\t%s\t%s\t%s\t%s\n", rank, slack, depth, unit(start), start, unit(end), end }
    /^Endpoint / { flush(); rank++; end = $2; sub(/,$/, "", end); slack = $4; depth = 0; next }
    /^Startpoint / { start = $2; sub(/,$/, "", start); if (start ~ /\//) depth = -1; next }
    / -> .*\(/ { depth++ }
    END { flush() }' "$1"
}
paths "$out/paths.rpt" > "$out/worst_paths.tsv"
paths "$out/unit_paths.rpt" > "$out/unit_paths.tsv"
test -s "$out/worst_paths.tsv" || fail "no paths read from paths.rpt"
test -s "$out/unit_paths.tsv" || fail "no paths read from unit_paths.rpt"

# failing endpoints by unit
awk "$unit"'
  /^Endpoint .*, slack -/ {
    end = $2; sub(/,$/, "", end); slack = $4; sub(/,$/, "", slack); u = unit(end)
    if (!(u in count)) worst[u] = slack "\t" end "\t" $6
    count[u]++
  }
  END { for (u in count) printf "%d\t%s\t%s\n", count[u], u, worst[u] }' "$out/failing.rpt" | sort -rn > "$out/failing_units.tsv"

# figures by unit: cells, registers (flip-flop and latch cells) and area of
# each kept module (modules.rpt), its instances in the top module of the
# netlist, its endpoints, and its worst path
awk -v top="$top" "$unit"'
  FILENAME == ARGV[1] && /^=== / { module = $2; block = $2; regs[block] = 0; next }
  FILENAME == ARGV[1] && $3 ~ /^sg13g2_(df|sdf|dl)/ && block != "" { regs[block] += $1; next }
  FILENAME == ARGV[1] && $NF == "cells" && module != "" { cells[module] = $1; area[module] = $2; module = ""; next }
  FILENAME == ARGV[2] && $1 == "module" { name = $2; sub(/\(.*/, "", name); inside = (name == top); next }
  FILENAME == ARGV[2] && inside && /^  [^ ]+ [^ ]+ +\($/ && ($1 in cells) {
    u = unit($2 "/x/y"); count[u]++; unit_cells[u] += cells[$1]; unit_regs[u] += regs[$1]; unit_area[u] += area[$1]; next
  }
  FILENAME == ARGV[3] && /^Endpoint / {
    pin = $2; sub(/,$/, "", pin); u = unit(pin); ends[u]++; if ($4 + 0 < 0) failing[u]++; next
  }
  FILENAME == ARGV[4] {
    u = $6; if (!(u in slack) || $2 + 0 < slack[u] + 0) { slack[u] = $2; depth[u] = $3; from[u] = $5; to[u] = $7 }
  }
  END {
    unit_cells["(top)"] = cells[top]; unit_regs["(top)"] = regs[top]; unit_area["(top)"] = area[top]; count["(top)"] = 1
    for (u in ends) if (!(u in count)) count[u] = 0
    for (u in count) printf "%s\t%d\t%s\t%s\t%s\t%d\t%d\t%s\t%s\t%s\t%s\n", u, count[u], unit_cells[u] + 0, unit_regs[u] + 0, sprintf("%.0f", unit_area[u]), ends[u], failing[u], slack[u], depth[u], from[u], to[u]
  }' "$out/modules.rpt" "$out/$top.v" "$out/endpoints.rpt" "$out/unit_paths.tsv" | sort > "$out/units.tsv"
test -s "$out/units.tsv" || fail "no unit figures"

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
  echo "endpoints   $endpoints timed, $failing failing"
  echo "clock       $verdict"
  echo "estimate    $estimate"
  echo
  printf 'rank\tslack\tdepth\tstart unit\tstart\tend unit\tend\n'
  cat "$out/worst_paths.tsv"
  echo
  printf 'failing\tend unit\tworst slack\tworst end\tits start\n'
  cat "$out/failing_units.tsv"
  echo
  printf 'unit\tinstances\tcells\tregisters\tarea\tendpoints\tfailing\tworst slack\tdepth\tstart\tend\n'
  cat "$out/units.tsv"
} > "$out/summary.txt"

printf '%s\n%s\n' "$( ((status == 0)) && echo met || echo missed)" "$verdict" > "$out/status"
echo "synth $name: $cells cells, area $area um2, worst slack $wns ns, $failing failing endpoints, clock $verdict"
exit $status
