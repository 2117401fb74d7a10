#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
top=${TOP:-fly_top}
threads=${PNR_THREADS:-4}

case $top in
  fly_top) folder=pnr config=config.mk ;;
  fly_trn_top) folder=pnr_trn config=fly_trn_top.mk ;;
  *) echo "no layout set up for $top"; exit 1 ;;
esac
build=$(mkdir -p "${BUILD:-$root/build}/$folder" && cd "${BUILD:-$root/build}/$folder" && pwd)

for tool in gatesyn laypnr yosys klayout; do
  command -v "$tool" > /dev/null || { echo "missing tool: $tool"; exit 1; }
done
[ -f "${FLOW_HOME:-}/Makefile" ] || { echo "FLOW_HOME does not hold the flow"; exit 1; }

# synthesis at the layout's sizes, with the stages that eqcheck reads
bash "$root/syn/pnr/sizes.sh" "$build/src" "$top" "${SOURCE:-$root}"
mkdir -p "$build/synth"
rm -rf "$build/synth/stages"
cd "$root"
eval "synth=($SYNTH)"
if ! "${synth[@]}" --top "$top" --sdc "syn/$top.sdc" --stages "$build/synth/stages" \
    --stat "$build/synth/cells.txt" -o "$build/synth/$top.v" \
    -f "$build/src/$top.f" > "$build/synth/synth.log" 2>&1; then
  tail -n 40 "$build/synth/synth.log"
  exit 1
fi
grep -E "FLOW-040|FLOW-046" "$build/synth/synth.log" | sort -u || true
if grep -q "FLOW-042" "$build/synth/synth.log"; then
  echo "the clock was out of reach, and synthesis aimed at a longer period (FLOW-042)"
  exit 1
fi

# place and route, each run from the netlist
rm -rf "$build/flow"
mkdir -p "$build/flow"
cd "$build/flow"
if ! make -f "$FLOW_HOME/Makefile" FLOW_HOME="$FLOW_HOME" \
    DESIGN_CONFIG="$root/syn/pnr/$config" WORK_HOME="$build/flow" \
    OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="$threads" PRE_CTS_TCL="$root/tools/pnr_align.tcl" \
    POST_DETAIL_ROUTE_TCL="$root/tools/pnr_wiring.tcl" \
    LAYOUT_NETLIST="$build/synth/$top.v" ${PNR_TARGET:-finish} > "$build/flow.log" 2>&1; then
  tail -n 40 "$build/flow.log"
  exit 1
fi

# figures, then the routed netlist against the rtl at the same sizes
status=0
python3 "$root/syn/pnr/report.py" "$build/flow" "$top" || status=1
TOP=$top bash "$root/tools/eqcheck.sh" "$build/flow/results/asap7/$top/base/6_final.v" \
  "$build/synth/stages" "$build/src/$top.f" "$build/eqcheck" > "$build/eqcheck.txt" 2>&1 || status=1
cat "$build/eqcheck.txt"

# a run that ends without its verdict line is no pass
if ! grep -qx "eqcheck: equivalent" "$build/eqcheck.txt"; then
  echo "layout: the routed netlist was not proved equal to its rtl"
  status=1
fi
exit $status
