#!/usr/bin/env bash
# Usage: dv/coverage_summary.sh INFO PREFIX
# Sums line and branch coverage of the files under PREFIX in an lcov file written by
# verilator_coverage. A branch counts as hit if any instance of it was hit.
set -eu
info=$1
prefix=$2

awk -v prefix="$prefix" '
  /^SF:/ { file = substr($0, 4); keep = (index(file, prefix) == 1); next }
  !keep { next }
  /^DA:/ {
    split(substr($0, 4), field, ",")
    key = file ":" field[1]
    lines[key] = 1
    if (field[2] > 0) line_hit[key] = 1
    next
  }
  /^BRDA:/ {
    split(substr($0, 6), field, ",")
    if (field[3] == "block") next
    key = file ":" field[1] ":" field[3]
    branches[key] = 1
    if (field[4] > 0) branch_hit[key] = 1
    next
  }
  END {
    for (key in lines) line_total++
    for (key in line_hit) line_covered++
    for (key in branches) branch_total++
    for (key in branch_hit) branch_covered++
    printf "line %d/%d %.1f%%\n", line_covered, line_total, line_total ? 100 * line_covered / line_total : 0
    printf "branch %d/%d %.1f%%\n", branch_covered, branch_total, branch_total ? 100 * branch_covered / branch_total : 0
  }
' "$info"
