#!/usr/bin/env bash
# =============================================================================
# lint.sh : Verilator and slang lint of every shipped build
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."

# build name, file list, parameter overrides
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

status=0

# Verible formatting of every SystemVerilog source
echo "== format"
for file in rtl/*.sv rtl/sva/*.sv syn/*.sv dv/tb/*.sv dv/unit/*/*.sv dv/formal/*.sv; do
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

  sva_list=rtl/mlb_sva.f
  if [ "$list" = "rtl/mlb_noedt.f" ]; then
    sva_list=rtl/mlb_sva_noedt.f
  fi

  echo "== lint $name"
  if ! verilator --lint-only -Wall --quiet --top-module mlb_top rtl/mlb_lint.vlt \
      -f "$list" -f "$sva_list" "${vparams[@]}"; then
    echo "FAIL verilator $name"
    status=1
  fi
  if ! slang --quiet --top mlb_top -f "$list" "${sparams[@]}"; then
    echo "FAIL slang $name"
    status=1
  fi
done

if [ "$status" -ne 0 ]; then
  echo "lint: FAILED"
  exit 1
fi
echo "lint: all builds clean"
