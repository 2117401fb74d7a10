#!/bin/bash
# Usage: model/run.sh [BUILD_DIR]
# Each model must pass, and each copy with a fault put in must fail with its own
# counterexample. Any other outcome fails, a time-out and a missing tool included.

set -u

here=$(cd "$(dirname "$0")" && pwd)
build=${1:-build/model}
limit=300

mkdir -p "$build" || exit 1

for tool in rumur cc timeout awk; do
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

  # a copy with a fault runs on one thread, so that it always stops at the same
  # counterexample rather than at whichever one a thread reaches first
  local threads=2
  [ "$expect" = pass ] || threads=1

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
  timeout -k 10 "$limit" "$build/$name" >>"$log" 2>&1
  local status=$?
  local took=$((SECONDS - start))
  local states
  states=$(grep -Eo '[0-9]+ states,' "$log" | tail -1 | tr -d ',')

  # timeout gives 124, or 137 once it has had to kill the verifier
  if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
    echo "FAIL $name: cut off at the limit of $limit s"
    failed=$((failed + 1))
  elif [ "$expect" = pass ]; then
    if [ "$status" -eq 0 ] && grep -q 'No error found' "$log"; then
      echo "PASS $name: no error, $states in $took s"
      passed=$((passed + 1))
    elif grep -q 'error trace for' "$log"; then
      echo "FAIL $name: $(grep -A2 'error trace for' "$log" | tail -1 | sed 's/^[[:space:]]*//')"
      failed=$((failed + 1))
    else
      echo "FAIL $name: verifier exited with status $status and no result"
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

# fault NAME FROM TO: copy of the message model with one line changed
fault() {
  awk -v from="$2" -v to="$3" '
    { at = index($0, from) }
    at { $0 = substr($0, 1, at - 1) to substr($0, at + length(from)); hits++ }
    { print }
    END { exit hits != 1 }
  ' "$here/queue_msg.m" >"$build/$1.m"
  if [ $? -ne 0 ]; then
    echo "FAIL $1: the text to change is not found exactly once in queue_msg.m"
    failed=$((failed + 1))
    return 1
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

# message model faults, one for each property
if fault msg_early_grant 'sched = S_STOP & inflight = 0 & qmsg = Q_NONE' \
    'sched = S_STOP & qmsg = Q_NONE'; then
  verify msg_early_grant "$build/msg_early_grant.m" \
    'no command while the sequencer owns the bus'
fi
if fault msg_drain_grant 'sched = S_STOP & inflight = 0 & qmsg = Q_NONE' \
    'sched = S_STOP & inflight = 0 & qmsg = Q_NONE & (forall e: Rd do !rq[e].valid endforall)'; then
  verify msg_drain_grant "$build/msg_drain_grant.m" 'deadlock'
fi
if fault msg_no_raw 'rq[e].dep[mw] := !wq[mw].issued;' 'rq[e].dep[mw] := false;'; then
  verify msg_no_raw "$build/msg_no_raw.m" \
    'read returned data other than the latest write before it'
fi
if fault msg_no_waw 'wq[w].dep_w[u] := !wq[u].issued;' 'wq[w].dep_w[u] := false;'; then
  verify msg_no_waw "$build/msg_no_waw.m" 'writes issued out of entry order'
fi
if fault msg_no_free_guard \
    '& !(exists e: Rd do rq[e].valid & rq[e].fwd & rq[e].src = w endexists)' ''; then
  verify msg_no_free_guard "$build/msg_no_free_guard.m" 'forward source is live'
fi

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
