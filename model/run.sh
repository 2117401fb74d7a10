#!/bin/bash
# Checks the channel queue models with rumur. Usage: model/run.sh [BUILD_DIR]
# Each model must pass, and each pipeline variant with one bypass removed must fail
# with its known counterexample. Exits non-zero on any other outcome, or when a tool
# is missing.

set -u

here=$(cd "$(dirname "$0")" && pwd)
build=${1:-build/model}
threads=2
limit=300

mkdir -p "$build" || exit 1

for tool in rumur cc timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "model: $tool not found (install the Debian package rumur and a C compiler)"
    echo "0 passed, 1 failed"
    exit 1
  fi
done

passed=0
failed=0

# verify NAME SOURCE EXPECT: EXPECT is "pass" or a message the error trace must contain
verify() {
  local name=$1
  local source=$2
  local expect=$3
  local log="$build/$name.log"

  if ! rumur --threads "$threads" --pack-state off --output "$build/$name.c" "$source" \
      >"$log" 2>&1; then
    echo "FAIL $name: rumur did not translate the model"
    failed=$((failed + 1))
    return
  fi
  if ! cc -std=c11 -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread >>"$log" 2>&1; then
    echo "FAIL $name: the verifier did not compile"
    failed=$((failed + 1))
    return
  fi

  local start=$SECONDS
  timeout "$limit" "$build/$name" >>"$log" 2>&1
  local status=$?
  local took=$((SECONDS - start))
  local states
  states=$(grep -Eo '[0-9]+ states,' "$log" | tail -1 | tr -d ',')

  if [ "$status" -eq 124 ]; then
    echo "FAIL $name: no result within $limit s"
    failed=$((failed + 1))
  elif [ "$expect" = pass ]; then
    if [ "$status" -eq 0 ] && grep -q 'No error found' "$log"; then
      echo "PASS $name: no error, $states in $took s"
      passed=$((passed + 1))
    else
      echo "FAIL $name: $(grep -A2 'error trace for' "$log" | tail -1 | sed 's/^[[:space:]]*//')"
      failed=$((failed + 1))
    fi
  else
    if [ "$status" -ne 0 ] && grep -A2 'error trace for' "$log" | grep -qF "$expect"; then
      echo "PASS $name: counterexample found ($expect) in $took s"
      passed=$((passed + 1))
    else
      echo "FAIL $name: expected the counterexample '$expect'"
      failed=$((failed + 1))
    fi
  fi
}

# variant NAME CONSTANT: copy of the pipeline model with one bypass removed
variant() {
  sed "s/^  $2: true;/  $2: false;/" "$here/queue_pipe.m" >"$build/$1.m"
  if ! grep -q "^  $2: false;" "$build/$1.m"; then
    echo "FAIL $1: constant $2 not found in queue_pipe.m"
    failed=$((failed + 1))
    return 1
  fi
}

verify queue_msg "$here/queue_msg.m" pass
verify queue_pipe "$here/queue_pipe.m" pass

if variant pipe_no_issue_bypass SAME_CYCLE_ISSUE; then
  verify pipe_no_issue_bypass "$build/pipe_no_issue_bypass.m" \
    'read entry waits only on a live write'
fi
if variant pipe_no_entry_bypass SAME_CYCLE_ENTRY; then
  verify pipe_no_entry_bypass "$build/pipe_no_entry_bypass.m" \
    'read returned data other than the latest write before it'
fi
if variant pipe_no_free_guard FREE_GUARD; then
  verify pipe_no_free_guard "$build/pipe_no_free_guard.m" \
    'forward source is live'
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
