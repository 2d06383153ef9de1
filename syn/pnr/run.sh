#!/usr/bin/env bash
# ============================================================================
# run.sh: place and route one layout with ORFS
# ============================================================================

set -eu -o pipefail
cd "$(dirname "$0")/../.."

design=${1:?usage: syn/pnr/run.sh block|stage|encoder}
repo=$(pwd)
work=$repo/build/pnr/$design
orfs=(make -C "$FLOW_HOME" --no-print-directory DESIGN_CONFIG="$repo/syn/pnr/config.mk"
  PNR_DESIGN="$design" WORK_HOME="$work" NUM_CORES="${NUM_CORES:-2}")

mkdir -p "$work"
"${orfs[@]}"
"${orfs[@]}" run RUN_SCRIPT="$repo/syn/pnr/corners.tcl" RUN_LOG_NAME_STEM=pnr_corners
