#!/usr/bin/env bash
# runs the model self-tests with the simulator command in SIM_CMD
set -u
sim=${SIM_CMD:?SIM_CMD is not set}
out=${BUILD:-build}/devmodel
mkdir -p "$out"
passed=0
failed=0
while read -r name flist top seed; do
  log="$out/${name}.log"
  timeout 600 $sim -f "$flist" --top "$top" --seed "$seed" +TEST="$name" > "$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q "TEST $name PASSED" "$log"; then
    echo "PASS $name"
    passed=$((passed + 1))
  else
    echo "FAIL $name rc=$rc (log $log)"
    failed=$((failed + 1))
  fi
done < <(grep -v '^\s*#' dv/model/test/list.txt | grep -v '^\s*$')
echo "model: $passed passed, $failed failed"
[ $passed -gt 0 ] && [ $failed -eq 0 ]
