#!/usr/bin/env bash
set -u
build=${BUILD:-build}/coverage
jobs=${JOBS:-8}
here=$(dirname "$0")
mkdir -p "$build/dat" "$build/failed" "$build/logs"
rm -f "$build"/dat/*.dat "$build"/failed/*.dat "$build"/logs/*.log "$build/known.dat"

command -v verilator > /dev/null || { echo "coverage: verilator not found"; exit 1; }
command -v verilator_coverage > /dev/null || { echo "coverage: verilator_coverage not found"; exit 1; }
command -v perl > /dev/null || { echo "coverage: perl not found"; exit 1; }
command -v c++ > /dev/null || { echo "coverage: no c++ compiler found"; exit 1; }

vflags=(--cc --exe --main --timing --assert --coverage-line --coverage-user -O1 -Wno-fatal -Wno-lint -Wno-style)

# a generated file above this size holds a test program, whose tasks the verilator inlines into one coroutine
big_cpp=$((10 * 1024 * 1024))

# rows as in make test: name seed filelist top [plusargs]
# a +SIZES=pnr row (name@pnr) is listed as not run. make test runs it on a reduced-size copy of the rtl, whose
# points are not those of the shipped rtl, and it would need a second tb_top build as long as the first
rows="$build/rows.txt"
reduced="$build/reduced.txt"
: > "$rows"
: > "$reduced"
grep -v '^\s*#' dv/tests/list.txt | grep -v '^\s*$' | while read -r name seed args; do
  case " ${args:-} " in
    *" +SIZES=pnr "*) echo "$name@pnr $seed" >> "$reduced" ;;
    *) echo "$name $seed dv/tb/tb.f tb_top ${args:-}" >> "$rows" ;;
  esac
done
grep -v '^\s*#' dv/unit/list.txt | grep -v '^\s*$' | while read -r name flist top seed args; do
  echo "$name $seed $flist $top ${args:-}" >> "$rows"
done
sed -i 's/[[:space:]]*$//' "$rows"
# the long rows start first, so that they do not set the end of the run
{ grep -E '^(bandwidth_stream|regress) ' "$rows"; grep -vE '^(bandwidth_stream|regress) ' "$rows"; } > "$rows.order"
mv "$rows.order" "$rows"

# every row writes its own log and data file, named by test and seed
same=$(awk '{print $1 "_" $2}' "$rows" | sort | uniq -d)
if [ -n "$same" ]; then
  echo "coverage: more than one row of the same test and seed:" $same
  exit 1
fi

# a bench whose file list holds no shipped module besides the package adds nothing to the figures
holds_rtl() {
  grep -v 'fly_pkg.sv' "$1" | grep -q '^\(-f \)\?rtl/'
}

benches="$build/benches.txt"
skipped="$build/skipped.txt"
: > "$benches"
: > "$skipped"
awk '{print $3, $4}' "$rows" | sort -u | while read -r flist top; do
  if holds_rtl "$flist"; then
    echo "$flist $top" >> "$benches"
  else
    echo "$top" >> "$skipped"
  fi
done

# The model is compiled at -O2 and the run-once code at -O0. A test program coroutine takes minutes to compile
# at -O0 and far longer at any higher level, so it stays at -O0 and is started first. It then uses the
# precompiled header of the -O0 code, because gcc refuses a header compiled at another level.
compile_one() {
  local dir=$1 prefix=$2 cpus=$3
  local first=()
  {
    echo "OPT_FAST := -O2"
    echo "OPT_SLOW := -O0"
    echo "OPT_GLOBAL := -O2"
    for cpp in "$dir/$prefix"*.cpp; do
      case $cpp in *__Slow.cpp) continue ;; esac
      [ "$(stat -c %s "$cpp")" -gt "$big_cpp" ] || continue
      local obj
      obj=$(basename "$cpp" .cpp).o
      first+=("$obj")
      echo "$obj: private OPT_FAST := -O0"
      echo "$obj: private VK_PCH_I_FAST := -include ${prefix}__pch.h.slow"
      echo "$obj: ${prefix}__pch.h.slow.gch"
    done
  } > "$dir/opt.mk"

  # make starts the first goals first only when their prerequisites are already built
  make -C "$dir" -f "$prefix.mk" -f opt.mk -j 2 "${prefix}__pch.h.fast.gch" "${prefix}__pch.h.slow.gch" \
    && make -C "$dir" -f "$prefix.mk" -f opt.mk -j "$cpus" "${first[@]}" default
}

# one build per bench, every row of that bench reuses it
build_one() {
  local flist=$1 top=$2 cpus=$3
  local dir="$build/obj_$top"
  local log="$build/logs/build_$top.log"
  local start=$SECONDS
  if verilator "${vflags[@]}" -f "$flist" --top-module "$top" -Mdir "$dir" > "$log" 2>&1 \
      && compile_one "$dir" "V$top" "$cpus" >> "$log" 2>&1; then
    touch "$dir/built"
    echo "built $top in $((SECONDS - start)) s"
  else
    mkdir -p "$dir"
    touch "$dir/failed"
    echo "BUILD FAILED $top (log $build/logs/build_$top.log)"
    return 1
  fi
}

rm -f "$build"/obj_*/built "$build"/obj_*/failed
pids=()
while read -r flist top; do
  if [ "$top" = tb_top ]; then
    build_one "$flist" "$top" "$jobs" &
  else
    build_one "$flist" "$top" 2 &
  fi
  pids+=($!)
done < "$benches"

# a row starts once its bench is built, so the top-level rows run while the unit benches still compile
run_one() {
  local name=$1 seed=$2 top=$4
  shift 4
  local dir="$build/obj_$top"
  local tag="${name}_${seed}"
  if ! grep -q " $top\$" "$build/benches.txt"; then
    echo "SKIP $name $seed"
    return
  fi
  while [ ! -e "$dir/built" ] && [ ! -e "$dir/failed" ]; do
    sleep 2
  done
  if [ -e "$dir/failed" ]; then
    echo "FAIL $name $seed build"
    return
  fi
  local start=$SECONDS
  timeout 1200 "$dir/V$top" +TEST="$name" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +verilator+coverage+file+"$build/dat/$tag.dat" "$@" > "$build/logs/$tag.log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -q "TEST $name PASSED" "$build/logs/$tag.log"; then
    echo "PASS $name $seed $((SECONDS - start)) s"
  else
    [ -e "$build/dat/$tag.dat" ] && mv "$build/dat/$tag.dat" "$build/failed/$tag.dat"
    echo "FAIL $name $seed rc=$rc $((SECONDS - start)) s"
  fi
}
export -f run_one
export build

results="$build/results.txt"
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ < "$rows" | sort > "$results"

build_failed=0
for pid in "${pids[@]}"; do
  wait "$pid" || build_failed=1
done
[ $build_failed -eq 0 ] || exit 1

# a known-issue line names a test and, when its second word is a number, one seed of it
known=dv/tests/known_issues.txt
listed() {
  [ -f "$known" ] && { grep -qE "^$1 $2( |\$)" "$known" \
    || grep -E "^$1( |\$)" "$known" | grep -qvE "^$1 [0-9]+( |\$)"; }
}

failed=0
known_dat=()
while read -r verdict name seed _; do
  [ "$verdict" = FAIL ] || continue
  if listed "$name" "$seed"; then
    echo "known issue, not counted: $name $seed"
    [ -e "$build/failed/${name}_${seed}.dat" ] && known_dat+=("$build/failed/${name}_${seed}.dat")
  else
    echo "FAILED under verilator, not counted: $name $seed (log $build/logs/${name}_${seed}.log)"
    failed=$((failed + 1))
  fi
done < "$results"
while read -r top; do
  echo "no shipped rtl, not run: $top"
done < "$skipped"
while read -r name seed; do
  echo "reduced sizes, not run: $name $seed"
done < "$reduced"
not_run=$(($(grep -c '^SKIP' "$results") + $(wc -l < "$reduced")))
echo "rows: $(grep -c '^PASS' "$results") counted, $(grep -c '^FAIL' "$results") failed, $not_run not run"

# merge, annotate and report
ls "$build"/dat/*.dat > /dev/null 2>&1 || { echo "coverage: no coverage data"; exit 1; }
verilator_coverage --write "$build/merged.dat" "$build"/dat/*.dat || exit 1
rm -rf "$build/annotated"
verilator_coverage --annotate "$build/annotated" --annotate-min 1 "$build/merged.dat" > /dev/null || exit 1
# cover points that only a known-issue row reaches are reported as such, and its lines and branches are not counted
known_args=()
if [ ${#known_dat[@]} -gt 0 ]; then
  verilator_coverage --write "$build/known.dat" "${known_dat[@]}" || exit 1
  known_args=(--known-data "$build/known.dat")
fi
python3 "$here/report.py" --data "$build/merged.dat" "${known_args[@]}" --rtl rtl/fly_top.f \
  --exclusions "$here/exclusions.txt" --cover-points "$here/cover_points.txt" --target 90 \
  --misses "$build/misses.txt" | tee "$build/report.txt"
status=${PIPESTATUS[0]}

echo "coverage: run took $((SECONDS / 60)) min $((SECONDS % 60)) s"
if [ $failed -ne 0 ]; then
  echo "coverage: $failed rows failed that are not known issues"
  exit 1
fi
exit "$status"
