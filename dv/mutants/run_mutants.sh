#!/usr/bin/env bash
# applies each row of mutants.tsv to a copy of the tree and runs the row's test against it
set -u
build=${BUILD:-build}
jobs=${JOBS:-4}
sim=${SIM_CMD:?SIM_CMD is not set}
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
root=$(pwd)
case $build in
  /*) out="$build/mutants" ;;
  *) out="$root/$build/mutants" ;;
esac
mkdir -p "$out"
case $table in
  /*) ;;
  *) table="$root/$table" ;;
esac
[ -f "$table" ] || { echo "missing $table"; exit 1; }

run_one_test() {
  local dir=$1 test=$2
  local name seed flist top args row
  row=$(grep -h "^$test " "$root/dv/tests/list.txt" 2>/dev/null | head -n 1)
  if [ -n "$row" ]; then
    read -r name seed args <<< "$row"
    flist=dv/tb/tb.f
    top=tb_top
  else
    row=$(grep -h "^$test " "$root/dv/unit/list.txt" "$root/dv/trn_tb/list.txt" "$root/dv/sys_tb/list.txt" \
      2>/dev/null | head -n 1)
    read -r name flist top seed args <<< "$row"
  fi
  [ -n "${name:-}" ] || { echo "NOTEST"; return; }
  local log="$dir/$test.log"
  (cd "$dir" && timeout 900 $sim -f "$flist" --top "$top" --seed "$seed" +TEST="$name" $args > "$log" 2>&1)
  local rc=$?
  if [ $rc -eq 124 ]; then
    echo "TIMEOUT"
  elif [ $rc -ne 0 ] && grep -qE '^[^ ]+(:[0-9]+)*: error:' "$log"; then
    echo "BUILDERR"
  elif [ $rc -ne 0 ] || ! grep -q "TEST $name PASSED" "$log"; then
    echo "KILLED"
  else
    echo "SURVIVED"
  fi
}

# a row names one test or several joined by commas; any failing one kills the mutant
run_row() {
  local id=$1 tests=$4
  local dir="$out/$id"
  rm -rf "$dir"
  mkdir -p "$dir"
  # the testbench file lists also read the concurrent forms of the proofs, and the register bench the header
  cp -r "$root/rtl" "$root/dv" "$root/formal" "$root/sw" "$dir/"
  python3 "$root/dv/mutants/apply_mutant.py" "$table" "$id" "$dir" || { echo "NOAPPLY $id"; return; }
  local verdict=SURVIVED test result
  for test in ${tests//,/ }; do
    result=$(run_one_test "$dir" "$test")
    case $result in
      KILLED) verdict="KILLED"; break ;;
      SURVIVED) ;;
      *) verdict="$result"; break ;;
    esac
  done
  echo "$verdict $id"
}
export -f run_row run_one_test
export sim out root table

tail -n +2 "$table" | awk -F'\t' '{ print $1, $2, $3, $7 }' \
  | xargs -P "$jobs" -L 1 bash -c 'run_row "$@"' _ | sort > "$out/results.txt"
cat "$out/results.txt"
waived=$(grep -c . dv/mutants/waived.txt 2>/dev/null || echo 0)
killed=$(grep -c '^KILLED' "$out/results.txt")
bad=$(grep -vc '^KILLED' "$out/results.txt")
echo "mutants: $killed killed, $bad not killed, $waived waived"
# rows are drawn 30 at a time (m01 to m30, m31 to m60, m61 to m90), and each draw may waive at most two
over=$(awk '{ n = substr($1, 2) + 0; draw[int((n - 1) / 30)]++ } END { for (d in draw) if (draw[d] > 2) print d + 1 }' dv/mutants/waived.txt)
[ -z "$over" ] || { echo "more than two waivers in draw $over"; exit 1; }
unwaived=$(grep -v '^KILLED' "$out/results.txt" | awk '{ print $2 }' | grep -vxF -f <(awk '{ print $1 }' dv/mutants/waived.txt 2>/dev/null))

# the rows named in proved.txt are proved again in every run
claimed=$(awk '{ print $1 }' dv/mutants/proved.txt 2>/dev/null | grep -xF -f <(tail -n +2 "$table" | cut -f 1))
: > "$out/proofs.txt"
if [ -n "$claimed" ]; then
  BUILD="$build" JOBS="$jobs" bash dv/mutants/equiv/prove.sh $claimed > "$out/proofs.txt" 2>&1
  cat "$out/proofs.txt"
fi

# a survivor whose proof passed and a survivor listed as a known issue (mutant:ID) are reported and do
# not fail the run; any other outcome does
unresolved=""
proved=0
for id in $unwaived; do
  verdict=$(awk -v id="$id" '$2 == id { print $1 }' "$out/results.txt")
  if [ "$verdict" = SURVIVED ] && grep -q "^PROVED  $id " "$out/proofs.txt"; then
    echo "proved equivalent: $id (dv/mutants/equiv/$id.cfg)"
    proved=$((proved + 1))
  elif [ "$verdict" = SURVIVED ] && grep -q "^mutant:$id " dv/tests/known_issues.txt 2>/dev/null; then
    echo "known issue: $id survives (dv/tests/known_issues.txt)"
  else
    unresolved="$unresolved $id"
  fi
done
echo "mutants proved equivalent: $proved"
[ -z "$unresolved" ] || { echo "not killed, proved or waived:$unresolved"; exit 1; }
