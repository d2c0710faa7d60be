#!/usr/bin/env bash
# usage: header_dump.sh OUT_DIR
# writes pcp_regs_dump.txt (every macro of the header as NAME VALUE, function-like
# ones at sample arguments) and pcp_reg_pkg_names.txt (the package's constants)
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${1:?usage: header_dump.sh OUT_DIR}
mkdir -p "$out"
header=$root/sw/include/pcp_regs.h
package=$root/rtl/pkg/pcp_reg_pkg.sv
source=$out/pcp_regs_dump.c

sed -n 's/^[[:space:]]*localparam[^=]*[[:space:]]\([A-Z][A-Z0-9_]*\)[[:space:]]*=.*/\1/p' "$package" \
  >"$out/pcp_reg_pkg_names.txt"

objects=$(sed -n 's/^#define PCP_\([A-Z0-9_]*\)[[:space:]][[:space:]]*[^[:space:]].*/\1/p' "$header")
functions=$(sed -n 's/^#define PCP_\([A-Z0-9_]*\)(.*/\1/p' "$header")
covered="REG_FOV_MASK REG_ACTIVE REG_SECTOR_COUNT REG_COINC_COUNT REG_BEAT_COUNT
REG_OUTPUT_COUNT REG_GATE_COUNTER REG_TABLE FOV_ROW_RESET"

{
  echo '#include <stdio.h>'
  echo '#include "pcp_regs.h"'
  echo 'static void put(const char *name, unsigned long long value) {'
  echo '  printf("%s %llu\n", name, value);'
  echo '}'
  echo 'int main(void) {'
  echo '  char name[64];'
  for name in $objects; do
    echo "  put(\"$name\", (unsigned long long)(PCP_$name));"
  done
  cat <<'C'
  for (unsigned row = 0; row < 16; row++) {
    snprintf(name, sizeof name, "REG_FOV_MASK_%u", row);
    put(name, PCP_REG_FOV_MASK(row));
    snprintf(name, sizeof name, "FOV_ROW_RESET_%u", row);
    put(name, PCP_FOV_ROW_RESET(row));
  }
  put("REG_ACTIVE_WINDOW", PCP_REG_ACTIVE(PCP_REG_WINDOW));
  put("REG_ACTIVE_BAND_PERCENT", PCP_REG_ACTIVE(PCP_REG_BAND_PERCENT));
  put("REG_SECTOR_COUNT_15_6", PCP_REG_SECTOR_COUNT(15u, PCP_SECTOR_COUNT_FORCED));
  put("REG_SECTOR_COUNT_3_1", PCP_REG_SECTOR_COUNT(3u, PCP_SECTOR_COUNT_RANGE));
  put("REG_COINC_COUNT_4", PCP_REG_COINC_COUNT(PCP_COINC_COUNT_DELAYEDS));
  put("REG_BEAT_COUNT_9", PCP_REG_BEAT_COUNT(PCP_BEAT_COUNT_MISSED));
  put("REG_OUTPUT_COUNT_5", PCP_REG_OUTPUT_COUNT(PCP_OUTPUT_COUNT_WORDS));
  put("REG_GATE_COUNTER_31_3", PCP_REG_GATE_COUNTER(31u, PCP_GATE_COUNT_REJ_DELAYEDS));
  put("REG_TABLE_15_2047", PCP_REG_TABLE(15u, 2047u));
  put("REG_TABLE_8_1", PCP_REG_TABLE(8u, 1u));
C
  # a function-like macro without a sample above is reported, so the check fails
  for name in $functions; do
    if ! grep -qw "$name" <<<"$covered"; then
      echo "  put(\"UNCHECKED_$name\", 1);"
    fi
  done
  echo '  return 0;'
  echo '}'
} >"$source"

cc -std=c99 -Wall -Wextra -Werror -I"$root/sw/include" "$source" -o "$out/pcp_regs_dump"
"$out/pcp_regs_dump" >"$out/pcp_regs_dump.txt"
