#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/../.."

out=${COV_OUT:-build/coverage}
minimum=${COV_MIN:-90}
jobs=${COV_JOBS:-$(nproc)}
export COV_OUT=$out COV_MAKEFILE=${COV_MAKEFILE:-Makefile}
start=$SECONDS

rm -rf "$out"/*/runs "$out"/logs "$out"/annotated "$out"/*.dat "$out"/*.txt
mkdir -p "$out/logs"

# RUN EVERY TEST UNDER VERILATOR
run_one() {
  local target=$1
  local begin=$SECONDS
  if make --no-print-directory -f "$COV_MAKEFILE" COVERAGE=1 "$target" >"$COV_OUT/logs/$target.log" 2>&1; then
    echo "$target pass $((SECONDS - begin))"
  else
    echo "$target FAIL $((SECONDS - begin))"
  fi
}
export -f run_one

printf '%s\n' "$@" | xargs -r -P "$jobs" -I{} bash -c 'run_one {}' | sort >"$out/tests.txt"
failed=0
while read -r target verdict seconds; do
  printf '%-40s %-5s %5ss\n' "$target" "$verdict" "$seconds"
  if [ "$verdict" != pass ]; then
    failed=$((failed + 1))
    tail -n 12 "$out/logs/$target.log" | sed 's/^/    /'
  fi
done <"$out/tests.txt"

# MERGE PER UNIT AND IN TOTAL
status=0
shopt -s nullglob
all_runs=("$out"/*/runs/*/coverage.dat)
if [ ${#all_runs[@]} -eq 0 ]; then
  echo "coverage: no test wrote coverage"
  exit 1
fi

echo
printf '%-44s %18s %18s %8s\n' unit lines branches excluded
for unit_dir in "$out"/*/; do
  unit=$(basename "$unit_dir")
  runs=("$unit_dir"runs/*/coverage.dat)
  [ ${#runs[@]} -gt 0 ] || continue
  verilator_coverage --write "$unit_dir/merged.dat" "${runs[@]}" >/dev/null
  dv/coverage/summary.py --name "$unit" --minimum 0 "$unit_dir/merged.dat" | grep -v '^note:'
done | tee "$out/units.txt"

echo
verilator_coverage --write "$out/merged.dat" "${all_runs[@]}" >/dev/null
dv/coverage/summary.py --files --minimum "$minimum" --uncovered "$out/uncovered.txt" \
  --write "$out/rtl.dat" "$out/merged.dat" | tee "$out/files.txt"
[ "${PIPESTATUS[0]}" -eq 0 ] || status=1

# ANNOTATED SOURCES
verilator_coverage --annotate "$out/annotated" --annotate-min 1 --annotate-points "$out/rtl.dat" >/dev/null ||
  status=1

echo
echo "uncovered lines and branches: $out/uncovered.txt, annotated sources: $out/annotated"
echo "$failed failed tests, $((SECONDS - start))s"
[ $failed -eq 0 ] || status=1
exit $status
