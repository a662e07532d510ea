#!/usr/bin/env bash
# Proves a mutated module equal to the original with eqy, as the mutant table's equivalence claim.
# Usage: eqy_check.sh ORIGINAL_FILE MUTATED_FILE MODULE WORK_DIR
set -euo pipefail
original=$(realpath "$1")
mutated=$(realpath "$2")
module=$3
work=$4
root=$(cd "$(dirname "$0")/../.." && pwd)
rm -rf "$work"
mkdir -p "$work"
cp "$original" "$work/gold.v"
cp "$mutated" "$work/gate.v"

# the modules that it instantiates are read as black boxes
libs=$(grep -oE '^\s*mst_[a-z0-9_]+' "$original" | tr -d ' ' | sort -u | while read -r name; do
  file=$(cd "$root" && git ls-files "rtl/*/$name.v")
  [ -n "$file" ] && echo "read_verilog -sv -I $root/rtl/include -I $root/rtl/checksum -lib $root/$file"
done)

cat >"$work/check.eqy" <<EQY
[gold]
$libs
read_verilog -sv -I $root/rtl/include -I $root/rtl/checksum gold.v
prep -top $module

[gate]
$libs
read_verilog -sv -I $root/rtl/include -I $root/rtl/checksum gate.v
prep -top $module

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
EQY
cd "$work"
eqy -f check.eqy >eqy.log 2>&1
