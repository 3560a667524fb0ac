#!/usr/bin/env bash
# Usage: dv/coverage_summary.sh INFO PREFIX [EXCLUSIONS]
# Sums line and branch coverage of the files under PREFIX in an lcov file written by
# verilator_coverage. A branch counts as hit if any instance of it was hit. The lines of the
# exclusions file (path, line and reason, tab-separated), and the branches on them, are left out
# of the figures and listed with their reasons.
set -eu
info=$1
prefix=$2
exclusions=${3:-}

if [ -n "$exclusions" ] && [ ! -f "$exclusions" ]; then
  echo "coverage summary: $exclusions not found"
  exit 1
fi
[ -f "$info" ] || { echo "coverage summary: $info not found"; exit 1; }

awk -v prefix="$prefix" -v exclusions="$exclusions" '
  BEGIN {
    FS = "\t"
    if (exclusions != "") {
      while ((getline row < exclusions) > 0) {
        if (row ~ /^[ \t]*$/ || row ~ /^#/) continue
        count = split(row, field, "\t")
        if (count != 3 || field[2] !~ /^[0-9]+$/ || field[3] == "") {
          printf "coverage summary: %s: row not understood: %s\n", exclusions, row
          failed = 1
          exit 1
        }
        excluded[field[1] ":" field[2]] = field[3]
      }
    }
    FS = " "
  }
  /^SF:/ { file = substr($0, 4); keep = (index(file, prefix) == 1); next }
  !keep { next }
  /^DA:/ {
    split(substr($0, 4), field, ",")
    key = file ":" field[1]
    if (key in excluded) { found[key] = 1; next }
    lines[key] = 1
    if (field[2] > 0) line_hit[key] = 1
    next
  }
  /^BRDA:/ {
    split(substr($0, 6), field, ",")
    if (field[3] == "block") next
    if ((file ":" field[1]) in excluded) { found[file ":" field[1]] = 1; next }
    key = file ":" field[1] ":" field[3]
    branches[key] = 1
    if (field[4] > 0) branch_hit[key] = 1
    next
  }
  END {
    if (failed) exit 1
    for (key in excluded) {
      if (!(key in found)) {
        printf "coverage summary: excluded line %s has no line or branch point\n", key
        failed = 1
      }
      printf "excluded %s: %s\n", key, excluded[key]
    }
    for (key in lines) line_total++
    for (key in line_hit) line_covered++
    for (key in branches) branch_total++
    for (key in branch_hit) branch_covered++
    printf "line %d/%d %.1f%%\n", line_covered, line_total, line_total ? 100 * line_covered / line_total : 0
    printf "branch %d/%d %.1f%%\n", branch_covered, branch_total, branch_total ? 100 * branch_covered / branch_total : 0
    if (failed) exit 1
  }
' "$info"
