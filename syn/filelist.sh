#!/usr/bin/env bash
# ============================================================================
# filelist.sh: expand .f file lists for the synthesis configs
# ============================================================================

# Prints every source file and +incdir+ entry of the lists, in order, with
# paths taken from the repository root.

set -eu -o pipefail
cd "$(dirname "$0")/.."

expand() {
  local token
  local next_is_list=0
  for token in $(sed 's|//.*||' "$1"); do
    if [ "$next_is_list" -eq 1 ]; then
      expand "$token"
      next_is_list=0
    elif [ "$token" = "-f" ] || [ "$token" = "-F" ]; then
      next_is_list=1
    else
      echo "$token"
    fi
  done
}

for list in "$@"; do
  expand "$list"
done
