#!/usr/bin/env bash
# Coverage merge
set -euo pipefail

dir=$1
shopt -s nullglob
data=("$dir"/*/coverage.dat)

# Merge the runs that wrote data
if [ ${#data[@]} -eq 0 ]; then
  echo "coverage: no run wrote coverage data"
  exit 1
fi
echo "coverage: merging ${#data[@]} runs"
verilator_coverage --write "$dir/merged.dat" --write-info "$dir/merged.info" "${data[@]}"

# Annotate the sources for reading
verilator_coverage --annotate "$dir/annotated" --annotate-min 1 "$dir/merged.dat" > /dev/null
echo "coverage: annotated sources in $dir/annotated"
