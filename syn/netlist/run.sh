#!/usr/bin/env bash
# ============================================================================
# run.sh: synthesize a reduced build with ORFS for netlist checks
# ============================================================================

set -eu -o pipefail
cd "$(dirname "$0")/../.."

repo=$(pwd)
config=${NETLIST_CFG:-proof}
work=$repo/build/netlist/orfs
results=$work/results/asap7/acl_$config/base
reports=$work/reports/asap7/acl_$config/base
netlist=$repo/build/netlist/$config/dw_acl_top.v

mkdir -p "$(dirname "$netlist")"
rm -f "$netlist"

# The flow stops after the hierarchical netlist. Its own synth step builds
# a database for placement, which these checks do not need.
make -C "$FLOW_HOME" --no-print-directory \
  DESIGN_CONFIG="$repo/syn/netlist/config.mk" WORK_HOME="$work" \
  NETLIST_CFG="$config" NUM_CORES="${NUM_CORES:-2}" "$results/1_2_yosys.v"

# Every RAM of the build must be a macro or flops. A memory cell left in the
# netlist would have no simulation model.
if grep -q '\$mem' "$results/1_2_yosys.v"; then
  echo "netlist: unmapped memory in $results/1_2_yosys.v" >&2
  exit 1
fi

cp "$results/1_2_yosys.v" "$netlist"
grep -A 40 "=== design hierarchy ===" "$reports/synth_stat.txt" | grep -E "cells|fake|Chip area" || true
grep "Chip area for top module" "$reports/synth_stat.txt"
echo "netlist: $netlist"
