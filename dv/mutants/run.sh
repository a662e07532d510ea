#!/usr/bin/env bash
# Applies each mutant of mutants.tsv to its own copy of the tree and runs the test named in its row.
# A row is killed when that test fails. A mutant that does not build is reported, never counted as killed.
# Usage: run.sh [ID...]   (default: every row)
set -uo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
work=build/mutants
mkdir -p "$work"
jobs=${MUTANT_JOBS:-$(nproc)}

ids=("$@")
[ ${#ids[@]} -gt 0 ] || mapfile -t ids < <(grep -v '^#' "$table" | tail -n +2 | cut -f1)

run_one() {
  local id=$1
  local row
  row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/mutants.tsv)
  IFS=$'\t' read -r _ file line _ old new test waiver <<<"$row"
  local copy=build/mutants/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  git ls-files -z | xargs -0 -I{} cp --parents {} "$copy"/
  # The line is found by its text: at its recorded number, or else as the one line in
  # the file that holds exactly that text, since edits above it move it.
  line=$(python3 - "$copy/$file" "$line" "$old" <<'PY'
import sys
path, number, old = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = [text.strip() for text in open(path).read().split("\n")]
if number <= len(lines) and lines[number - 1] == old:
    print(number)
else:
    found = [i + 1 for i, text in enumerate(lines) if text == old]
    print(found[0] if len(found) == 1 else 0)
PY
)
  if [ "$line" = 0 ]; then
    echo "$id LINE-GONE $test"
    return
  fi
  python3 - "$copy/$file" "$line" "$new" <<'PY'
import sys
path, number, new = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
  if ! make -C "$copy" --no-print-directory "$test" SIM_EXTRA='$(SIM_BUILD_ONLY)' >"$copy/build.log" 2>&1; then
    echo "$id NO-BUILD $test"
    return
  fi
  if make -C "$copy" --no-print-directory "$test" SIM_EXTRA='$(SIM_ERROR_LIMIT)' >"$copy/test.log" 2>&1; then
    # A row claimed equivalent is proved so here, on this copy.
    if [[ "$waiver" == "equivalent (eqy)"* ]]; then
      local module
      module=$(basename "$file" .v)
      if dv/mutants/eqy_check.sh "$file" "$copy/$file" "$module" "$copy/eqy" >/dev/null 2>&1; then
        echo "$id EQUIVALENT $test"
        return
      fi
    fi
    echo "$id SURVIVED $test"
  else
    echo "$id KILLED $test"
    rm -rf "$copy"
  fi
}
export -f run_one

results=$(printf '%s\n' "${ids[@]}" | xargs -r -P "$jobs" -I{} bash -c 'run_one {}' | sort)
echo "$results"
killed=$(grep -c ' KILLED ' <<<"$results" || true)
survived=$(grep -c ' SURVIVED ' <<<"$results" || true)
broken=$(grep -cE ' (NO-BUILD|LINE-GONE) ' <<<"$results" || true)
waived=$(grep -v '^#' "$table" | awk -F'\t' 'NR > 1 && $8 != "" && $8 !~ /^equivalent \(eqy\)/' | cut -f1)
equivalent=$(grep -c ' EQUIVALENT ' <<<"$results" || true)
if [ "$(echo "$waived" | grep -c .)" -gt 2 ]; then
  echo "mutants: more than two rows are waived"
  exit 1
fi
unwaived=0
while read -r id verdict _; do
  [ "$verdict" = SURVIVED ] || continue
  grep -qx "$id" <<<"$waived" || unwaived=$((unwaived + 1))
done <<<"$results"
echo "mutants: $killed killed, $equivalent proved equivalent, $survived survived ($unwaived not waived), $broken not built or line gone"
[ "$unwaived" -eq 0 ] && [ "$broken" -eq 0 ]
