#!/usr/bin/env bash
# ============================================================================
# report.sh : cells and synthesis timing per unit
# ============================================================================
set -eu

if [ $# -lt 2 ]; then
  echo "usage: report.sh WORK_HOME UNIT..." >&2
  exit 2
fi
work=$1
shift

failed=0
fail() {
  echo "report: $1: $2" >&2
  failed=1
}

number='^-?[0-9]+(\.[0-9]+)?$'

printf '%-10s %8s %10s %10s  %s\n' unit cells setup_wc hold_bc "worst setup path"

for unit in "$@"; do
  reports=$work/reports/asap7/$unit/base
  stat=$reports/synth_stat.txt
  timing=$reports/synth_timing.txt
  if [ ! -s "$stat" ]; then
    fail "$unit" "synth_stat.txt missing"
    continue
  fi
  if [ ! -s "$timing" ]; then
    fail "$unit" "synth_timing.txt missing"
    continue
  fi

  # A hierarchical netlist gives its total after the design hierarchy title
  cells=$(awk '
    /=== design hierarchy ===/ { total = 1 }
    $NF == "cells" && $1 ~ /^[0-9]+$/ {
      if (total) { found = $1 } else if (found == "") { found = $1 }
    }
    END { print found }' "$stat")
  setup=$(awk '$1 == "setup_wc" { print $2 }' "$timing")
  hold=$(awk '$1 == "hold_bc" { print $2 }' "$timing")
  worst=$(awk '$1 == "path" { print $4 " -> " $5; exit }' "$timing")

  [[ $cells =~ $number ]] || { fail "$unit" "no cell count"; continue; }
  [[ $setup =~ $number ]] || { fail "$unit" "no WC setup slack"; continue; }
  [[ $hold =~ $number ]] || { fail "$unit" "no BC hold slack"; continue; }
  [ -n "$worst" ] || { fail "$unit" "no worst path"; continue; }

  printf '%-10s %8s %10s %10s  %s\n' "$unit" "$cells" "$setup" "$hold" "$worst"
  awk '
    $1 == "path" { printf "%-10s %8s %10s %10s    depth %2d  %s -> %s\n", "", "", $2, "", $3, $4, $5 }
    $1 == "internal" { printf "%-10s %8s %10s %10s    depth %2d  %s -> %s (register to register)\n", "", "", $2, "", $3, $4, $5 }
    $1 == "through" { printf "%-10s %8s %10s %10s    depth %2d  %s -> %s (port to port)\n", "", "", $2, "", $3, $4, $5 }
  ' "$timing"
done

exit $failed
