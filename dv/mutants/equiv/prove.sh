#!/usr/bin/env bash
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
here=$root/dv/mutants/equiv
table=${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
build=${BUILD:-$root/build}
case $build in
  /*) ;;
  *) build="$root/$build" ;;
esac
out="$build/mutant_proofs"
jobs=${JOBS:-4}
mkdir -p "$out"

for tool in yosys yosys-abc python3; do
  command -v "$tool" > /dev/null || { echo "FAIL  $tool not found, no proof run"; exit 1; }
done

rows=("$@")
if [ ${#rows[@]} -eq 0 ]; then
  for cfg in "$here"/m*.cfg; do
    rows+=("$(basename "$cfg" .cfg)")
  done
fi

prove_row() {
  local id=$1
  local work="$out/$id"
  local top="" sizes="" extra=""
  reset=rst_n timeout=600 env="" files=rtl/fly_top.f
  # shellcheck source=/dev/null
  source "$here/$id.cfg"
  local start=$SECONDS
  rm -rf "$work"
  mkdir -p "$work/gold" "$work/gate"
  cp -r "$root/rtl" "$work/gold/"
  cp -r "$root/rtl" "$work/gate/"
  python3 "$root/dv/mutants/apply_mutant.py" "$table" "$id" "$work/gate" || return 1

  # proof sizes, replaced in both copies of the package
  local copy pair name value
  for copy in gold gate; do
    for pair in $sizes; do
      name=${pair%=*}
      value=${pair#*=}
      grep -q "localparam int $name = [0-9]*;" "$work/$copy/rtl/fly_pkg.sv" || { echo "$id: no constant $name"; return 1; }
      sed -i "s/localparam int $name = [0-9]*;/localparam int $name = $value;/" "$work/$copy/rtl/fly_pkg.sv"
    done
  done

  local gold_files gate_files
  gold_files=$(sed "s#^#$work/gold/#" "$root/$files" | tr '\n' ' ')
  gate_files=$(sed "s#^#$work/gate/#" "$root/$files" | tr '\n' ' ')
  # a top of the row's own that joins units around the mutated one
  local file
  for file in $extra; do
    gold_files="$gold_files $here/$file"
    gate_files="$gate_files $here/$file"
  done
  cat > "$work/miter.ys" <<YS
read_slang --allow-toplevel-iface-ports $gold_files --top $top
hierarchy -top $top
proc
flatten
memory
opt_clean
rename $top gold
design -save full
hierarchy -top gold
blackbox gold
write_json $work/outputs.json
design -load full
expose -dff gold
design -stash gold
read_slang --allow-toplevel-iface-ports $gate_files --top $top
hierarchy -top $top
proc
flatten
memory
opt_clean
rename $top gate
expose -dff gate
design -copy-from gold -as gold gold
miter -equiv -flatten -make_outcmp -make_outputs gold gate miter
hierarchy -top miter
write_rtlil $work/miter.il
blackbox miter
write_json $work/ports.json
YS
  (cd "$work" && TMPDIR=/tmp yosys -q -l miter.log miter.ys > /dev/null 2>&1) || { echo "$id: miter not built"; return 1; }

  # the row's environment: assumptions on inputs, or a lemma over both copies
  local env_read="" env_file=""
  if [ -n "$env" ]; then
    env_file="$here/$env"
    env_read="read_slang $work/gold/rtl/fly_pkg.sv $env_file --top fv_env"
  fi
  (cd "$work" && python3 "$here/miter.py" ports.json outputs.json "$reset" fv_top $env_file) > "$work/wrapper.log" || return 1

  # one global clock, free start values where the design has none, and
  # assumptions as constraints in the cycle that they name
  cat > "$work/model.ys" <<YS
read_rtlil miter.il
$env_read
read_verilog -sv -formal fv_top.sv
prep -top fv_top
flatten
async2sync
formalff -clk2ff -ff2anyinit
setundef -undriven -anyseq
opt -fast
memory_map -formal
techmap
opt -fast
simplemap
dffunmap
aigmap
opt_clean
stat
write_aiger -zinit model.aig
YS
  (cd "$work" && TMPDIR=/tmp yosys -q -l model.log model.ys > /dev/null 2>&1) || { echo "$id: model not built"; return 1; }

  # Signal correspondence under the constraints merges what the two copies
  # share, and pdr proves what is left. pdr gives no verdict on a miter that
  # is already constant, so a constant false output is taken as proved here.
  (cd "$work" && TMPDIR=/tmp timeout "$timeout" yosys-abc -c \
    "read_aiger model.aig; strash; print_stats; scorr -c; fold; orpos; scleanup; print_stats; write_aiger reduced.aig; pdr" \
    > proof.log 2>&1)
  local verdict=1
  if [ "$(head -n 1 "$work/reduced.aig" 2>/dev/null | cut -d ' ' -f 4-6)" = "0 1 0" ] &&
     [ "$(sed -n 2p "$work/reduced.aig")" = 0 ]; then
    echo "the reduced miter's output is constant false" >> "$work/proof.log"
    verdict=0
  elif grep -q '^Property proved' "$work/proof.log"; then
    verdict=0
  fi
  echo $((SECONDS - start)) > "$work/seconds"
  return $verdict
}

report_row() {
  local id=$1
  if prove_row "$id" > "$out/$id.log" 2>&1; then
    printf 'PROVED  %s  %ss  %s\n' "$id" "$(cat "$out/$id/seconds")" "$(cat "$out/$id/wrapper.log")"
  else
    printf 'FAIL    %s  %s\n' "$id" "$(cat "$out/$id.log")"
  fi
}

for id in "${rows[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  report_row "$id" > "$out/$id.result" &
done
wait

for id in "${rows[@]}"; do
  cat "$out/$id.result"
done | tee "$out/results.txt"
failed=$(grep -vc '^PROVED' "$out/results.txt")
echo "mutant proofs: $(( ${#rows[@]} - failed )) proved, $failed not proved"
[ "$failed" -eq 0 ]
