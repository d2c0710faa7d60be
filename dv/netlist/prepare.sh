#!/usr/bin/env bash
# usage: prepare.sh NETLIST OUT_DIR [NAME=VALUE ..]
# The kept units of the netlist carry the names of the RTL units, so every
# module of the netlist gets _gates added to its name and the RTL top is copied
# as pcp_top_reference, and both can be read in one simulation.
set -euo pipefail
(( $# >= 2 )) || { echo "usage: $0 NETLIST OUT_DIR [NAME=VALUE ..]" >&2; exit 2; }
netlist=$1 out=$2
shift 2
rtl=${RTL_DIR:-$(cd "$(dirname "$0")/../.." && pwd)/rtl}

test -s "$netlist" || { echo "prepare: no netlist $netlist" >&2; exit 1; }
grep -q '^module pcp_top(' "$netlist" || { echo "prepare: $netlist defines no pcp_top" >&2; exit 1; }
mkdir -p "$out"
out=$(cd "$out" && pwd)

# netlist
# module names are matched whole, since some carry a $ (pcp_crystal_table$1)
awk '
  FNR == NR { if ($1 == "module") { name = $2; sub(/\(.*/, "", name); defined[name] = 1 }; next }
  $1 == "module" { name = $2; sub(/\(.*/, "", name); if (name in defined) sub(/^module [^(]*/, "module " name "_gates") }
  /^  [^ ]+ [^ ]+ +\($/ && ($1 in defined) { sub(/^  [^ ]+/, "  " $1 "_gates") }
  { print }' "$netlist" "$netlist" > "$out/pcp_top_gates.v.tmp"

defined=$(grep -c '^module ' "$netlist")
renamed=$(grep -c '^module [^ (]*_gates(' "$out/pcp_top_gates.v.tmp")
(( defined == renamed )) || { echo "prepare: renamed $renamed of $defined modules" >&2; exit 1; }

# rtl beside it
sed 's/^module pcp_top$/module pcp_top_reference/' "$rtl/top/pcp_top.sv" > "$out/pcp_top_reference.sv"
grep -q '^module pcp_top_reference$' "$out/pcp_top_reference.sv" \
  || { echo "prepare: no module line in $rtl/top/pcp_top.sv" >&2; exit 1; }

awk -v rtl="$rtl" -v top="$out/pcp_top_reference.sv" '
  /^\/\// || NF == 0 { next }
  $1 == "-F" || $1 == "-f" { print $1, rtl "/" $2; next }
  $1 == "top/pcp_top.sv" { print top; found = 1; next }
  { print rtl "/" $1 }
  END { exit !found }' "$rtl/pcp.f" > "$out/reference.f" \
  || { echo "prepare: no top/pcp_top.sv in $rtl/pcp.f" >&2; exit 1; }

# build parameters, the rtl defaults for those not given
declare -A value=()
while read -r name default; do value[$name]=$default; done < <(
  sed -n '/^module pcp_top$/,/^) (/p' "$rtl/top/pcp_top.sv" |
    sed -n 's/^ *parameter int \([A-Z_]*\) *= *\([0-9]*\).*/\1 \2/p')
(( ${#value[@]} > 0 )) || { echo "prepare: no parameters read from $rtl/top/pcp_top.sv" >&2; exit 1; }
for setting in "$@"; do
  name=${setting%%=*}
  [[ -n ${value[$name]:-} ]] || { echo "prepare: pcp_top has no parameter $name" >&2; exit 1; }
  value[$name]=${setting#*=}
done
{
  echo "package pcp_netlist_build_pkg;"
  for name in $(printf '%s\n' "${!value[@]}" | sort); do
    echo "  localparam int $name = ${value[$name]};"
  done
  echo "endpackage"
} > "$out/pcp_netlist_build_pkg.sv"

# the netlist last, since make takes it as the sign that the rest is written
mv "$out/pcp_top_gates.v.tmp" "$out/pcp_top_gates.v"
echo "prepare: $defined modules of $netlist renamed into $out"
