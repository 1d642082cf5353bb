#!/usr/bin/env bash
# =============================================================================
# lint.sh : Verilator and slang lint of every shipped build of a block
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."

block=${1:-lbist}

# build name, file list, parameter overrides
case $block in
  lbist)
    top=mlb_top
    waivers=rtl/mlb_lint.vlt
    builds=(
      "default     rtl/mlb.f        "
      "chains8     rtl/mlb.f        NUM_CHAINS=8"
      "chains64    rtl/mlb.f        NUM_CHAINS=64"
      "no_par      rtl/mlb.f        PAR_PORT_EN=0"
      "no_sig      rtl/mlb.f        WINDOW_SIG_EN=0"
      "no_edt      rtl/mlb_noedt.f  EDT_EN=0"
      "no_par_sig  rtl/mlb.f        PAR_PORT_EN=0 WINDOW_SIG_EN=0"
      "no_par_edt  rtl/mlb_noedt.f  PAR_PORT_EN=0 EDT_EN=0"
      "no_sig_edt  rtl/mlb_noedt.f  WINDOW_SIG_EN=0 EDT_EN=0"
      "minimal     rtl/mlb_noedt.f  PAR_PORT_EN=0 WINDOW_SIG_EN=0 EDT_EN=0"
    )
    ;;
  sn)
    top=mlb_sn_top
    waivers=rtl/mlb_sn_lint.vlt
    builds=(
      "default     rtl/mlb_sn.f  "
      "bus8        rtl/mlb_sn.f  BUS_WIDTH=8"
      "bus32       rtl/mlb_sn.f  BUS_WIDTH=32"
      "async       rtl/mlb_sn.f  IN_ASYNC=1"
      "channels1   rtl/mlb_sn.f  NUM_CHANNELS=1"
      "channels32  rtl/mlb_sn.f  NUM_CHANNELS=32 BUS_WIDTH=32"
      "no_scan     rtl/mlb_sn.f  NUM_CHANNELS=0"
      "no_mbist    rtl/mlb_sn.f  NUM_MEMS=0"
      "mems4       rtl/mlb_sn.f  NUM_MEMS=4 MEM_ADDR_WIDTH=14 MEM_DATA_WIDTH=64 MEM_READ_LATENCY=2"
      "mems1       rtl/mlb_sn.f  NUM_MEMS=1 MEM_ADDR_WIDTH=4 MEM_DATA_WIDTH=8"
      "no_spares   rtl/mlb_sn.f  SPARE_ROWS=0 SPARE_COLS=0"
      "rows_only   rtl/mlb_sn.f  SPARE_ROWS=1 SPARE_COLS=0"
      "cols_only   rtl/mlb_sn.f  SPARE_ROWS=0 SPARE_COLS=1"
    )
    ;;
  *)
    echo "unknown block $block (lbist or sn)" >&2
    exit 1
    ;;
esac

sva_list() {
  case $1 in
    rtl/mlb.f) echo rtl/mlb_sva.f ;;
    rtl/mlb_noedt.f) echo rtl/mlb_sva_noedt.f ;;
    rtl/mlb_sn.f) echo rtl/mlb_sn_sva.f ;;
  esac
}

status=0

# Verible formatting of every SystemVerilog source of the block
echo "== format $block"
if [ "$block" = lbist ]; then
  sources=()
  for file in rtl/*.sv rtl/sva/*.sv syn/*.sv dv/tb/*.sv dv/unit/*/*.sv dv/formal/*.sv; do
    case $(basename "$file") in
      mlb_sn_* | mlb_mbist_*) ;;
      *) sources+=("$file") ;;
    esac
  done
else
  sources=(rtl/mlb_sn_*.sv rtl/mlb_mbist_*.sv rtl/sva/mlb_sn_*.sv rtl/sva/mlb_mbist_*.sv dv/sn/*/*.sv
    dv/sn/unit/*/*.sv)
fi
for file in "${sources[@]}"; do
  [ -e "$file" ] || continue
  if ! verible-verilog-format --flagfile=rtl/verible.flags --verify "$file" >/dev/null 2>&1; then
    echo "FAIL format $file"
    status=1
  fi
done

for entry in "${builds[@]}"; do
  read -r name list params <<<"$entry"
  vparams=()
  sparams=()
  for p in $params; do
    vparams+=("-G$p")
    sparams+=("-G" "$p")
  done

  echo "== lint $block $name"
  if ! verilator --lint-only -Wall --quiet --top-module "$top" "$waivers" \
      -f "$list" -f "$(sva_list "$list")" "${vparams[@]}"; then
    echo "FAIL verilator $name"
    status=1
  fi
  if ! slang --quiet --top "$top" -f "$list" "${sparams[@]}"; then
    echo "FAIL slang $name"
    status=1
  fi
done

if [ "$status" -ne 0 ]; then
  echo "lint $block: FAILED"
  exit 1
fi
echo "lint $block: all builds clean"
