#!/usr/bin/env bash
# Draws mutant lines from the unit RTL with shuf and appends their rows to mutants.tsv.
# Usage: draw.sh [--since REVISION] [--test TARGET] CONTROL_COUNT DATA_COUNT [FILE...]
#   --since  draws only from lines added or changed since REVISION (git diff -U0 REVISION)
#   --test   names TARGET as the test of every drawn row instead of test-<rtl folder>
# Lines already in the table are never drawn again, and existing rows are never changed.
set -euo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
since=()
test_target=
while [ $# -gt 0 ]; do
  case $1 in
    --since) since=(--since "$2"); shift 2 ;;
    --test) test_target=$2; shift 2 ;;
    *) break ;;
  esac
done
control_count=$1
data_count=$2
shift 2
files=("$@")
[ ${#files[@]} -gt 0 ] || mapfile -t files < <(git ls-files 'rtl/*/*.v' | grep -v macro_models)

if [ -n "$test_target" ] && ! grep -qxF "$test_target:" dv/unit/*/test.mk; then
  echo "draw.sh: no unit test target $test_target" >&2
  exit 1
fi

seed_file=$(mktemp)
trap 'rm -f "$seed_file" "$seed_file".*' EXIT
# fixed random source, so a draw is repeatable from the same tree
{ yes masirah-toe-mutants || true; } | head -c 1048576 >"$seed_file"

python3 dv/mutants/candidates.py "${since[@]}" "${files[@]}" >"$seed_file.all"
[ -f "$table" ] || printf 'id\tfile\tline\tclass\told\tnew\ttest\twaiver\n' >"$table"
# the tab ends each place, so line 43 does not also hide line 430
grep -v '^#' "$table" | tail -n +2 | awk -F'\t' '{print $2 ":" $3 "\t"}' >"$seed_file.used"
grep -v -F -f "$seed_file.used" "$seed_file.all" >"$seed_file.free" || true

# Numbering continues after the highest id, because rows that left the table leave gaps.
next_id=$(grep -v '^#' "$table" | tail -n +2 | cut -f1 | tr -d M | sort -n | tail -n 1)
next_id=$((10#${next_id:-0} + 1))
: >"$seed_file.rows"
for class in control data; do
  count=$control_count
  [ $class = data ] && count=$data_count
  [ "$count" -gt 0 ] || continue
  awk -F'\t' -v c=$class '$2 == c' "$seed_file.free" |
    shuf -n "$count" --random-source="$seed_file" >"$seed_file.drawn"
  while IFS=$'\t' read -r place cls; do
    python3 dv/mutants/operator.py "$place" "$cls" "$next_id" "$test_target" >>"$seed_file.rows"
    next_id=$((next_id + 1))
  done <"$seed_file.drawn"
done
cat "$seed_file.rows" >>"$table"
echo "drew $(wc -l <"$seed_file.rows") rows, table now holds $(grep -v '^#' "$table" | tail -n +2 | wc -l) rows"
