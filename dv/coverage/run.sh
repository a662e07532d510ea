#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/../.."

out=${COV_OUT:-build/coverage}
minimum=${COV_MIN:-90}
jobs=${COV_JOBS:-$(nproc)}
export COV_OUT=$out COV_MAKEFILE=${COV_MAKEFILE:-Makefile}
export COV_BUILD_JOBS=${COV_BUILD_JOBS:-$jobs}
start=$SECONDS
targets=("$@")

rm -rf "$out"/*/runs "$out"/*/*/claimed "$out"/logs "$out"/annotated "$out"/*.dat "$out"/*.txt
mkdir -p "$out/logs"
[ ${#targets[@]} -gt 0 ] || { echo "coverage: no tests given"; exit 1; }
git describe --always --dirty --abbrev=7 >"$out/commit.txt" 2>/dev/null || echo unknown >"$out/commit.txt"

# BUILD EACH SIMULATION MODEL ONCE
# The simulator command of every test comes from a dry run of its target. All models are
# built before any test runs, the largest testbenches first, so no test slot waits on a build.
filelist_bytes() {
  local list=$1 dir entry total=0
  dir=$(dirname "$list")
  while read -r entry; do
    case $entry in
      -F* | -f*) total=$((total + $(filelist_bytes "$dir/$(echo "${entry#-?}" | xargs)"))) ;;
      +* | -* | '' | '#'* | //*) ;;
      *) total=$((total + $(stat -c %s "$dir/$entry" 2>/dev/null || echo 0))) ;;
    esac
  done <"$list"
  echo $total
}

for target in "${targets[@]}"; do
  make -n --no-print-directory -f "$COV_MAKEFILE" COVERAGE=1 "$target" 2>/dev/null |
    grep '^dv/coverage/sim\.sh ' || true
done >"$out/commands.txt"
while read -r command; do
  COV_DESCRIBE=1 bash -c "$command" || true
done <"$out/commands.txt" >"$out/tests_info.txt"
if grep '^coverage: ' "$out/tests_info.txt"; then
  exit 1
fi

# CHOSEN TOP-LEVEL TESTS
# With COV_SELECT, the top-level tests are those that the file names. A top-level test whose group
# or build configuration has no test in the file runs as well, so that a new group is measured
# before the file is written again.
if [ -n "${COV_SELECT:-}" ]; then
  [ -f "$COV_SELECT" ] || { echo "coverage: $COV_SELECT not found"; exit 1; }
  kept=$(awk '
    FILENAME == ARGV[1] { if ($0 !~ /^#/ && NF > 0) listed[$1] = 1; next }
    FILENAME == ARGV[2] {
      top[$1] = $2
      config[$1] = $3
      group[$1] = $4
      if ($2 == "tb_top" && ($1 in listed)) { groups[$4] = 1; configs[$3] = 1; found[$1] = 1 }
      next
    }
    { order[++count] = $1 }
    END {
      for (name in listed)
        if (!(name in found)) print "missing " name
      for (i = 1; i <= count; i++) {
        name = order[i]
        if (top[name] != "tb_top" || (name in listed)) print "keep " name
        else if (!(group[name] in groups) || !(config[name] in configs)) print "added " name
      }
    }' "$COV_SELECT" "$out/tests_info.txt" <(printf '%s\n' "${targets[@]}"))
  if grep -q '^missing ' <<<"$kept"; then
    sed -n "s|^missing \(.*\)|coverage: \1 is named in $COV_SELECT but is no top-level test target|p" <<<"$kept"
    exit 1
  fi
  sed -n "s|^added \(.*\)|coverage: \1 runs as well, as $COV_SELECT has no test of its group or configuration|p" <<<"$kept"
  mapfile -t targets < <(awk '{ print $2 }' <<<"$kept")
  awk 'NR == FNR { keep[$1] = 1; next } keep[$2]' <(printf '%s\n' "${targets[@]}") "$out/commands.txt" >"$out/commands.new"
  mv "$out/commands.new" "$out/commands.txt"
fi
echo "${#targets[@]} tests"

# One model per build configuration holds every top-level test of that configuration
awk 'NR == FNR { keep[$1] = 1; next }
  keep[$1] && $2 == "tb_top" && !seen[$3 " " $5]++ { tests[$3] = tests[$3] " " $5 }
  END { for (config in tests) print config tests[config] }' \
  <(printf '%s\n' "${targets[@]}") "$out/tests_info.txt" >"$out/bundles.txt"

while read -r command; do
  set -- $command
  echo "$(filelist_bytes "$3") $command"
done <"$out/commands.txt" | sort -rn -k1,1 | cut -d' ' -f2- >"$out/builds.txt"

verilate_one() {
  local command
  command=$(sed -n "$1p" "$COV_OUT/builds.txt")
  COV_BUILD_ONLY=1 bash -c "$command" >>"$COV_OUT/logs/builds.log" 2>&1 ||
    echo "coverage: $(echo "$command" | cut -d' ' -f2) does not verilate"
}
export -f verilate_one
build_start=$SECONDS
rm -f "$out/models.txt" "$out/targets.txt"
seq 1 "$(wc -l <"$out/builds.txt")" | xargs -r -P "$jobs" -I{} bash -c 'verilate_one {}'
touch "$out/models.txt" "$out/targets.txt"
echo "$(wc -l <"$out/models.txt") models verilated in $((SECONDS - build_start))s"

# COMPILE EACH MODEL AND RUN ITS TESTS
# One make compiles the models and runs the tests, each after its own model, so that compile jobs
# and test runs share the cores. The top-level models come first, as they are the largest and hold
# the longest tests, and every other model waits for them. Otherwise each model's own make gets
# little more than the one job that it starts with, and the few hundred files of a top-level
# model are compiled one at a time. The tests follow, the longest first by the seconds that seconds.txt gives
# from the last full run, each behind its own model, so that the end of the run is not one long
# test. A test missing there counts as long. Each model's compile time and peak memory go to
# models_time.txt.
export COV_PREBUILT=1
seconds_file=${COV_SECONDS:-dv/coverage/seconds.txt}
[ -f "$seconds_file" ] || seconds_file=/dev/null

while read -r model; do
  set -- $model
  echo "$(du -s --apparent-size "$2" | cut -f1) $model"
done <"$out/models.txt" | sort -rn -k1,1 | cut -d' ' -f2- >"$out/models_sorted.txt"

# SHARED RUN-TIME OBJECTS
# Each model links the run-time objects of Verilator, which took about 25 s of processor time a
# model to compile. Models whose make would compile the same objects by the same command share one
# copy. The first such model builds them, and each other one copies them into its folder with their
# time stamps before its own make runs, which then takes them as built. If that build fails, each
# model compiles its own. runtime.txt gives each model's owner (a line number of models_sorted.txt,
# or - for none) and the objects.
runtime_objects() {
  make --no-print-directory "$@" --eval='runtime-objects: ; @echo $(VK_GLOBAL_OBJS)' runtime-objects 2>/dev/null || true
}
runtime_key() {
  local command
  command=$(make --no-print-directory "$@" \
    --eval='runtime-command: ; @echo $(OBJCACHE) $(CXX) $(OPT_GLOBAL) $(CXXFLAGS) $(CPPFLAGS) : $(VK_GLOBAL_OBJS)' \
    runtime-command 2>/dev/null) || return 0
  [ -z "$command" ] || echo "$command" | cksum | cut -d' ' -f1
}
declare -A runtime_owner=()
number=0
while read -r model; do
  number=$((number + 1))
  key=$(runtime_key $model)
  objects=$(runtime_objects $model)
  if [ -z "$key" ] || [ -z "$objects" ]; then
    echo "$number - -"
  elif [ -z "${runtime_owner[$key]:-}" ]; then
    runtime_owner[$key]=$number
    echo "$number $number $objects"
  else
    echo "$number ${runtime_owner[$key]} $objects"
  fi
done <"$out/models_sorted.txt" >"$out/runtime.txt"

awk 'FILENAME == ARGV[1] { if ($0 !~ /^#/ && NF > 1) seconds[$1] = $2; next }
  FILENAME == ARGV[2] { top[$1] = $2; next }
  FILENAME == ARGV[3] { model[$1] = $2; next }
  FILENAME == ARGV[4] { number[$2] = FNR; next }
  { print ($1 in seconds ? seconds[$1] : 1000000), $1, ($1 in model ? number[model[$1]] : 0), top[$1] }' \
  "$seconds_file" "$out/tests_info.txt" "$out/targets.txt" "$out/models_sorted.txt" <(printf '%s\n' "${targets[@]}") |
  sort -s -rn -k1,1 >"$out/order.txt"
rm -f "$out/tests.txt" "$out/models_time.txt"
timer() {
  [ ! -x /usr/bin/time ] ||
    printf '/usr/bin/time -a -o %s -f "%s %%e s wall, %%U s user, %%S s system, %%M kB" ' "$out/models_time.txt" "$1"
}
{
  echo "all:"
  index=0
  while read -r model; do
    index=$((index + 1))
    set -- $model
    read -r _ owner objects < <(sed -n "${index}p" "$out/runtime.txt")
    if [ "$owner" = "$index" ]; then
      echo "runtime$index:"
      printf '\t-+@%s$(MAKE) --no-print-directory %s %s\n' "$(timer "runtime:$2")" "$model" "$objects"
    fi
    if [ "$owner" = - ]; then
      echo "model$index:"
    else
      echo "model$index: runtime$owner"
    fi
    printf '\t+@'
    if [ "$owner" != - ] && [ "$owner" != "$index" ]; then
      owner_dir=$(sed -n "${owner}p" "$out/models_sorted.txt" | awk '{ print $2 }')
      printf 'cp -p %s %s/ 2>/dev/null; ' "$(for object in $objects; do printf '%s ' "$owner_dir/$object"; done)" "$2"
    fi
    printf '%s$(MAKE) --no-print-directory %s\n' "$(timer "$2")" "$model"
    awk -v obj="$2" '$2 == obj {print $1}' "$out/targets.txt" | while read -r target; do
      echo "$target: model$index"
    done
  done <"$out/models_sorted.txt"
  first=$(awk '$4 == "tb_top" && $3 > 0 { print "model" $3 }' "$out/order.txt" | sort -u | paste -sd' ' -)
  if [ -n "$first" ]; then
    echo "all: $first"
    for number in $(seq 1 "$index"); do
      grep -qw "model$number" <<<"$first" || echo "model$number: | $first"
    done
  fi
  awk '$3 > 0 && !seen[$3]++ { print "all: model" $3 } { print "all: " $2 }' "$out/order.txt"
  seq 1 "$index" | sed 's/^/all: model/'
  for target in "${targets[@]}"; do
    printf '%s:\n' "$target"
    printf '\t@begin=$$(date +%%s); verdict=FAIL; MAKEFLAGS= make --no-print-directory -f %s COVERAGE=1 %s >%s 2>&1 && verdict=pass; ' \
      "$COV_MAKEFILE" "$target" "$out/logs/$target.log"
    printf 'echo "%s $$verdict $$(($$(date +%%s) - begin))" >>%s\n' "$target" "$out/tests.txt"
  done
} >"$out/models.mk"
make -k -j "$jobs" -f "$out/models.mk" >>"$out/logs/builds.log" 2>&1 ||
  echo "coverage: a model does not compile, see $out/logs/builds.log"
echo "$(wc -l <"$out/models.txt") models built and tests run in $((SECONDS - build_start))s"
touch "$out/tests.txt" "$out/models_time.txt"
sort -o "$out/tests.txt" "$out/tests.txt"

# A test listed under "Failing tests" or "Failing under Verilator only" in doc/known_issues.rst
# is expected to fail here, and its coverage is still merged.
known=$(awk '/^(Failing tests|Failing under Verilator only)$/ {on = 1; getline; next} on && /^-+$/ {on = 0} on' doc/known_issues.rst |
  grep -o '^\* ``test-[A-Za-z0-9_.-]*``' | tr -d '*` ' || true)
failed=0
while read -r target verdict seconds; do
  if [ "$verdict" != pass ] && printf '%s\n' $known | grep -qx -- "$target"; then
    verdict=known
  fi
  printf '%-40s %-5s %5ss\n' "$target" "$verdict" "$seconds"
  if [ "$verdict" = FAIL ]; then
    failed=$((failed + 1))
    tail -n 12 "$out/logs/$target.log" | sed 's/^/    /'
  fi
done <"$out/tests.txt"
if [ "$(wc -l <"$out/tests.txt")" -ne ${#targets[@]} ]; then
  echo "coverage: ${#targets[@]} tests given, $(wc -l <"$out/tests.txt") reported"
  failed=$((failed + 1))
fi

# MERGE PER TESTBENCH AND IN TOTAL
status=0
miss=0
shopt -s nullglob
all_runs=("$out"/*/runs/*/coverage.dat)
if [ ${#all_runs[@]} -eq 0 ]; then
  echo "coverage: no test wrote coverage"
  exit 1
fi

echo
printf '%-44s %18s %18s %8s\n' testbench lines branches excluded
for unit_dir in "$out"/*/; do
  unit=$(basename "$unit_dir")
  runs=("$unit_dir"runs/*/coverage.dat)
  [ ${#runs[@]} -gt 0 ] || continue
  verilator_coverage --write "$unit_dir/merged.dat" "${runs[@]}" >/dev/null
  dv/coverage/summary.py --name "$unit" --minimum 0 "$unit_dir/merged.dat" | grep -v '^note:'
done | tee "$out/testbenches.txt"

echo
verilator_coverage --write "$out/merged.dat" "${all_runs[@]}" >/dev/null || status=1
dv/coverage/summary.py --units --minimum 0 "$out/merged.dat" | grep -v '^note:' | tee "$out/units.txt"
[ "${PIPESTATUS[0]}" -eq 0 ] || status=1
echo
dv/coverage/summary.py --files --minimum "$minimum" --uncovered "$out/uncovered.txt" \
  --write "$out/rtl.dat" "$out/merged.dat" | tee "$out/files.txt"
case ${PIPESTATUS[0]} in
  0) ;;
  2) miss=1 ;;
  *) status=1 ;;
esac

# COVER POINTS OF THE TEST PLAN
echo
dv/coverage/points.py "$out/merged.dat" | tee "$out/points.txt"
case ${PIPESTATUS[0]} in
  0) ;;
  2) miss=1 ;;
  *) status=1 ;;
esac

# ANNOTATED SOURCES
verilator_coverage --annotate "$out/annotated" --annotate-min 1 --annotate-points "$out/rtl.dat" >/dev/null ||
  status=1

# A missed figure or cover point fails unless doc/known_issues.rst lists the coverage target under
# "Unmet targets". A failed test or a missing report fails in every case.
if [ $miss = 1 ]; then
  if awk '/^Unmet targets$/ {on = 1; next} /^[A-Z][a-z ]+$/ {on = 0} on' doc/known_issues.rst |
    grep -q '^\* Coverage (``make coverage``)'; then
    echo "coverage: target missed, listed under \"Unmet targets\" in doc/known_issues.rst"
  else
    echo "coverage: target missed"
    status=1
  fi
fi

echo
echo "uncovered lines and branches: $out/uncovered.txt, annotated sources: $out/annotated"
echo "$failed failed tests, $((SECONDS - start))s"
[ $failed -eq 0 ] || status=1
exit $status
