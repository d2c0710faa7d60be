#!/usr/bin/env bash
# the team's tools come with the rtl-flow machine and have no Debian package
set -euo pipefail
status=0
for cmd in poppy gatesyn laypnr eqcheck slang verible-verilog-format; do
  if ! command -v "$cmd" >/dev/null 2>&1; then
    echo "ci: $cmd is not on PATH (it comes with the rtl-flow machine)" >&2
    status=1
  fi
done
exit $status
