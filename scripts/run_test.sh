#!/usr/bin/env bash
# Runs one unit test binary once per plusarg set and prints one line per run.
#   run_test.sh NAME BINARY [RUN...]     exits 1 if a run failed that is not listed as known
#   run_test.sh --summary LOG            counts the result lines of LOG
set -uo pipefail

known_file=dv/known_failing.txt
run_timeout=${RUN_TIMEOUT:-900}

if [[ ${1:-} == --summary ]]; then
  passed=$(grep -c '^PASS ' "$2")
  failed=$(grep -c '^FAIL ' "$2")
  known=$(grep -c '^FAIL .*(known failing' "$2")
  if ((known > 0)); then
    echo "$known of the failures are listed in $known_file"
  fi
  echo "$passed passed, $failed failed"
  ((failed == known))
  exit
fi

name=$1
binary=$2
shift 2
if (($# == 0)); then
  set -- ""
fi

known_reason=""
if [[ -f $known_file ]]; then
  known_reason=$(awk -v t="$name" '$1 == t { $1 = ""; sub(/^ +/, ""); print; exit }' "$known_file")
fi
listed=$(awk -v t="$name" '$1 == t { print "yes"; exit }' "$known_file" 2>/dev/null)

status=0
index=0
for run in "$@"; do
  index=$((index + 1))
  log=$(dirname "$binary")/../run$index.log
  if [[ ! -x $binary ]]; then
    result="FAIL $name: build failed, see $(dirname "$binary")/../build.log"
  else
    extra=""
    if [[ -n ${COVERAGE_DIR:-} ]]; then
      extra="+verilator+coverage+file+$COVERAGE_DIR/run$index.dat"
    fi
    # shellcheck disable=SC2086
    timeout "$run_timeout" "$binary" $run $extra >"$log" 2>&1
    code=$?
    result=$(grep -E "^(PASS|FAIL) $name[ :]" "$log" | tail -n 1)
    if ((code == 124)); then
      result="FAIL $name: wall-clock time-out after ${run_timeout}s ($run)"
    elif [[ -z $result ]]; then
      result="FAIL $name: exit code $code without a result line ($run)"
    elif ((code != 0)) && [[ $result == PASS* ]]; then
      result="FAIL $name: exit code $code after a PASS line ($run)"
    elif ((code == 0)) && [[ $result == FAIL* ]]; then
      result="$result (exit code 0)"
    fi
  fi
  if [[ $result == FAIL* ]]; then
    if [[ $listed == yes ]]; then
      result="$result (known failing: $known_reason)"
    else
      status=1
    fi
  elif [[ $listed == yes ]]; then
    result="$result (listed as known failing but passed)"
  fi
  echo "$result"
  # A mutant run needs only the first failure
  if [[ -n ${STOP_AT_FAIL:-} && $result == FAIL* ]]; then
    break
  fi
done
exit $status
