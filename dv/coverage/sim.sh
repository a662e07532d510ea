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

# At -O0 the long unit tests run fifteen times slower, and above -O1 the testbenches
# whose tasks are inlined into a few very large functions take many minutes to compile.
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

# BUILD
unit=$(basename "$(dirname "$filelist")")
build_name=$top
if [ ${#compile_options[@]} -gt 0 ]; then
  build_name=$top-$(printf '%s\n' "${compile_options[@]}" | cksum | cut -d' ' -f1)
fi
build_dir=$out/$unit/$build_name
mkdir -p "$build_dir"

# Tests that share a testbench share one build, so the build is serialized on a lock.
# Verilator skips its own run when the sources and options are unchanged.
(
  flock 9
  verilator --binary --timing --assert --coverage-line --no-coverage-toggle \
    -Wno-fatal -Wno-lint -Wno-style -j "$jobs" \
    --timescale 1ns/1ps --top-module "$top" dv/coverage/coverage.vlt -F "$filelist" \
    ${compile_options[@]+"${compile_options[@]}"} \
    -MAKEFLAGS "OPT_FAST=$optimize OPT_SLOW=$optimize OPT_GLOBAL=$optimize" \
    ${COV_VERILATOR_OPTIONS:-} \
    -Mdir "$build_dir/obj" -o "V$top" >>"$build_dir/build.log" 2>&1 ||
    { tail -n 30 "$build_dir/build.log"; echo "coverage: $target: $unit/$top does not build under Verilator"; exit 1; }
) 9>"$build_dir/lock"

# RUN
run_dir=$out/$unit/runs/$target
rm -rf "$run_dir"
mkdir -p "$run_dir"
random_options=()
if [ "$random_start" != 0 ]; then
  random_options=(+verilator+rand+reset+2)
fi
timeout "${COV_TIMEOUT:-900}" "$build_dir/obj/V$top" \
  +verilator+seed+"$seed" ${random_options[@]+"${random_options[@]}"} \
  +verilator+coverage+file+"$run_dir/coverage.dat" \
  ${run_options[@]+"${run_options[@]}"}
