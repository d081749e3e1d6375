#!/usr/bin/env bash
# usage: dv/coverage_summary.sh INFO_FILE PREFIX MIN_PERCENT
# Line and branch coverage of the files under PREFIX (the macros' simulation models excluded).
set -euo pipefail
info=$1
prefix=$2
minimum=$3

awk -v prefix="$prefix" -v minimum="$minimum" '
  /^SF:/ {
    file = substr($0, 4)
    keep = index(file, prefix) == 1 && file !~ /\/macros\//
    next
  }
  !keep { next }
  /^DA:/ {
    split(substr($0, 4), field, ",")
    key = file ":" field[1]
    if (!(key in line_hit)) { line_hit[key] = 0; lines[file]++ }
    if (field[2] > 0 && !line_hit[key]) { line_hit[key] = 1; lines_hit[file]++ }
  }
  /^BRDA:/ {
    split(substr($0, 6), field, ",")
    branches[file]++
    if (field[4] != "-" && field[4] > 0) branches_hit[file]++
  }
  END {
    for (f in lines) {
      printf "%-48s lines %5.1f%% (%d/%d)  branches %5.1f%% (%d/%d)\n", f,
        100 * lines_hit[f] / lines[f], lines_hit[f], lines[f],
        branches[f] ? 100 * branches_hit[f] / branches[f] : 100, branches_hit[f], branches[f]
      total_lines += lines[f]; total_lines_hit += lines_hit[f]
      total_branches += branches[f]; total_branches_hit += branches_hit[f]
    }
    if (total_lines == 0) { print "coverage: no RTL line was measured"; exit 1 }
    line_percent = 100 * total_lines_hit / total_lines
    branch_percent = total_branches ? 100 * total_branches_hit / total_branches : 100
    printf "total lines %.1f%%, branches %.1f%% (required %d%%)\n", line_percent, branch_percent, minimum
    exit (line_percent < minimum || branch_percent < minimum) ? 1 : 0
  }
' "$info"
