#!/bin/sh
# usage: check_synth.sh REPORTS_DIR DESIGN[:INSTANCES] ...
reports=$1
shift

total_cells=0
total_area=0
worst=
worst_reset=
status=0

less() { awk -v a="$1" -v b="$2" 'BEGIN { exit !(a < b) }'; }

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

  # A design without rst_n reports none, any other word is a missing figure.
  reset=$(awk '$1 == "reset_slack_ps" { print $2 }' "$report")
  case $reset in
    none) reset_text="no rst_n" ;;
    *)
      if ! echo "$reset" | grep -Eq '^-?[0-9]+(\.[0-9]+)?$'; then
        echo "FAIL synth $design: no reset slack in $report (${reset:-line missing})"
        status=1
        continue
      fi
      reset_text="reset slack $reset ps"
      if [ -z "$worst_reset" ] || less "$reset" "$worst_reset"; then
        worst_reset=$reset
      fi
      ;;
  esac

  echo "$design x $count: $cells cells, $area um2, worst setup slack $slack ps, $reset_text at WC"
  total_cells=$((total_cells + count * cells))
  total_area=$(awk -v t="$total_area" -v n="$count" -v a="$area" 'BEGIN { printf "%.1f", t + n * a }')
  if [ -z "$worst" ] || less "$slack" "$worst"; then
    worst=$slack
  fi
done

if [ "$status" -ne 0 ]; then
  exit 1
fi

# Worst setup slack at the slow corner before placement, reset paths included,
# and the worst slack of the paths from rst_n on its own
reset_text="no rst_n"
[ -n "$worst_reset" ] && reset_text="worst reset slack $worst_reset ps"
summary="$total_cells cells, $total_area um2, worst setup slack $worst ps, $reset_text at WC"
if less "$worst" 0 || { [ -n "$worst_reset" ] && less "$worst_reset" 0; }; then
  echo "FAIL synth: $summary"
  exit 1
fi
echo "PASS synth: $summary"
