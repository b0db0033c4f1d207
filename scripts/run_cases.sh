#!/usr/bin/env bash
# Runs instance cases in parallel and checks each result line; known issues may fail without failing the run.
set -uo pipefail
tb=$1
seed=$2
known=$3
shift 3
(($# > 0)) || { echo "FAIL: no cases to run"; exit 1; }
[[ -f $known ]] || { echo "FAIL $known: no such file"; exit 1; }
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

# RESULTS
# A listed case is reported with its result but never fails the run. One that
# passes is reported so that it can leave the list.
status=0
passed=0 failed=0 known_failed=0 known_passed=0
listed=$(grep -v '^#' "$known" | awk 'NF {print $1}')
for dir in "$@"; do
  name=$(basename "$dir")
  log=$logs/$name.log
  result=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" 2>/dev/null | tail -n 1)
  if grep -qxF "$name" <<<"$listed"; then
    if scripts/check_result.sh "$log" >/dev/null; then
      echo "KNOWN ISSUE PASSED $name: $result, remove it from $known"
      known_passed=$((known_passed + 1))
    else
      echo "KNOWN ISSUE FAILED $name: ${result:-no result line}"
      known_failed=$((known_failed + 1))
    fi
  elif scripts/check_result.sh "$log"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    status=1
  fi
done
echo "cases: $passed passed, $failed failed, known issues: $known_failed failed, $known_passed passed"
exit $status
