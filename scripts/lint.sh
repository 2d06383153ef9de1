#!/usr/bin/env bash
# ============================================================================
# lint.sh: Verilator -Wall and slang on every shipped build
# ============================================================================
#
# LINT_FILES (file lists) and LINT_TOP override the design, for example to
# lint the common library alone. LINT_BUILDS picks builds and LINT_LOG_DIR
# the log folder.

set -u
cd "$(dirname "$0")/.."

files=${LINT_FILES:-rtl/dw_acl.f}
top=${LINT_TOP:-dw_acl_top}
waivers=rtl/lint_waivers.vlt
macro_lists="rtl/common/asap7/asap7.f rtl/common/asap7/models/models.f"
log_dir=${LINT_LOG_DIR:-build/lint}
mkdir -p "$log_dir"

file_args=()
for list in $files; do file_args+=(-f "$list"); done
macro_args=()
for list in $macro_lists; do macro_args+=(-f "$list"); done

# A lint-only run still optimizes a model that is never written. These
# switches turn off the DFG pass and the code optimizations after scheduling,
# none of which reports a warning. The small, proof and small macro-mapped
# builds give the same warnings with and without them (waivers off), in about
# a third less time and memory.
verilator_work=(-fno-dfg -fno-combine -fno-func-opt -fno-life-post -fno-localize -fno-subst)

failures=0
report() {
  if [ "$2" -eq 0 ]; then
    echo "PASS  $1 ($((SECONDS - started)) s)"
  else
    echo "FAIL  $1 ($((SECONDS - started)) s, log: $3)"
    grep -E "^%(Error|Warning)|error:|warning:|MISSING" "$3" | head -n 10 | sed 's/^/      /'
    failures=$((failures + 1))
  fi
}

# A missing file list or source fails here rather than linting less
started=$SECONDS
if ! python3 scripts/check_filelist.py $files $macro_lists > "$log_dir/filelist.log"; then
  report "file lists" 1 "$log_dir/filelist.log"
  echo "lint: $failures failed"
  exit 1
fi

for build in ${LINT_BUILDS:-full small proof macro}; do
  defines=()
  extra=()
  case $build in
    small) defines=(+define+DW_ACL_CFG_SMALL) ;;
    proof) defines=(+define+DW_ACL_CFG_PROOF) ;;
    macro) defines=(+define+DW_ASAP7_MACROS) extra=("${macro_args[@]}") ;;
  esac

  log="$log_dir/verilator_$build.log"
  started=$SECONDS
  verilator --lint-only -Wall "${verilator_work[@]}" --top-module "$top" "$waivers" \
    "${defines[@]}" "${file_args[@]}" "${extra[@]}" > "$log" 2>&1
  report "verilator $build" $? "$log"

  # slang passes only with no warning at all
  log="$log_dir/slang_$build.log"
  started=$SECONDS
  slang --quiet --top "$top" "${defines[@]}" "${file_args[@]}" "${extra[@]}" > "$log" 2>&1
  status=$?
  if grep -q "warning:" "$log"; then status=1; fi
  report "slang $build" $status "$log"
done

if [ "$failures" -ne 0 ]; then
  echo "lint: $failures failed"
  exit 1
fi
echo "lint: all builds clean"
