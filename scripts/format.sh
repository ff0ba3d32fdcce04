#!/usr/bin/env bash
# =============================================================================
# format.sh : format SystemVerilog sources with Verible
# =============================================================================
set -euo pipefail

cd "$(dirname "$0")/.."

command -v verible-verilog-format > /dev/null \
  || { echo "format: verible-verilog-format not found"; exit 1; }

# --check writes nothing and fails when a file would change
options=(--inplace)
if [[ ${1:-} == --check ]]; then
  options+=(--verify)
  shift
fi

# Without paths every source under rtl/ and dv/ is formatted. The generated
# tables in rtl/gen/ stay exactly as their generator wrote them.
if [[ $# -eq 0 ]]; then
  set -- rtl dv
fi

mapfile -t files < <(find "$@" -type f \( -name '*.sv' -o -name '*.svh' \) -not -path 'rtl/gen/*' | sort)
[[ ${#files[@]} -gt 0 ]] || { echo "format: no SystemVerilog sources in $*"; exit 1; }

verible-verilog-format --flagfile=.verible-format "${options[@]}" "${files[@]}"
