#!/usr/bin/env bash
# ============================================================================
# elab.sh: Yosys elaboration checks at the small and proof sizes
# ============================================================================
#
# Full size is not elaborated because flattening its 768 array stages does
# not fit the CI time budget. ELAB_FILES and ELAB_TOP override the design,
# ELAB_LOG_DIR the log folder.

set -u
cd "$(dirname "$0")/.."

files=${ELAB_FILES:-rtl/dw_acl.f}
top=${ELAB_TOP:-dw_acl_top}
log_dir=${ELAB_LOG_DIR:-build/elab}
mkdir -p "$log_dir"

file_args=""
for list in $files; do file_args="$file_args -f $list"; done

failures=0
report() {
  if [ "$2" -eq 0 ]; then
    echo "PASS  $1"
  else
    echo "FAIL  $1 (log: $3)"
    grep -E "ERROR|Warning|MISSING|error:|warning:" "$3" | head -n 10 | sed 's/^/      /'
    failures=$((failures + 1))
  fi
}

if ! python3 scripts/check_filelist.py $files > "$log_dir/filelist.log"; then
  report "file lists" 1 "$log_dir/filelist.log"
  echo "elab: $failures failed"
  exit 1
fi

for build in small proof; do
  case $build in
    small) define=DW_ACL_CFG_SMALL ;;
    proof) define=DW_ACL_CFG_PROOF ;;
  esac
  log="$log_dir/yosys_$build.log"
  sed "s/dw_acl_top/$top/" syn/yosys/elab.ys > "$log_dir/elab_$build.ys"
  TMPDIR=/tmp yosys -q -l "$log" \
    -p "read_slang -D $define $file_args --top $top; script $log_dir/elab_$build.ys" \
    > /dev/null 2>&1
  status=$?

  # No warning is expected. read_slang prints its own warnings in slang's
  # format and still returns 0, so both forms are searched.
  if grep -qE "^Warning:|: warning:" "$log"; then status=1; fi
  report "yosys $build" $status "$log"
done

if [ "$failures" -ne 0 ]; then
  echo "elab: $failures failed"
  exit 1
fi
echo "elab: no latch, loop, undriven or multiply driven net"
