#!/usr/bin/env bash
# Passes only on a closing "N passed, 0 failed" line with N above zero.
set -euo pipefail
log=$1
line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1 || true)
if [[ -z $line ]]; then
  echo "FAIL $log: no result line"
  exit 1
fi
read -r passed _ failed _ <<<"$line"
if ((failed != 0 || passed == 0)); then
  echo "FAIL $log: $line"
  exit 1
fi
echo "PASS $log: $line"
