#!/usr/bin/env bash
# runs dv/tests/list.txt (top level), dv/unit/list.txt (unit benches), dv/trn_tb/list.txt (training unit) and
# dv/sys_tb/list.txt (controller with training unit) in parallel
set -u
build=${BUILD:-build}
jobs=${JOBS:-4}
sim=${SIM_CMD:?SIM_CMD is not set}
out="$build/test"
mkdir -p "$out"
rows="$out/rows.txt"
: > "$rows"

# unit, training-unit and system rows: name filelist top seed [plusargs]
list_rows() {
  if [ ! -f "$1" ]; then
    echo "missing test list $1"
    exit 1
  fi
  grep -v '^\s*#' "$1" | grep -v '^\s*$' | while read -r name flist top seed args; do
    echo "$name $seed $flist $top ${args:-}" >> "$rows"
  done
}

# the system rows are the longest, so they start first
list_rows dv/sys_tb/list.txt || exit 1
# top-level rows: name seed [+SIZES=pnr] [plusargs]
# +SIZES=pnr runs the bench on a copy of the rtl with the reduced sizes of the layout, made once here before any
# row starts and reported as name@pnr
pnr_tb="$build/sizes_pnr/tb.f"
if [ -f dv/tests/list.txt ]; then
  grep -v '^\s*#' dv/tests/list.txt | grep -v '^\s*$' | while read -r name seed args; do
    case " ${args:-} " in
      *" +SIZES=pnr "*) echo "$name@pnr $seed $pnr_tb tb_top $(echo " $args " | sed 's/ +SIZES=pnr / /')" >> "$rows" ;;
      *) echo "$name $seed dv/tb/tb.f tb_top ${args:-}" >> "$rows" ;;
    esac
  done
fi
for list in dv/unit/list.txt dv/trn_tb/list.txt; do
  list_rows "$list" || exit 1
done
# xargs joins a line that ends in a blank to the next one
sed -i 's/[[:space:]]*$//' "$rows"
# ONLY, a regular expression, keeps the rows whose name it matches in whole
if [ -n "${ONLY:-}" ]; then
  grep -E "^($ONLY) " "$rows" > "$rows.only" || true
  mv "$rows.only" "$rows"
fi
if grep -q "^[^ ]*@pnr " "$rows"; then
  bash syn/pnr/sizes.sh "$build/sizes_pnr" > /dev/null || exit 1
  sed "s|^-f rtl/fly_top.f\$|-f $build/sizes_pnr/fly_top.f|" dv/tb/tb.f > "$pnr_tb"
  grep -q "sizes_pnr/fly_top.f" "$pnr_tb" || { echo "no rtl file list in dv/tb/tb.f"; exit 1; }
fi
if [ ! -s "$rows" ]; then
  echo "no tests listed"
  exit 1
fi

run_one() {
  local name=$1 seed=$2 flist=$3 top=$4
  local test=${name%@pnr}
  shift 4
  local log="$out/${name}_${seed}.log"
  timeout 900 $sim -f "$flist" --top "$top" --seed "$seed" +TEST="$test" "$@" > "$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -q "TEST $test PASSED" "$log"; then
    echo "PASS $name $seed"
  else
    echo "FAIL $name $seed rc=$rc"
  fi
}
export -f run_one
export sim out

results="$out/results.txt"
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ < "$rows" | sort > "$results"

known=dv/tests/known_issues.txt
passed=0
failed=0
known_failed=0
while read -r verdict name seed _; do
  listed=0
  # a known-issue line names a test and, when its second word is a number, one seed of it
  if [ -f "$known" ] && { grep -qE "^$name $seed( |$)" "$known" \
      || grep -E "^$name( |$)" "$known" | grep -qvE "^$name [0-9]+( |$)"; }; then
    listed=1
  fi
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    [ $listed -eq 1 ] && echo "passes but is listed as a known issue: $name $seed"
  elif [ $listed -eq 1 ]; then
    known_failed=$((known_failed + 1))
    echo "known issue: $name $seed (log $out/${name}_${seed}.log)"
  else
    failed=$((failed + 1))
    echo "FAILED: $name $seed (log $out/${name}_${seed}.log)"
  fi
done < "$results"

echo "known issues that failed as listed: $known_failed"
echo "test: $passed passed, $failed failed"
[ $failed -eq 0 ]
