#!/usr/bin/env bash
# ============================================================================
# report.sh : cell count and worst slack from a flow run
# ============================================================================
set -eu
work=$1
reports=$(find "$work" -type d -path '*reports/asap7/trv_top*' | head -1)
logs=$(find "$work" -type d -path '*logs/asap7/trv_top*' | head -1)
if [ -z "$reports" ] || [ -z "$logs" ]; then
  echo "report: no flow output under $work"
  exit 1
fi

stat=$(find "$reports" -name 'synth_stat.txt' | head -1)
if [ -z "$stat" ]; then
  echo "report: synth_stat.txt missing"
  exit 1
fi
echo "cells: $(grep -m1 -E 'Number of cells|cells$' "$stat" | awk '{print $NF==\"cells\" ? $1 : $NF}')"

floorplan_log=$(find "$logs" -name '2_1_floorplan.log' | head -1)
if [ -z "$floorplan_log" ]; then
  echo "report: floorplan log missing"
  exit 1
fi
grep -E -m4 'tns|wns|worst slack' "$floorplan_log" || { echo "report: no slack line"; exit 1; }
