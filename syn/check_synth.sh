#!/bin/sh
# usage: check_synth.sh REPORTS_DIR DESIGN[:INSTANCES] ...
reports=$1
shift

total_cells=0
total_area=0
worst=
status=0

for run in "$@"; do
  design=${run%%:*}
  count=1
  case $run in *:*) count=${run#*:} ;; esac
  report=$reports/$design/base/synth_sta.rpt

  if [ ! -s "$report" ]; then
    echo "FAIL synth $design: no timing report $report"
    status=1
    continue
  fi
  cells=$(awk '$1 == "cells" && $2 ~ /^[0-9]+$/ { print $2 }' "$report")
  area=$(awk '$1 == "area_um2" && $2 ~ /^[0-9.]+$/ { print $2 }' "$report")
  slack=$(awk '$1 == "wns_ps" && $2 ~ /^-?[0-9.]+$/ { print $2 }' "$report")
  if [ -z "$cells" ] || [ -z "$area" ] || [ -z "$slack" ]; then
    echo "FAIL synth $design: no cell count, area or worst slack in $report"
    status=1
    continue
  fi

  echo "$design x $count: $cells cells, $area um2, worst setup slack $slack ps at WC"
  total_cells=$((total_cells + count * cells))
  total_area=$(awk -v t="$total_area" -v n="$count" -v a="$area" 'BEGIN { printf "%.1f", t + n * a }')
  if [ -z "$worst" ] || awk -v a="$slack" -v b="$worst" 'BEGIN { exit !(a < b) }'; then
    worst=$slack
  fi
done

if [ "$status" -ne 0 ]; then
  exit 1
fi

# Worst setup slack at the slow corner before placement, reset paths excluded
if awk -v slack="$worst" 'BEGIN { exit !(slack < 0) }'; then
  echo "FAIL synth: $total_cells cells, $total_area um2, worst setup slack $worst ps at WC"
  exit 1
fi
echo "PASS synth: $total_cells cells, $total_area um2, worst setup slack $worst ps at WC"
