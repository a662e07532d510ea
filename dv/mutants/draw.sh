#!/usr/bin/env bash
# Draws mutant lines from the unit RTL with shuf and appends their rows to mutants.tsv.
# Usage: draw.sh CONTROL_COUNT DATA_COUNT [FILE...]
# Lines already in the table are never drawn again, and existing rows are never changed.
set -euo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
control_count=$1
data_count=$2
shift 2
files=("$@")
[ ${#files[@]} -gt 0 ] || mapfile -t files < <(git ls-files 'rtl/*/*.v' | grep -v macro_models)

seed_file=$(mktemp)
trap 'rm -f "$seed_file" "$seed_file".*' EXIT
# fixed random source, so a draw is repeatable from the same tree
{ yes masirah-toe-mutants || true; } | head -c 1048576 >"$seed_file"

python3 dv/mutants/candidates.py "${files[@]}" >"$seed_file.all"
[ -f "$table" ] || printf 'id\tfile\tline\tclass\told\tnew\ttest\twaiver\n' >"$table"
grep -v '^#' "$table" | cut -f2,3 | tail -n +2 | sed 's/\t/:/' >"$seed_file.used"
grep -v -F -f "$seed_file.used" "$seed_file.all" >"$seed_file.free" || true

next_id=$(($(grep -v '^#' "$table" | tail -n +2 | wc -l) + 1))
for class in control data; do
  count=$control_count
  [ $class = data ] && count=$data_count
  awk -F'\t' -v c=$class '$2 == c' "$seed_file.free" |
    shuf -n "$count" --random-source="$seed_file" |
    while IFS=$'\t' read -r place cls; do
      python3 dv/mutants/operator.py "$place" "$cls" "$next_id"
      next_id=$((next_id + 1))
    done >>"$table"
  next_id=$(($(grep -v '^#' "$table" | tail -n +2 | wc -l) + 1))
done
echo "table now holds $(($(wc -l <"$table") - 1)) rows"
