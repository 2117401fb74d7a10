#!/usr/bin/env bash
set -eu

root=$(cd "$(dirname "$0")/../.." && pwd)
out=$1
top=${2:-fly_top}
tree=$(cd "${3:-$root}" && pwd)
rm -rf "$out"
mkdir -p "$out/rtl"

# the run reads a copy of the rtl, so that synthesis and the equivalence reference see the same text
[ -f "$tree/rtl/$top.f" ] || { echo "no file list $tree/rtl/$top.f" >&2; exit 1; }
grep -v '^\s*$' "$tree/rtl/$top.f" | while read -r file; do
  cp "$tree/$file" "$out/rtl/"
  echo "$out/rtl/$(basename "$file")"
done > "$out/$top.f"

# the training unit is laid out as built
[ "$top" = fly_top ] || exit 0

# queue depths at a quarter, with every port, width, channel, rank and bank as built. the six
# high-priority read slots stay as built, because fewer cannot cover a slot's round trip and a
# long high-priority read under load would then miss its bound
sizes="AR_DEPTH=8 AR_HP_RSV=2 AW_DEPTH=4 RDQ_DEPTH=8 RDQ_HP_RSV=2 WRQ_DEPTH=4 SLOTS=8 SLOTS_HP=6"

package="$out/rtl/fly_pkg.sv"
for pair in $sizes; do
  name=${pair%=*}
  value=${pair#*=}
  if ! grep -q "localparam int $name = [0-9]*;" "$package"; then
    echo "package constant $name not found" >&2
    exit 1
  fi
  sed -i "s/localparam int $name = [0-9]*;/localparam int $name = $value;/" "$package"
done
