#!/usr/bin/env bash
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
out=$(mkdir -p "${BUILD:-$root/build}/formal" && cd "${BUILD:-$root/build}/formal" && pwd)
jobs=${FORMAL_JOBS:-2}

for tool in sby yosys yosys-abc yices-smt2; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL  $tool not found, no proof run"
    exit 1
  fi
done

# proof sizes: package constants replaced in a copy of the package
declare -A sizes
sizes[small]="NUM_PORTS=2 NUM_BANKS=2 ROW_W=2 COL_W=1 RDQ_DEPTH=4 RDQ_HP_RSV=1 WRQ_DEPTH=2
              SLOTS=4 SLOTS_HP=1 AXI_DATA_W=16 CHUNK_BYTES=4"
# the latency proofs keep two read entries, the watched read and one other
sizes[tiny]="${sizes[small]} RDQ_DEPTH=2"

for size in small tiny; do
  mkdir -p "$out/pkg/$size"
  cp "$root/rtl/fly_pkg.sv" "$out/pkg/$size/fly_pkg.sv"
  for pair in ${sizes[$size]}; do
    name=${pair%=*}
    value=${pair#*=}
    if ! grep -q "localparam int $name = [0-9]*;" "$out/pkg/$size/fly_pkg.sv"; then
      echo "FAIL  package constant $name not found, no proof run"
      exit 1
    fi
    sed -i "s/localparam int $name = [0-9]*;/localparam int $name = $value;/" "$out/pkg/$size/fly_pkg.sv"
  done
done

# name, sby file, task, package (small, tiny or full)
proofs=(
  "sched_own       fly_sched.sby    own       small"
  "sched_grant     fly_sched.sby    grant     small"
  "sched_timing    fly_sched.sby    timing    small"
  "sched_hp_row        fly_sched.sby    hp_row        tiny"
  "sched_hp_cas        fly_sched.sby    hp_cas        tiny"
  "sched_hp_margin_row fly_sched.sby    hp_margin_row tiny"
  "sched_hp_margin_cas fly_sched.sby    hp_margin_cas tiny"
  "datapath_order  fly_datapath.sby order     small"
  "datapath_data   fly_datapath.sby data      small"
  "seq_progress    fly_seq.sby      progress  small"
  "seq_reach       fly_seq.sby      reach     small"
  "sched_own_full  fly_sched.sby    own_full  full"
  "trn_track_gap   fly_trn_track.sby gap     small"
  "trn_track_store fly_trn_track.sby store   small"
  "trn_track_reach fly_trn_track.sby reach   small"
  "trn_div_wide    fly_trn_div.sby  wide      small"
  "trn_div_narrow  fly_trn_div.sby  narrow    small"
  "trn_div_reach   fly_trn_div.sby  reach     small"
  "trn_mux_own     fly_trn_mux.sby  own       small"
  "trn_mux_reach   fly_trn_mux.sby  reach     small"
  "trn_eye_rd      fly_trn_eye.sby  rd        small"
  "trn_eye_wr      fly_trn_eye.sby  wr        small"
  "trn_eye_two     fly_trn_eye.sby  two       small"
  "trn_eye_stall   fly_trn_eye.sby  stall     small"
  "trn_eye_ca      fly_trn_eye.sby  ca        small"
  "trn_eye_cs      fly_trn_eye.sby  cs        small"
  "trn_eye_edge    fly_trn_eye.sby  edge      small"
  "trn_eye_rc      fly_trn_eye.sby  rc        small"
  "trn_eye_rc_stall fly_trn_eye.sby rc_stall  small"
  "trn_ctl_own     fly_trn_ctl.sby  own       small"
  "trn_ctl_bound   fly_trn_ctl.sby  bound     small"
  "trn_ctl_reach   fly_trn_ctl.sby  reach     small"
)

# FORMAL_ONLY lists name prefixes, for a run of some of the proofs
if [ -n "${FORMAL_ONLY:-}" ]; then
  picked=()
  for entry in "${proofs[@]}"; do
    for prefix in $FORMAL_ONLY; do
      if [[ $entry == "$prefix"* ]]; then
        picked+=("$entry")
        break
      fi
    done
  done
  proofs=("${picked[@]}")
fi

run_one() {
  local name=$1 sby=$2 task=$3 size=$4
  local pkg="$out/pkg/$size/fly_pkg.sv"
  if [ "$size" = full ]; then
    pkg="$root/rtl/fly_pkg.sv"
  fi
  (cd "$root/formal" && FV_PKG="$pkg" timeout "${FORMAL_TIMEOUT:-1500}" \
    sby -f --prefix "$out/$name" "$sby" "$task" > "$out/$name.log" 2>&1)
}

for entry in "${proofs[@]}"; do
  read -r name sby task size <<< "$entry"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_one "$name" "$sby" "$task" "$size" &
done
wait

# one line per proof; a failing proof listed as a known issue does not fail the run
known=dv/tests/known_issues.txt
failed=0
known_failed=0
for entry in "${proofs[@]}"; do
  read -r name sby task size <<< "$entry"
  dir="$out/${name}_$task"
  mode=$(sed -n 's/^mode *//p' "$dir/config.sby" 2>/dev/null | head -n 1)
  depth=$(sed -n 's/^depth *//p' "$dir/config.sby" 2>/dev/null | head -n 1)
  if [ "$mode" = prove ]; then
    bound="unbounded"
  else
    bound="depth ${depth:-?}"
  fi
  if [ -f "$dir/PASS" ]; then
    printf 'PASS  %-20s %-6s %s\n' "$name" "$size" "$bound"
    grep -q "^formal:$name " "$known" 2>/dev/null && echo "passes but is listed as a known issue: $name"
  elif grep -q "^formal:$name " "$known" 2>/dev/null; then
    printf 'FAIL  %-20s %-6s %s  known issue (%s)\n' "$name" "$size" "$bound" "$out/$name.log"
    known_failed=$((known_failed + 1))
  else
    printf 'FAIL  %-20s %-6s %s  (%s)\n' "$name" "$size" "$bound" "$out/$name.log"
    failed=$((failed + 1))
  fi
done

total=${#proofs[@]}
echo "known issues that failed as listed: $known_failed"
echo "formal: $((total - failed - known_failed)) passed, $failed failed"
[ "$failed" -eq 0 ]
