#!/usr/bin/env bash
# usage: [TOP=fly_trn_top] eqcheck.sh NETLIST STAGES FILE_LIST FOLDER
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
netlist=$1
stages=$2
files=$3
out=$4
top=${TOP:-fly_top}

for tool in gatesyn eqcheck; do
  command -v "$tool" > /dev/null || { echo "missing tool: $tool"; exit 1; }
done
for input in "$netlist" "$stages" "$files"; do
  [ -e "$input" ] || { echo "missing $input"; exit 1; }
done

# eqcheck refuses links and inputs in its own folder, so the inputs are copied one folder below
rm -rf "$out"
mkdir -p "$out/net"
out=$(cd "$out" && pwd -P)
cp "$netlist" "$out/net/netlist.v"
cp -r "$stages" "$out/net/stages"

cd "$root"
eval "libs=($LIBS)"
if ! gatesyn ref --top "$top" -D FLY_MACROS "${libs[@]}" -o "$out/net/ref.v" \
    --findings "$out/findings.txt" -f "$files" > "$out/ref.log" 2>&1; then
  tail -n 20 "$out/ref.log"
  exit 1
fi

# the rtl reads past the end of tables whose depth is no power of two, which gives x there,
# so an x of the rtl may take any value
lib_list=$(printf "'%s'," "${libs[@]}" | sed "s/'--lib',//g; s/,\$//")
cat > "$out/job.yaml" <<JOB
input_paths:
  - ['net/ref.v', 'net/ref.v.boxes']
  - ['net/netlist.v', 'net/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: dont_care
coarse_cells: true
clock: ['clk']
hints: ['net/stages']
threads: ${EQCHECK_THREADS:-2}
budget_wall_s: ${EQCHECK_WALL:-3000}
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

cd "$out"
eqcheck --config job.yaml > run.log 2>&1
rc=$?
tail -n 5 run.log

# exit 0 passes only with the verdict of the report beside it
if [ $rc -eq 0 ] && ! grep -q -E '"verdict" *: *"EQUIVALENT"' report.json 2> /dev/null; then
  echo "eqcheck: exit 0, but $out/report.json holds no EQUIVALENT verdict"
  exit 3
fi
case $rc in
  0) echo "eqcheck: equivalent" ;;
  1) echo "eqcheck: not equivalent (exit 1, $out/eqcheck.log)" ;;
  2) echo "eqcheck: no answer (exit 2, $out/eqcheck.log)" ;;
  *) echo "eqcheck: could not run (exit $rc, $out/run.log)" ;;
esac
exit $rc
