#!/usr/bin/env bash
# ============================================================================
# run.sh: synthesize the full-size block with ORFS and time it
# ============================================================================

set -eu -o pipefail
cd "$(dirname "$0")/../.."

repo=$(pwd)
work=$repo/build/syn/top
orfs=(make -C "$FLOW_HOME" --no-print-directory
  DESIGN_CONFIG="$repo/syn/top/config.mk" WORK_HOME="$work" NUM_CORES="${NUM_CORES:-2}")
results=$work/results/asap7/acl/base
reports=$work/reports/asap7/acl/base
logs=$work/logs/asap7/acl/base
summary=$reports/synth_summary.txt

rm -f "$summary" "$reports"/row_summary.txt "$reports"/top_summary.txt

# Synthesis to the hierarchical netlist. The flattened database of the
# flow's own synth step would hold all 16 rows, so it is not built.
"${orfs[@]}" "$results/1_2_yosys.v"

WC_LIB_FILES=$("${orfs[@]}" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
BC_LIB_FILES=$("${orfs[@]}" print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')
export WC_LIB_FILES BC_LIB_FILES
export ACL_NETLIST=$results/1_2_yosys.v
export ACL_REPORTS=$reports

# One row with its extracted model, then the block around the models
for step in row top; do
  ACL_STEP=$step sta -no_splash -exit syn/top/timing.tcl > "$logs/3_timing_$step.log" 2>&1 || {
    echo "synth: $step timing failed (log: $logs/3_timing_$step.log)" >&2
    exit 1
  }
done

# Size of the whole block from the synthesis statistics. The total line is
# printed in floating point past ten million, so the cell types of the
# whole hierarchy are summed instead. The log's time stamps are cut first.
awk '
  { sub(/^\[[0-9.]+\] ?/, "") }
  /=== design hierarchy ===/ { hierarchy = 1 }
  hierarchy && $3 == "cells" { listing = 1; next }
  listing && NF == 0 { listing = 0 }
  listing && NF >= 3 { cells += $1 }
  listing && $3 ~ /^fake(ram7|regfile)_/ { macros += $1 }
  /Chip area for top module/ { area = $NF }
  END {
    if (cells == 0 || area == "") exit 1
    printf "%-28s %d\n", "cells", cells
    printf "%-28s %d\n", "macros", macros
    printf "%-28s %.0f um^2\n", "area", area
  }' "$reports/synth_stat.txt" > "$summary" || {
  echo "synth: no cell count or area in $reports/synth_stat.txt" >&2
  exit 1
}
cat "$reports/row_summary.txt" "$reports/top_summary.txt" >> "$summary"

if ! grep -q "hold slack, BC" "$reports/top_summary.txt"; then
  echo "synth: no block timing summary at $reports/top_summary.txt" >&2
  exit 1
fi
cat "$summary"
