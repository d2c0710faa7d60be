#!/usr/bin/env bash
set -uo pipefail
(( $# >= 4 )) || { echo "usage: tools/layout.sh OUT_DIR UNIT LAYOUT_DIR FILE_LIST [NAME=VALUE ..]" >&2; exit 2; }
out=$1 unit=$2 layout=$3 list=$4
shift 4
: "${FLOW_HOME:?FLOW_HOME is not set}"
# registers are paired by name or left to eqcheck, and no other key of the
# job can be given
case ${EQUIV_REGISTERS:-} in
  '' | paired) ;;
  *) echo "layout $unit: EQUIV_REGISTERS is '$EQUIV_REGISTERS', not paired or empty" >&2; exit 2 ;;
esac
# LAYOUT_STEPS=equiv checks the routed netlist of an earlier run again
steps=${LAYOUT_STEPS:-all}
if [[ $steps == all ]]; then
  rm -rf "$out" && mkdir -p "$out/synth" "$out/equiv/in"
else
  test -s "$out/synth/$unit.v" || { echo "layout $unit: no earlier run in $out" >&2; exit 2; }
  rm -f "$out/status"
fi
out=$(realpath "$out")
layout=$(realpath "$layout")

# the first line of status is passed or failed, the reason follows
fail() {
  printf 'failed\n%s\n' "$*" > "$out/status"
  echo "layout $unit: FAILED: $* ($out)" >&2
  exit 2
}

# build parameters that the unit declares
params=()
source_file=$(grep -lE "^\s*module\s+$unit\b" $(find "$(dirname "$list")" -name '*.sv') | head -1)
[[ -n "$source_file" ]] || fail "no source declares $unit"
for param in "$@"; do
  grep -qE "parameter\s+(\w+\s+)*${param%%=*}\b" "$source_file" && params+=(-G "$param")
done
echo "${params[*]}" > "$out/parameters"

libs=() lefs=() boxes=() dont_use=()
for lib in $SYNTH_LIBS; do libs+=(--lib "$lib"); done
for lef in $SYNTH_LEFS; do lefs+=(--lef "$lef"); done
for box in $SYNTH_BLACKBOXES; do boxes+=(--blackbox "$box"); done
for cell in $SYNTH_DONT_USE; do dont_use+=(--dont-use "$cell"); done
read -ra unit_flags <<< "${LAYOUT_SYNTH_FLAGS:-}"

if [[ $steps == all ]]; then
  # synthesis, with the stages that guide the equivalence check
  gatesyn --top "$unit" "${libs[@]}" "${lefs[@]}" "${boxes[@]}" "${dont_use[@]}" \
    --sdc "$layout/pcp_layout.sdc" --same-polarity "${unit_flags[@]}" --threads "$LAYOUT_CORES" \
    --stages "$out/equiv/in/stages" "${params[@]}" -F "$list" \
    -o "$out/synth/$unit.v" > "$out/synth/synth.log" 2>&1 \
    || fail "synthesis stopped: $(grep -m1 '^ERROR' "$out/synth/synth.log" | cut -c1-300)"
  if grep -q 'SDC-002' "$out/synth/synth.log"; then fail "a constraint was not applied in synthesis"; fi
  if grep -q 'FLOW-042' "$out/synth/synth.log"; then fail "synthesis relaxed the clock (FLOW-042)"; fi
  test -s "$out/synth/$unit.v" || fail "no netlist from synthesis"

  # reference for the equivalence check
  gatesyn ref --top "$unit" "${libs[@]}" "${boxes[@]}" "${params[@]}" -F "$list" \
    --findings "$out/equiv/findings.txt" -o "$out/equiv/in/ref.v" > "$out/equiv/ref.log" 2>&1 \
    || fail "no reference: $(grep -m1 '^ERROR' "$out/equiv/ref.log" | cut -c1-300)"

  # place and route on the flow's scripts
  flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$layout/config.mk" LAYOUT_UNIT="$unit"
        WORK_HOME="$out/flow" SYNTH_NETLIST_FILES="$out/synth/$unit.v"
        OPENROAD_EXE=/usr/local/bin/laypnr NUM_CORES="$LAYOUT_CORES")
  # the flow's make must not inherit -k or the job server of make pnr, under
  # which its stages ran out of order and stopped
  ( cd "$out" && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL "${flow[@]}" finish ) > "$out/flow.log" 2>&1 \
    || fail "the flow stopped: $(grep -m1 -E '^\[?ERROR' "$out/flow.log" | cut -c1-300)"
fi
results="$out/flow/results/ihp-sg13g2/$unit/base"
test -s "$results/6_final.v" || fail "no routed netlist"

# equivalence of the routed netlist and the RTL
rm -rf "$out/equiv/eqcheck.work."* "$out/equiv/rc"
cp "$results/6_final.v" "$out/equiv/in/net.v"
lib_list=$(printf "'%s', " $SYNTH_LIBS)
cat > "$out/equiv/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['i_clk']
reset: {i_rst_n: 0}
reset_cycles: 2
${EQUIV_REGISTERS:+registers: $EQUIV_REGISTERS}
hints: ['in/stages']
threads: $LAYOUT_CORES
budget_wall_s: ${EQUIV_WALL:-3600}
report_json: report.json
log_file: equiv.log
JOB
( cd "$out/equiv" && eqcheck --config job.yaml ) > "$out/equiv/eqcheck.out" 2>&1
rc=$?
echo "$rc" > "$out/equiv/rc"
case $rc in
  0) ;;
  1) fail "routed netlist differs from the RTL" ;;
  2) fail "equivalence check ended without an answer" ;;
  *) fail "equivalence check could not run (exit $rc)" ;;
esac

printf 'passed\n' > "$out/status"
echo "layout $unit: routed, equivalent to the RTL ($out)"
