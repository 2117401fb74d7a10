#!/usr/bin/env bash
set -eu

root=$(cd "$(dirname "$0")/../.." && pwd)
out=$1
mkdir -p "$out"

# queue depths at a quarter, with every port, width, channel, rank and bank as built
sizes="AR_DEPTH=8 AR_HP_RSV=2 AW_DEPTH=4 RDQ_DEPTH=8 RDQ_HP_RSV=2 WRQ_DEPTH=4 SLOTS=4 SLOTS_HP=2"

cp "$root/rtl/fly_pkg.sv" "$out/fly_pkg.sv"
for pair in $sizes; do
  name=${pair%=*}
  value=${pair#*=}
  if ! grep -q "localparam int $name = [0-9]*;" "$out/fly_pkg.sv"; then
    echo "package constant $name not found" >&2
    exit 1
  fi
  sed -i "s/localparam int $name = [0-9]*;/localparam int $name = $value;/" "$out/fly_pkg.sv"
done

sed "s|^rtl/fly_pkg.sv\$|$out/fly_pkg.sv|; s|^rtl/|$root/rtl/|" "$root/rtl/fly_top.f" > "$out/fly_top.f"
grep -q "^$out/fly_pkg.sv\$" "$out/fly_top.f" || { echo "package not in the file list" >&2; exit 1; }
