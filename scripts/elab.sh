#!/usr/bin/env bash
# =============================================================================
# elab.sh : Yosys elaboration checks of every shipped build
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
mkdir -p build/elab

builds=(
  "default     rtl/mlb.f        "
  "chains64    rtl/mlb.f        NUM_CHAINS=64"
  "no_par      rtl/mlb.f        PAR_PORT_EN=0"
  "no_sig      rtl/mlb.f        WINDOW_SIG_EN=0"
  "minimal     rtl/mlb_noedt.f  PAR_PORT_EN=0 WINDOW_SIG_EN=0 EDT_EN=0"
)

# intended latches: clock-gate enables and boundary-cell update stages
allowed_latch_modules="mlb_clock_gate* mlb_wbr_cell*"

status=0
for entry in "${builds[@]}"; do
  read -r name list params <<<"$entry"
  gparams=""
  for p in $params; do
    gparams="$gparams -G $p"
  done
  allowed=""
  for m in $allowed_latch_modules; do
    if [ -z "$allowed" ]; then
      allowed="$m/*"
    else
      allowed="$allowed $m/* %u"
    fi
  done

  echo "== elab $name"
  if ! yosys -q -l "build/elab/$name.log" -p "
      read_slang --keep-hierarchy --top mlb_top -f $list $gparams;
      hierarchy -check -top mlb_top;
      proc;
      opt_clean;
      check -assert -noinit;
      select -assert-none t:\$dlatch $allowed %d;
      flatten;
      check -assert -noinit;
    "; then
    echo "FAIL elab $name (see build/elab/$name.log)"
    status=1
  fi
done

if [ "$status" -ne 0 ]; then
  echo "elab: FAILED"
  exit 1
fi
echo "elab: all builds clean"
