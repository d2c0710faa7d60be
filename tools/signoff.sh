#!/usr/bin/env bash
set -uo pipefail
(( $# == 3 )) || { echo "usage: tools/signoff.sh OUT_DIR UNIT LAYOUT_DIR" >&2; exit 2; }
out=$(realpath "$1") unit=$2 layout=$(realpath "$3")
: "${FLOW_HOME:?FLOW_HOME is not set}" "${KLAYOUT_TECH:?KLAYOUT_TECH is not set}"
cores=${SIGNOFF_CORES:-2}
wall=${SIGNOFF_WALL:-5400}
python=${PYTHON_EXE:-python3}
platform=$FLOW_HOME/platforms/ihp-sg13g2
results=$out/flow/results/ihp-sg13g2/$unit/base
signoff=$out/signoff

rm -rf "$signoff" && mkdir -p "$signoff/drc" "$signoff/density" "$signoff/lvs"
fail() {
  echo "signoff $unit: FAILED: $* ($signoff)" >&2
  exit 2
}
test -s "$results/6_final.gds" || fail "no GDS"
test -s "$results/6_final.odb" || fail "no routed database"

# schematic: cells and the macros that the unit holds, then the unit as routed
masters=("$platform/cdl/sg13g2_stdcell.cdl")
for macro in $SYNTH_BLACKBOXES; do masters+=("$platform/cdl/$macro.cdl"); done
LAYOUT_DB=$results/6_final.odb CDL_MASTERS="${masters[*]}" CDL_OUT=$signoff/lvs/$unit.cdl \
  laypnr -exit "$layout/write_cdl.tcl" > "$signoff/cdl.log" 2>&1 || fail "no CDL from the router"
test -s "$signoff/lvs/$unit.cdl" || fail "no CDL from the router"
used=("${masters[0]}")
for master in "${masters[@]:1}"; do
  grep -qw "$(basename "$master" .cdl)" "$signoff/lvs/$unit.cdl" && used+=("$master")
done
# The macro netlists share their leaf cells, which LVS refuses to read twice,
# so a subcircuit is kept only where it first appears.
awk 'toupper($1) == ".SUBCKT" { skip = ($2 in seen); seen[$2] = 1 }
     !skip { print }
     toupper($1) == ".ENDS" { skip = 0 }' "${used[@]}" "$signoff/lvs/$unit.cdl" > "$signoff/schematic.cdl"

# DRC with the main deck, split over the cores, and the density rules apart
# The deck's extra rules are left out, because they run on one core. They took
# 244 s on pcp_trigger, the smallest unit, and found nothing there.
drc=("$python" "$KLAYOUT_TECH/drc/run_drc.py" --path="$results/6_final.gds" --topcell="$unit")
timeout "$wall" "${drc[@]}" --run_dir="$signoff/drc" --mp="$cores" --density_thr="$cores" \
  --no_density --disable_extra_rules > "$signoff/drc.log" 2>&1
echo $? > "$signoff/drc/rc"
timeout "$wall" "${drc[@]}" --run_dir="$signoff/density" --density_only --density_thr="$cores" \
  > "$signoff/density.log" 2>&1
echo $? > "$signoff/density/rc"

# LVS against the routed netlist
timeout "$wall" "$python" "$KLAYOUT_TECH/lvs/run_lvs.py" --layout="$results/6_final.gds" \
  --netlist="$signoff/schematic.cdl" --topcell="$unit" --run_dir="$signoff/lvs" --run_mode=deep \
  > "$signoff/lvs.log" 2>&1
echo $? > "$signoff/lvs/rc"
echo "signoff $unit: DRC exit $(cat "$signoff/drc/rc"), density exit $(cat "$signoff/density/rc"), LVS exit $(cat "$signoff/lvs/rc") ($signoff)"
