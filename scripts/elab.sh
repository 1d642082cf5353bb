#!/usr/bin/env bash
# =============================================================================
# elab.sh : Yosys elaboration checks of every shipped build of a block
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
mkdir -p build/elab

block=${1:-lbist}

case $block in
  lbist)
    top=mlb_top
    builds=(
      "default     rtl/mlb.f        "
      "chains64    rtl/mlb.f        NUM_CHAINS=64"
      "no_par      rtl/mlb.f        PAR_PORT_EN=0"
      "no_sig      rtl/mlb.f        WINDOW_SIG_EN=0"
      "minimal     rtl/mlb_noedt.f  PAR_PORT_EN=0 WINDOW_SIG_EN=0 EDT_EN=0"
    )
    ;;
  sn)
    top=mlb_sn_top
    builds=(
      "sn_default   rtl/mlb_sn.f  "
      "sn_bus8      rtl/mlb_sn.f  BUS_WIDTH=8"
      "sn_bus32     rtl/mlb_sn.f  BUS_WIDTH=32 NUM_CHANNELS=32"
      "sn_async     rtl/mlb_sn.f  IN_ASYNC=1"
      "sn_no_scan   rtl/mlb_sn.f  NUM_CHANNELS=0"
      "sn_no_mbist  rtl/mlb_sn.f  NUM_MEMS=0"
      "sn_mems4     rtl/mlb_sn.f  NUM_MEMS=4 MEM_ADDR_WIDTH=14 MEM_DATA_WIDTH=64 MEM_READ_LATENCY=2"
      "sn_no_spares rtl/mlb_sn.f  SPARE_ROWS=0 SPARE_COLS=0"
    )
    ;;
  *)
    echo "unknown block $block (lbist or sn)" >&2
    exit 1
    ;;
esac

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
      read_slang --keep-hierarchy --top $top -f $list $gparams;
      hierarchy -check -top $top;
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
  echo "elab $block: FAILED"
  exit 1
fi
echo "elab $block: all builds clean"
