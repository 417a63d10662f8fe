#!/usr/bin/env bash
# Cover point files for a Verilator build

set -euo pipefail

# Print every source file of a file list, following nested lists
sources() {
  local list=$1 previous=
  [[ -r $list ]] || { echo "cannot read file list $list" >&2; exit 1; }
  for word in $(sed 's#//.*##' "$list"); do
    if [[ $previous == -f || $previous == -F ]]; then
      sources "$word"
    elif [[ $word == *.v || $word == *.sv ]]; then
      echo "$word"
    fi
    previous=$word
  done
}

files=$(sources "$1")

# Take the cover points of every unit that the build has
echo "+incdir+rtl/include dv/bind/hl_cover_pkg.sv"
for cover in dv/bind/hl_*_cover.sv; do
  unit=$(basename "$cover" _cover.sv)
  if grep -qx "rtl/$unit.v" <<< "$files"; then
    echo "$cover"
  fi
done
