#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."

target=$1
filelist=$2
top=$3
seed=$4
random_start=$5
shift 5

out=${COV_OUT:-build/coverage}
jobs=${COV_BUILD_JOBS:-$(nproc)}
build_only=${COV_BUILD_ONLY:-0}

# At -O0 the long unit tests run fifteen times slower, and above -O1 the testbenches
# whose tasks are inlined into a few very large functions take many minutes to compile.
# A top-level model of one test took 310 s of processor time to compile at -O0 and 410 s at
# -O1, and its test then ran in 21 s and 2.6 s.
optimize=${COV_OPT:--O1}

# SPLIT OPTIONS
compile_options=()
run_options=()
for option in "$@"; do
  case $option in
    +define+* | +incdir+* | -D* | -G*) compile_options+=("$option") ;;
    +*) run_options+=("$option") ;;
    '') ;;
    *) compile_options+=("$option") ;;
  esac
done

# TEST SELECTION
# A top-level model holds only the tests that it will run, through dispatchers generated into its
# build folder from the group dispatchers run_<group> in dv/tests. In a coverage run, run.sh writes
# bundles.txt, which gives the tests of every build configuration, so that all top-level tests of
# one configuration share one model. A test run on its own gets a model of its own.
test_name=
for option in ${run_options[@]+"${run_options[@]}"}; do
  case $option in
    +TEST=*) test_name=${option#+TEST=} ;;
  esac
done
config=$(printf '%s\n' ${compile_options[@]+"${compile_options[@]}"} | sed 's/^+define+//' | paste -sd, -)
config=${config:-default}
group=-
tests=
alone=0
if [ "$top" = tb_top ] && [ -n "$test_name" ]; then
  group=$(awk -v name="\"$test_name\":" '
    /^task automatic run_[A-Za-z0-9_]+\(/ { split($3, parts, "("); group = parts[1] }
    /^endtask/ { group = "" }
    group != "" && $1 == name { print group; exit }' dv/tests/tests_*.svh)
  if [ -z "$group" ]; then
    echo "coverage: $target: no group dispatcher in dv/tests runs $test_name"
    exit 1
  fi
  group=${group#run_}
  if [ -f "$out/bundles.txt" ]; then
    tests=$(awk -v config="$config" -v name="$test_name" '
      $1 == config { for (i = 2; i <= NF; i++) if ($i == name) { $1 = ""; print; exit } }' "$out/bundles.txt")
    tests=$(echo $tests)
  fi
  if [ -z "$tests" ]; then
    tests=$test_name
    alone=1
  fi
  compile_options+=(+define+TB_GROUPS +define+TB_SELECTED)
fi
if [ "${COV_DESCRIBE:-0}" = 1 ]; then
  echo "$target $top $config $group ${test_name:--}"
  exit 0
fi

# BUILD
unit=$(basename "$(dirname "$filelist")")
build_name=$top
if [ "$alone" = 1 ]; then
  build_name=$build_name-$test_name
fi
if [ ${#compile_options[@]} -gt 0 ]; then
  build_name=$build_name-$(printf '%s\n' "${compile_options[@]}" | cksum | cut -d' ' -f1)
fi
build_dir=$out/$unit/$build_name
mkdir -p "$build_dir"

# Each case item of a group dispatcher must stay on one line, as it is copied as it stands.
# The file is only replaced when it changes, so that Verilator can skip an unchanged model.
write_dispatchers() {
  awk -v tests=" $tests " '
    /^task automatic run_[A-Za-z0-9_]+\(/ { split($3, parts, "("); group = substr(parts[1], 5); next }
    /^endtask/ { group = ""; next }
    group != "" && $1 ~ /^"[A-Za-z0-9_]+":$/ {
      name = substr($1, 2, length($1) - 3)
      if (!index(tests, " " name " ") || (name in seen)) next
      seen[name] = 1
      found++
      if (!(group in cases)) order[++groups] = group
      cases[group] = cases[group] $0 "\n"
    }
    END {
      for (i = 1; i <= groups; i++) {
        group = order[i]
        printf "task automatic selected_%s(input string name, output bit found);\n", group
        printf "  found = 1'"'"'b1;\n  case (name)\n%s", cases[group]
        printf "    default: found = 1'"'"'b0;\n  endcase\nendtask\n\n"
        printf "initial begin\n  bit found;\n  groups_built++;\n  wait (dispatch_open);\n"
        printf "  selected_%s(test_name, found);\n  test_found |= found;\n  groups_done++;\nend\n\n", group
      }
      if (found != split(tests, names, " ")) exit 1
    }' dv/tests/tests_*.svh
}
write_selected() {
  write_dispatchers >"$build_dir/tb_selected.new" ||
    { echo "coverage: $target: a test of \"$tests\" has no one-line case in the dispatchers of dv/tests"; return 1; }
  if cmp -s "$build_dir/tb_selected.new" "$build_dir/tb_selected.svh"; then
    rm "$build_dir/tb_selected.new"
  else
    mv "$build_dir/tb_selected.new" "$build_dir/tb_selected.svh"
  fi
}
if [ -n "$tests" ]; then
  compile_options+=("+incdir+$build_dir")
fi

# In the build pass only the first test of a shared build verilates it, and the C++ is left
# to run.sh, which compiles every model under one make so the compile jobs share the cores.
if [ "$build_only" = 1 ]; then
  echo "$target $build_dir/obj" >>"$out/targets.txt"
fi
if [ "$build_only" = 1 ] && ! mkdir "$build_dir/claimed" 2>/dev/null; then
  exit 0
fi
# The slow files hold the code that runs once at start, a third of the C++ of the top-level models.
make_flags=(OPT_FAST="$optimize" OPT_SLOW=-O0 OPT_GLOBAL="$optimize")
# Verilator splits the C++ into files of about this many statements. Each file costs gcc about a
# second to read the precompiled header, so a unit model takes large files. The retransmit buffer's
# took 184 s of processor time in 52 files against 302 s in 140. A file that defines a coroutine
# is compiled at -O0 with all that it holds (see below), so the top-level models keep smaller files,
# which leave less of the per-cycle code at -O0. With large files their tests ran about 1.6 times
# as long.
split=20000
[ "$top" != tb_top ] || split=5000
verilate=(verilator --main --exe --timing --assert --coverage-line --coverage-user --no-coverage-toggle
  --output-split "$split" --output-split-cfuncs 500 -Wno-fatal -Wno-lint -Wno-style
  --timescale 1ns/1ps --top-module "$top" dv/coverage/coverage.vlt -F "$filelist"
  ${compile_options[@]+"${compile_options[@]}"} ${COV_VERILATOR_OPTIONS:-}
  -Mdir "$build_dir/obj" -o "V$top")

# Verilator inlines every task into the process that calls it, and each test runs in a process of
# its own, which becomes one C++ coroutine of up to a few megabytes. Such files hold the test
# sequence, not the per-cycle code. gcc takes several times longer on them at -O1, so in a top-level
# model, and in a unit model of over 10 MB of C++, every file that defines a coroutine, and every
# file over 2 MB, is compiled at -O0. Those files read the precompiled header of the slow files,
# which is built at -O0 as well, as gcc takes a precompiled header only under the options that
# built it. Without it each file spent about two seconds reading the run-time headers. A smaller
# unit model keeps -O1, as its compile costs little there, and the decimal formatter's tests, whose
# reference model works on strings, ran sixteen times faster (6.6 s against 108 s).
verilate_model() {
  local timer=()
  if [ -x /usr/bin/time ]; then
    timer=(/usr/bin/time -o "$build_dir/verilate_time.txt" -f "%e s wall, %U s user, %S s system, %M kB")
  fi
  if [ -n "$tests" ]; then
    write_selected >>"$build_dir/build.log" || return 1
  fi
  ${timer[@]+"${timer[@]}"} "${verilate[@]}" >>"$build_dir/build.log" 2>&1 || return 1
  : >"$build_dir/obj/large.mk"
  [ "$optimize" = -O0 ] && return 0

  # A unit testbench whose C++ is this large runs its tests in seconds at -O0, where gcc took over
  # five times the processor time at -O1 (the TCP engine's, 100 MB: 914 s against 5,227 s).
  local cpp_bytes
  cpp_bytes=$(find "$build_dir/obj" -maxdepth 1 -name '*.cpp' -printf '%s\n' | awk '{ total += $1 } END { print total + 0 }')
  if [ "$top" != tb_top ] && [ "$cpp_bytes" -gt "${COV_O0_BYTES:-50000000}" ]; then
    printf 'override OPT_FAST = -O0\noverride OPT_SLOW = -O0\n' >"$build_dir/obj/large.mk"
    return 0
  fi
  if [ "$top" != tb_top ] && [ "$cpp_bytes" -le "${COV_O1_BYTES:-10000000}" ]; then
    return 0
  fi
  { find "$build_dir/obj" -maxdepth 1 -name '*.cpp' -size +2M -printf '%f\n'
    grep -l '^VlCoroutine .*) {$' "$build_dir/obj"/*.cpp | xargs -r -n1 basename || true; } | sort -u |
    sed "s/\(.*\)\.cpp\$/\1.o: private override OPT_FAST = \$(OPT_SLOW)\n\1.o: private override VK_PCH_I_FAST = \$(VK_PCH_I_SLOW)\n\1.o: V${top}__pch.h.slow.gch/" \
      >"$build_dir/obj/large.mk"
}
model_make=(-C "$build_dir/obj" -f "V$top.mk" -f large.mk "${make_flags[@]}")

if [ "$build_only" = 1 ]; then
  : >"$build_dir/build.log"
  verilate_model ||
    { tail -n 30 "$build_dir/build.log"; echo "coverage: $target: $unit/$top does not verilate"; exit 1; }
  echo "${model_make[*]}" >>"$out/models.txt"
  exit 0
fi

# A model built by run.sh is used as it is. On its own, a test builds its model, and tests
# that share one are serialized on a lock. Verilator skips its own run when nothing changed.
if [ "${COV_PREBUILT:-0}" = 1 ]; then
  [ -x "$build_dir/obj/V$top" ] || { echo "coverage: $target: $unit/$top does not build under Verilator"; exit 1; }
else
  (
    flock 9
    { verilate_model && make -j "$jobs" "${model_make[@]}" >>"$build_dir/build.log" 2>&1; } ||
      { tail -n 30 "$build_dir/build.log"; echo "coverage: $target: $unit/$top does not build under Verilator"; exit 1; }
  ) 9>"$build_dir/lock"
fi

# RUN
run_dir=$out/$unit/runs/$target
rm -rf "$run_dir"
mkdir -p "$run_dir"
random_options=()
if [ "$random_start" != 0 ]; then
  random_options=(+verilator+rand+reset+2)
fi
# The testbenches stop a hung test with their own cycle watchdogs. This limit only guards against
# a model that never returns. The campaign slice took over 30 minutes under Verilator on a loaded
# machine, so the limit is an hour.
timeout "${COV_TIMEOUT:-3600}" "$build_dir/obj/V$top" \
  +verilator+seed+"$seed" ${random_options[@]+"${random_options[@]}"} \
  +verilator+coverage+file+"$run_dir/coverage.dat" \
  ${run_options[@]+"${run_options[@]}"}
