#!/usr/bin/env bash
# Runs instance cases in parallel and checks each result line; known issues may fail without failing the run.
set -uo pipefail
tb=$1
seed=$2
known=$3
shift 3
logs=$(dirname "$tb")/logs
mkdir -p "$logs"

# A model built for coverage writes its data beside the log of each case.
run_one() {
  local dir=$1 name
  local extra=()
  name=$(basename "$dir")
  [[ -n ${COVERAGE:-} ]] && extra=(+verilator+coverage+file+"$logs/$name.dat")
  "$tb" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" +case="$dir" "${extra[@]}" >"$logs/$name.log" 2>&1
  return 0
}
export -f run_one
export tb seed logs
printf '%s\n' "$@" | xargs -P "${CASE_JOBS:-$(nproc)}" -I{} bash -c 'run_one {}'

status=0
for dir in "$@"; do
  name=$(basename "$dir")
  if grep -qx "$name" <(grep -v '^#' "$known" | awk '{print $1}'); then
    if scripts/check_result.sh "$logs/$name.log" >/dev/null; then
      echo "XPASS $name: listed as a known issue but passed"
    else
      echo "XFAIL $name: known issue, $(grep -E '^[0-9]+ passed' "$logs/$name.log" || echo 'no result line')"
    fi
  else
    scripts/check_result.sh "$logs/$name.log" || status=1
  fi
done
exit $status
