#!/usr/bin/env bash
# Check the reservation and release model in each of its sizes.
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
model=$root/dv/murphi/resv_msg.m
build=${MODEL_BUILD:-$root/build/seq/murphi}
limit=${MODEL_LIMIT:-300}
mkdir -p "$build"

# Write a copy of the model with some constants changed
variant() {
  local name=$1
  shift
  cp "$model" "$build/$name.m"
  for setting in "$@"; do
    sed -i "s/^\(  ${setting%%=*} *:\).*/\1 ${setting#*=};/" "$build/$name.m"
  done
}

# Generate, compile and run one variant; expect "pass" or "fail"
check() {
  local name=$1 expect=$2 bound=$3
  local args=(--deadlock-detection stuck)
  # A bounded search is exact only in breadth-first order on one thread
  if [ "$bound" != 0 ]; then
    args+=(--threads 1 --bound "$bound")
  fi
  echo "model $name: generating"
  if ! rumur "${args[@]}" "$build/$name.m" -o "$build/$name.c" > "$build/$name.gen.log" 2>&1; then
    echo "FAIL $name: the model did not translate, see $build/$name.gen.log"
    return 1
  fi
  if ! gcc -std=c11 -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread > "$build/$name.cc.log" 2>&1; then
    echo "FAIL $name: the checker did not compile, see $build/$name.cc.log"
    return 1
  fi
  echo "model $name: checking (limit ${limit} s)"
  timeout "$limit" "$build/$name" > "$build/$name.log" 2>&1
  local rc=$?
  grep -E "states, .* rules fired" "$build/$name.log" | sed "s/^\s*/model $name: /"
  if [ $rc -eq 124 ]; then
    echo "FAIL $name: no answer within ${limit} s"
    return 1
  fi
  if grep -q "No error found" "$build/$name.log"; then
    result=pass
  elif grep -q "error(s) found" "$build/$name.log"; then
    result=fail
    grep -A2 "error trace for" "$build/$name.log" | sed -n 3p | sed "s/^\s*/model $name: /"
  else
    echo "FAIL $name: unreadable result, see $build/$name.log"
    return 1
  fi
  if [ "$result" = "$expect" ]; then
    echo "PASS $name: $result as expected"
    return 0
  fi
  echo "FAIL $name: $result, expected $expect (see $build/$name.log)"
  return 1
}

status=0

# Second NP behind a blocked head while the posted frontier wraps
wrap=(SEQ_MOD=4 SEQ_HALF=2 WINDOW=2 SLOTS_P0=1 SLOTS_NP0=2 SLOTS_CPL0=0 SLOTS_P1=0 SLOTS_NP1=0
  SLOTS_CPL1=0 NUM_PLANES=1 MAX_OUT=1 MAX_MSG=2 USE_RO=false USE_IDO=false MAX_CELLS=1
  USE_DRAIN=false)
variant wrap_head_only "${wrap[@]}" CHECKPOINT=false
check wrap_head_only fail 0 || status=1
variant wrap "${wrap[@]}" CHECKPOINT=true
check wrap pass 0 || status=1

# Two sources colliding on the floor and the shared pool
pool=(SEQ_MOD=4 SEQ_HALF=2 WINDOW=2 SLOTS_P0=1 SLOTS_NP0=1 SLOTS_CPL0=0 SLOTS_P1=1 SLOTS_NP1=0
  SLOTS_CPL1=0 NUM_PLANES=1 FLOOR_CELLS=1 SHARED_CELLS=2 CAP_P=2 CAP_NP=1 MAX_MSG=3
  USE_RO=false USE_IDO=false USE_DRAIN=false)
variant pool "${pool[@]}"
check pool pass "${POOL_BOUND:-24}" || status=1

# Relaxed and ID-based ordering over two planes, window denies, plane drain
order=(SEQ_MOD=8 SEQ_HALF=4 WINDOW=2 SLOTS_P0=3 SLOTS_NP0=0 SLOTS_CPL0=0 SLOTS_P1=0 SLOTS_NP1=0
  SLOTS_CPL1=0 NUM_PLANES=2 MAX_MSG=3 USE_RO=true USE_IDO=true MAX_CELLS=1 USE_DRAIN=true)
variant order "${order[@]}"
check order pass "${ORDER_BOUND:-20}" || status=1

exit $status
