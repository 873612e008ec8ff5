#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/../.."

build=build/model
limit=${MODEL_TIMEOUT:-300}
threads=${MODEL_THREADS:-2}
mkdir -p "$build"

if ! command -v rumur >/dev/null; then
  echo "FAIL model: rumur not installed"
  exit 1
fi

# Build and run one configuration. The variants flip a constant and must reach the named error,
# which shows that the checks can fail.
check() {
  local name=$1 expect=$2 edit=$3
  local model=$build/$name.m log=$build/$name.log

  sed -e "$edit" dv/formal/watermark.m >"$model"
  if ! rumur --threads "$threads" --deadlock-detection stuck --value-type int16_t \
      --output "$build/$name.c" "$model" >"$log" 2>&1 ||
    ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread >>"$log" 2>&1; then
    echo "FAIL model $name: build, see $log"
    return 1
  fi

  timeout "$limit" "$build/$name" >>"$log" 2>&1
  local status=$?
  if [ "$status" -eq 124 ]; then
    echo "FAIL model $name: no result within $limit s"
    return 1
  fi

  local states
  states=$(grep -Eo '[0-9]+ states' "$log" | tail -n 1)
  if [ -z "$expect" ]; then
    if [ "$status" -eq 0 ] && grep -q 'No error found' "$log"; then
      echo "PASS model $name ($states)"
      return 0
    fi
    echo "FAIL model $name: $(grep -m 1 -iE 'error|failed' "$log"), see $log"
    return 1
  fi

  if [ "$status" -ne 0 ] && grep -q "$expect" "$log"; then
    echo "PASS model $name finds \"$expect\""
    return 0
  fi
  echo "FAIL model $name: expected \"$expect\", see $log"
  return 1
}

result=0
check watermark "" "s/^//" || result=1
if [ "${MODEL_VARIANTS:-1}" = 1 ]; then
  check watermark_unguarded "reference window needs a discarded entry" \
    "s/FRONTIER_GUARD: *true/FRONTIER_GUARD: false/" || result=1
  check watermark_frontier_rejoin "a late source in time rejoins" \
    "s/FRONTIER_REJOIN: *false/FRONTIER_REJOIN: true/" || result=1
fi
exit $result
