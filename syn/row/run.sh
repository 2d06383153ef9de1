#!/usr/bin/env bash
# ============================================================================
# run.sh: synthesize one row with ORFS and report timing
# ============================================================================

set -eu -o pipefail
cd "$(dirname "$0")/../.."

repo=$(pwd)
work=$repo/build/syn/row
orfs=(make -C "$FLOW_HOME" --no-print-directory
  DESIGN_CONFIG="$repo/syn/row/config.mk" WORK_HOME="$work" NUM_CORES="${NUM_CORES:-2}")
summary=$work/reports/asap7/row/base/row_summary.txt

mkdir -p "$work"
rm -f "$summary"

"${orfs[@]}" synth
"${orfs[@]}" run RUN_SCRIPT="$repo/syn/row/timing.tcl" RUN_LOG_NAME_STEM=row_timing

# A missing or empty summary means the timing step did not finish
if [ ! -s "$summary" ]; then
  echo "synth-row: no timing summary at $summary" >&2
  exit 1
fi
cat "$summary"
