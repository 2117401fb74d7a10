#!/usr/bin/env bash
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=$(mkdir -p "${BUILD:-$root/build}" && cd "${BUILD:-$root/build}" && pwd)
out="$build/gls"
mkdir -p "$out"
cells="${FLOW_HOME:-}/platforms/asap7/verilog/stdcell"

command -v poppy > /dev/null || { echo "missing tool: poppy"; exit 1; }
ls "$cells"/asap7sc7p5t_*_RVT_TT_*.v > /dev/null 2>&1 || { echo "no cell models in $cells"; exit 1; }

# the routed netlist where the layout reached it, else that of make synth
routed="$build/pnr/flow/results/asap7/fly_top/base/6_final.v"
if [ -f "$routed" ]; then
  netlist=$routed
  package="$build/pnr/src/rtl/fly_pkg.sv"
else
  netlist="$build/synth/fly_top.v"
  package="$root/rtl/fly_pkg.sv"
fi
[ -f "$netlist" ] || { echo "no netlist: run make synth or make pnr first"; exit 1; }
[ -f "$package" ] || { echo "no package $package"; exit 1; }
echo "netlist $netlist"

# the testbench's list, with the netlist and the cell models in place of the rtl, checkers and proofs
{
  echo "$package"
  echo "$netlist"
  ls "$cells"/asap7sc7p5t_*_RVT_TT_*.v
  echo "$root/dv/model/fakeram7_256x32.sv"
  echo "$root/syn/gls/fly_gls_known.sv"
  echo "$root/syn/gls/fly_gls_bind.sv"
  grep -v -E '^-f (rtl/fly_top.f|rtl/fly_chk.f|formal/sva/sva.f)$' "$root/dv/tb/tb.f" |
    sed -E "s|^(dv/)|$root/\1|; s|^\+incdir\+|+incdir+$root/|"
} > "$out/gls.f"

failed=0
for test in smoke write_readback; do
  args=""
  [ "$test" = write_readback ] && args="+PORTS=3"
  log="$out/$test.log"
  # shellcheck disable=SC2086
  timeout "${GLS_TIMEOUT:-3600}" poppy sim --cache "$out/simcache" -nospecify -f "$out/gls.f" \
    --top tb_top --seed 1 +TEST=$test $args > "$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q "TEST $test PASSED" "$log" &&
     grep -q "control outputs known for [1-9][0-9]* cycles after reset" "$log"; then
    echo "PASS $test ($(grep -o 'control outputs known for [0-9]* cycles' "$log"))"
  else
    echo "FAIL $test rc=$rc (log $log)"
    failed=$((failed + 1))
  fi
done
echo "gls: $((2 - failed)) passed, $failed failed"
[ $failed -eq 0 ]
