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

# One build's Verilator and slang runs, each writing its status file
lint_build() {
  local build=$1
  local defines=()
  local extra=()
  case $build in
    small) defines=(+define+DW_ACL_CFG_SMALL) ;;
    proof) defines=(+define+DW_ACL_CFG_PROOF) ;;
    macro) defines=(+define+DW_ASAP7_MACROS) extra=("${macro_args[@]}") ;;
  esac

  local start=$SECONDS
  verilator --lint-only -Wall "${verilator_work[@]}" --top-module "$top" "$waivers" \
    "${defines[@]}" "${file_args[@]}" "${extra[@]}" > "$log_dir/verilator_$build.log" 2>&1
  echo "$? $((SECONDS - start))" > "$log_dir/verilator_$build.status"

  # slang passes only with no warning at all
  start=$SECONDS
  slang --quiet --top "$top" "${defines[@]}" "${file_args[@]}" "${extra[@]}" \
    > "$log_dir/slang_$build.log" 2>&1
  local status=$?
  if grep -q "warning:" "$log_dir/slang_$build.log"; then status=1; fi
  echo "$status $((SECONDS - start))" > "$log_dir/slang_$build.status"
}

# The builds run side by side, LINT_JOBS at a time, slowest first. The two
# full-size builds take 8 and 14 GB in Verilator, so they never run together.
builds=${LINT_BUILDS:-macro small proof full}
jobs=${LINT_JOBS:-2}
heavy_pid=""
for build in $builds; do
  rm -f "$log_dir/verilator_$build.status" "$log_dir/slang_$build.status"
  case $build in
    macro | full)
      if [ -n "$heavy_pid" ]; then wait "$heavy_pid"; fi
      ;;
  esac
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  lint_build "$build" &
  case $build in
    macro | full) heavy_pid=$! ;;
  esac
done
wait

for build in $builds; do
  for tool in verilator slang; do
    log="$log_dir/${tool}_$build.log"
    if [ -f "$log_dir/${tool}_$build.status" ]; then
      read -r status seconds < "$log_dir/${tool}_$build.status"
    else
      status=1
      seconds=0
    fi
    started=$((SECONDS - seconds))
    report "$tool $build" "$status" "$log"
  done
done

if [ "$failures" -ne 0 ]; then
  echo "lint: $failures failed"
  exit 1
fi
echo "lint: all builds clean"
