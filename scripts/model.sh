#!/usr/bin/env bash
# =============================================================================
# model.sh : Murphi models of the scan network protocol, checked with rumur
# =============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp

build=build/sn_model
limit=300
mkdir -p "$build"

if ! command -v rumur >/dev/null 2>&1; then
  apt-get update
  apt-get install -y rumur
fi

# run name, model, constants the run overrides
runs=(
  "types   dv/sn/murphi/sn_link.m  PACKETS=2 RESETS=1 TESTER_EXTRAS=0 FULL_MENU=1 CHECK_PROGRESS=0"
  "extras  dv/sn/murphi/sn_link.m  PACKETS=2 RESETS=1 TESTER_EXTRAS=1 FULL_MENU=0 CHECK_PROGRESS=1"
  "resets  dv/sn/murphi/sn_link.m  PACKETS=2 RESETS=2 TESTER_EXTRAS=0 FULL_MENU=0 CHECK_PROGRESS=1"
)

status=0
for entry in "${runs[@]}"; do
  read -r name model settings <<<"$entry"
  source="$build/$name.m"
  cp "$model" "$source"
  for setting in $settings; do
    key=${setting%%=*}
    value=${setting#*=}
    sed -i -E "s/^( +$key +: ).*;/\1$value;/" "$source"
    if ! grep -qE "^ +$key +: $value;" "$source"; then
      echo "FAIL $name: $model has no constant $key"
      exit 1
    fi
  done

  rumur --threads 2 --deadlock-detection stuck --output "$build/$name.c" "$source"
  cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread

  start=$SECONDS
  if timeout "$limit" "$build/$name" >"$build/$name.log" 2>&1 \
      && grep -q "No error found" "$build/$name.log"; then
    states=$(grep -A2 "State Space Explored" "$build/$name.log" | grep -o "[0-9]* states" | head -1)
    echo "PASS $name: $states in $((SECONDS - start)) s"
  else
    echo "FAIL $name after $((SECONDS - start)) s, see $build/$name.log"
    status=1
  fi
done

if [ "$status" -ne 0 ]; then
  echo "model: FAILED"
  exit 1
fi
echo "model: all runs pass"
