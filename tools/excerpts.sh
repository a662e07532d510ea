#!/usr/bin/env bash
# Usage: tools/excerpts.sh BUILD COMMIT [GATE_OUTPUT] > tools/logs/runs-COMMIT.txt
set -euo pipefail
build=${1:?build folder}
commit=${2:?commit the runs took}
gate_output=${3:-}

result_note() {
  grep -h '^Note: \[FLOW-04[02]\]' "$1" || echo "(no result note)"
}

echo "Runs on commit $commit, excerpted from their logs by tools/excerpts.sh."

# LAYOUTS
for flow in $(find "$build/pnr" -mindepth 2 -maxdepth 3 -type d -name flow 2>/dev/null | sort); do
  block_dir=$(dirname "$flow")
  block=$(basename "$block_dir")
  label=${block_dir#"$build/pnr/"}
  option=${label%"$block"}
  option=${option%/}
  reports=$flow/reports/asap7/$block/base
  echo
  echo "== pnr-${option:+$option-}$block"
  echo "-- synthesis"
  result_note "$block_dir/syn/synth.log"
  echo "-- sign-off figures"
  cat "$reports/signoff.txt" 2>/dev/null || echo "(no sign-off figures)"
  echo "-- failing setup paths (corner, worst slack in ps, endpoints, start -> end)"
  cat "$reports/6_failing_paths.txt" 2>/dev/null || echo "(no report)"
  for proof in equiv_syn equiv_pnr; do
    echo "-- proof $proof"
    grep -h 'Verdict' "$block_dir/$proof/equiv.log" 2>/dev/null | tail -1 | sed 's/^\[[^]]*\] //' ||
      echo "(no verdict)"
  done
done

# SYNTHESIS ALONE
for log in $(find "$build/syn" -name synth.log 2>/dev/null | sort); do
  block_dir=$(dirname "$log")
  label=${block_dir#"$build/syn/"}
  echo
  echo "== synth-${label//\//-}"
  result_note "$log"
done

# PLACEMENT
for figures in $(find "$build/place" -name place_timing.txt 2>/dev/null | sort); do
  label=${figures#"$build/place/"}
  block=${label%%/*}
  echo
  echo "== place-$block"
  result_note "$build/place/$block/syn/synth.log"
  cat "$figures"
done

# GATE-LEVEL CHECKS
if [ -n "$gate_output" ]; then
  echo
  echo "== gate"
  grep -E 'gate-level reset check|payload outputs|scoreboard:|^pcs:|PASSED|FAILED|pcap check:' "$gate_output"
fi
