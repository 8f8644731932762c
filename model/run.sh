#!/usr/bin/env bash
# Model checks of the protocol and the context store
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=$root/build/model
limit=300
mkdir -p "$build"

if ! command -v rumur > /dev/null; then
  echo "FAIL: rumur is not installed (apt-get install rumur)"
  exit 1
fi

# Generate and compile one verifier: build_check NAME SOURCE [SED_EXPRESSION]
build_check() {
  local name=$1 source=$2 edit=${3:-}
  if [ -n "$edit" ]; then
    sed "$edit" "$source" > "$build/$name.m"
    if cmp -s "$source" "$build/$name.m"; then
      echo "$name: FAIL, the constants to change were not found"
      return 1
    fi
  else
    cp "$source" "$build/$name.m"
  fi
  echo "$name: generating and compiling"
  if ! rumur --quiet --deadlock-detection stuck --output "$build/$name.c" "$build/$name.m" ||
    ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread 2> "$build/$name.cc.log"; then
    echo "$name: FAIL, the verifier did not build"
    return 1
  fi
}

# Run one verifier under the time limit and write its result line
run_check() {
  local name=$1 start end status states
  echo "$name: running"
  start=$(date +%s)
  timeout "$limit" "$build/$name" > "$build/$name.log" 2>&1
  status=$?
  end=$(date +%s)
  states=$(grep -o '[0-9]* states, [0-9]* rules fired' "$build/$name.log" | head -n 1)
  if [ "$status" -eq 124 ]; then
    echo "$name: FAIL, stopped after ${limit} s" > "$build/$name.result"
  elif [ "$status" -ne 0 ] || ! grep -q 'No error found' "$build/$name.log"; then
    echo "$name: FAIL after $((end - start)) s, ${states:-no state count}, see $build/$name.log" > "$build/$name.result"
  else
    echo "$name: pass, ${states}, $((end - start)) s" > "$build/$name.result"
  fi
  cat "$build/$name.result"
}

echo "Building verifiers in $build"
# The second protocol run has three ITT entries, so three transactions are
# outstanding at once, and a budget of one fault.
build_check protocol "$root/model/protocol.m" || exit 1
build_check protocol_outstanding "$root/model/protocol.m" \
  's/^  ITT_SIZE: .*;/  ITT_SIZE: 3;/; s/^  FAULT_BUDGET: .*;/  FAULT_BUDGET: 1;/' || exit 1
build_check ctx_store "$root/model/ctx_store.m" || exit 1

# Run the two protocol checks side by side, then the context store
overall=0
start=$(date +%s)
run_check protocol &
first=$!
run_check protocol_outstanding &
second=$!
wait "$first" "$second"
echo "protocol model: $(( $(date +%s) - start )) s wall time"
run_check ctx_store

echo
for name in protocol protocol_outstanding ctx_store; do
  cat "$build/$name.result"
  grep -q ': pass' "$build/$name.result" || overall=1
done
if [ "$overall" -ne 0 ]; then
  echo "model checks FAILED"
else
  echo "model checks passed"
fi
exit "$overall"
