#!/usr/bin/env bash
# =============================================================================
# elab.sh : Yosys elaboration checks of every shipped build of a block
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

block=${1:?usage: elab.sh BLOCK}
value() { python3 scripts/block.py "$block" "$@"; }

top=$(value top)
mkdir -p build/elab

# intended latches, such as clock-gate enables and boundary-cell update stages
allowed=""
for m in $(value elab.latch_modules); do
  if [ -z "$allowed" ]; then
    allowed="$m/*"
  else
    allowed="$allowed $m/* %u"
  fi
done

while IFS='|' read -r name file_list params; do
  gparams=""
  for p in $params; do
    gparams="$gparams -G $p"
  done
  script="read_slang --keep-hierarchy --top $top -f $file_list $gparams;
    hierarchy -check -top $top;
    proc;
    opt_clean;
    check -assert -noinit;
    select -assert-none t:\$dlatch $allowed %d;
    flatten;
    check -assert -noinit;"
  printf '%s\t%s\n' "$name" "yosys -q -l build/elab/$name.log -p '${script//$'\n'/ }'"
done < <(value elab.builds name file_list params) |
  python3 scripts/jobs.py --logs "build/elab/$block" --timeout 600 || {
  echo "elab $block: FAILED"
  exit 1
}
echo "elab $block: all builds clean"
