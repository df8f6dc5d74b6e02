#!/usr/bin/env bash
# Merge the coverage data of many Verilator runs.
set -euo pipefail

if [[ $# -lt 2 ]]; then
  echo "usage: coverage_merge.sh OUT_DIR DATA_LIST" >&2
  echo "writes OUT_DIR/merged.dat, OUT_DIR/merged.info (lcov) and OUT_DIR/annotated/" >&2
  exit 2
fi
out_dir="$1"
data_list="$2"

if [[ ! -s "$data_list" ]]; then
  echo "coverage_merge.sh: empty or missing list of coverage files $data_list" >&2
  exit 2
fi
while read -r data; do
  if [[ ! -s "$data" ]]; then
    echo "coverage_merge.sh: missing coverage file $data" >&2
    exit 2
  fi
done < "$data_list"

mkdir -p "$out_dir"
rm -rf "$out_dir/annotated"
mapfile -t files < "$data_list"

# MERGE
verilator_coverage --write "$out_dir/merged.dat" "${files[@]}" > "$out_dir/merge.log" 2>&1

# LCOV AND ANNOTATION
# --annotate-all also marks the lines with no point, so the copy reads in full.
verilator_coverage --write-info "$out_dir/merged.info" "$out_dir/merged.dat" >> "$out_dir/merge.log" 2>&1
verilator_coverage --annotate "$out_dir/annotated" --annotate-all --annotate-min 1 \
  "$out_dir/merged.dat" >> "$out_dir/merge.log" 2>&1
echo "merged ${#files[@]} coverage files into $out_dir/merged.dat"
