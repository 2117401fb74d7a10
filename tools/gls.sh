#!/usr/bin/env bash
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
top=${TOP:-fly_top}
tree=$(cd "${SOURCE:-$root}" && pwd)
build=$(mkdir -p "${BUILD:-$root/build}" && cd "${BUILD:-$root/build}" && pwd)
cells="${FLOW_HOME:-}/platforms/asap7/verilog/stdcell"

# per top: folders, packages, ram model, testbench, the rtl lines it drops, tests with their arguments
case $top in
  fly_top)
    layout=pnr synth=synth out=gls packages="fly_pkg.sv" ram=fakeram7_256x32
    bench=dv/tb/tb.f bench_top=tb_top
    rtl_lines='rtl/fly_top.f|rtl/fly_chk.f|formal/sva/sva.f'
    checkers="syn/gls/fly_gls_known.sv syn/gls/fly_gls_bind.sv"
    tests="smoke: write_readback:+PORTS=3"
    ;;
  fly_trn_top)
    layout=pnr_trn synth=synth_trn out=gls_trn packages="fly_pkg.sv fly_trn_pkg.sv" ram=fakeram7_128x64
    bench=dv/trn_tb/tb.f bench_top=tb_trn_top
    rtl_lines='rtl/fly_trn_top.f|rtl/fly_trn_chk.f|formal/sva/fly_trn_ctl_window_sva.sv'
    checkers="syn/gls/fly_trn_gls_known.sv"
    tests="trn_powerup:"
    ;;
  *)
    echo "no gate-level tests set up for $top"
    exit 1
    ;;
esac
out="$build/$out"
mkdir -p "$out"

command -v poppy > /dev/null || { echo "missing tool: poppy"; exit 1; }
ls "$cells"/asap7sc7p5t_*_RVT_TT_*.v > /dev/null 2>&1 || { echo "no cell models in $cells"; exit 1; }

# the routed netlist where the layout reached it, else that of synthesis
routed="$build/$layout/flow/results/asap7/$top/base/6_final.v"
if [ -f "$routed" ]; then
  netlist=$routed
  rtl="$build/$layout/src/rtl"
else
  netlist="$build/$synth/$top.v"
  rtl="$tree/rtl"
fi
[ -f "$netlist" ] || { echo "no netlist: run make synth or make pnr first"; exit 1; }
echo "netlist $netlist"

# the testbench's list, with the netlist and the cell models in place of the rtl, checkers and proofs
{
  for package in $packages; do
    [ -f "$rtl/$package" ] || { echo "no package $rtl/$package" >&2; exit 1; }
    echo "$rtl/$package"
  done
  echo "$netlist"
  ls "$cells"/asap7sc7p5t_*_RVT_TT_*.v
  echo "$tree/dv/model/$ram.sv"
  for checker in $checkers; do
    echo "$root/$checker"
  done
  grep -v -E "^(-f )?($rtl_lines)\$" "$tree/$bench" |
    sed -E "s|^(dv/)|$tree/\1|; s|^-f (dv/)|-f $tree/\1|; s|^\+incdir\+|+incdir+$tree/|"
} > "$out/gls.f" || exit 1

# nested file lists name their files from the top of the tree
cd "$tree"
count=0
failed=0
for entry in $tests; do
  test=${entry%%:*}
  args=${entry#*:}
  log="$out/$test.log"
  count=$((count + 1))
  # shellcheck disable=SC2086
  timeout "${GLS_TIMEOUT:-3600}" poppy sim --cache "$out/simcache" -nospecify -D FLY_GLS -f "$out/gls.f" \
    --top "$bench_top" --seed 1 +TEST=$test $args > "$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q "TEST $test PASSED" "$log" &&
     grep -q "control outputs known for [1-9][0-9]* cycles after reset" "$log"; then
    echo "PASS $test ($(grep -o 'control outputs known for [0-9]* cycles' "$log"))"
  else
    echo "FAIL $test rc=$rc (log $log)"
    failed=$((failed + 1))
  fi
done
echo "gls: $((count - failed)) passed, $failed failed"
[ $failed -eq 0 ]
