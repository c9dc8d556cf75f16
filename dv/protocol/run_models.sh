#!/usr/bin/env bash
# Model check of the compounding protocol

set -u -o pipefail

ROOT=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
OUT="$ROOT/build/protocol"
LIMIT=${MODEL_TIME_LIMIT:-300}
THREADS=${MODEL_THREADS:-2}
MODELS=(cmp_msg cmp_pipe)

# Install Rumur when it is missing
if ! command -v rumur >/dev/null 2>&1; then
  if [ "$(id -u)" -eq 0 ]; then
    echo "model: installing rumur"
    apt-get update -qq && apt-get install -y -qq rumur >/dev/null
  fi
fi
for tool in rumur gcc timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "FAIL model: $tool not found"
    echo "0 passed, ${#MODELS[@]} failed"
    exit 1
  fi
done
mkdir -p "$OUT"
echo "model: $(rumur --version), $THREADS threads, ${LIMIT} s limit"

passed=0
failed=0
for model in "${MODELS[@]}"; do
  src="$ROOT/dv/protocol/$model.m"
  log="$OUT/$model.log"

  # Generate and compile the checker
  echo "model: $model, generating"
  if ! rumur --threads "$THREADS" --deadlock-detection stuck --colour off \
       --output "$OUT/$model.c" "$src" >"$OUT/$model.gen.log" 2>&1; then
    cat "$OUT/$model.gen.log"
    echo "FAIL $model: rumur could not generate the checker"
    failed=$((failed + 1))
    continue
  fi
  echo "model: $model, compiling"
  if ! gcc -std=gnu11 -O2 -mcx16 -o "$OUT/$model" "$OUT/$model.c" -lpthread \
       >"$OUT/$model.cc.log" 2>&1; then
    cat "$OUT/$model.cc.log"
    echo "FAIL $model: the checker did not compile"
    failed=$((failed + 1))
    continue
  fi

  # Run with the time limit
  echo "model: $model, checking"
  start=$(date +%s.%N)
  timeout "$LIMIT" "$OUT/$model" >"$log" 2>&1 </dev/null
  status=$?
  seconds=$(echo "$(date +%s.%N) $start" | awk '{printf "%.1f", $1 - $2}')
  explored=$(grep -E '^[[:space:]]*[0-9]+ states,' "$log" | tail -n 1 \
    | sed -e 's/^[[:space:]]*//' -e 's/ in [0-9]*s\.$//')

  if [ "$status" -eq 124 ]; then
    echo "FAIL $model: no result within $LIMIT s"
    failed=$((failed + 1))
  elif [ "$status" -eq 0 ] && grep -q "No error found" "$log"; then
    echo "PASS $model: $explored, ${seconds} s"
    passed=$((passed + 1))
  else
    reason=$(grep -A 2 -E 'error trace for the error|violated' "$log" \
      | grep -v -E '^(--)?$|error trace' | head -n 1 | sed 's/^[[:space:]]*//')
    echo "FAIL $model: ${reason:-checker exit status $status}, trace in $log"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
