#!/usr/bin/env bash
# =============================================================================
# lint.sh : Verilator and slang lint of every shipped build of a block
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."

block=${1:?usage: lint.sh BLOCK}
value() { python3 scripts/block.py "$block" "$@"; }

top=$(value top)
waivers=$(value lint.waivers)
logs=build/lint/$block
mkdir -p "$logs"
status=0

# Verible formatting of every SystemVerilog source of the block
echo "== format $block"
mapfile -t skip < <(value lint.format_skip)
for pattern in $(value lint.format); do
  for file in $pattern; do
    [ -e "$file" ] || continue
    for name in "${skip[@]}"; do
      # shellcheck disable=SC2053
      [[ $(basename "$file") == $name ]] && continue 2
    done
    if ! verible-verilog-format --flagfile=rtl/verible.flags --verify "$file" >/dev/null 2>&1; then
      echo "FAIL format $file"
      status=1
    fi
  done
done

# one job per build and tool
while IFS='|' read -r name file_list checker_list params; do
  vparams=""
  sparams=""
  for p in $params; do
    vparams="$vparams -G$p"
    sparams="$sparams -G $p"
  done
  printf '%s\t%s\n' "verilator_$name" \
    "verilator --lint-only -Wall --quiet --top-module $top $waivers -f $file_list -f $checker_list$vparams"
  printf '%s\t%s\n' "slang_$name" "slang --quiet --top $top -f $file_list$sparams"
done < <(value lint.builds name file_list checker_list params) |
  python3 scripts/jobs.py --logs "$logs" --timeout 600 || status=1

if [ "$status" -ne 0 ]; then
  echo "lint $block: FAILED"
  exit 1
fi
echo "lint $block: all builds clean"
