#!/usr/bin/env bash
# Runs one unit test binary once per plusarg set and prints one line per run.
#   run_test.sh [--run K] NAME BINARY [RUN...]   exits 1 if a run failed that is not listed as NAME.K;
#                                                with --run, only the Kth set runs
#   run_test.sh --summary LOG [RUNS]             counts the result lines of LOG, of RUNS expected
#   run_test.sh --longest N NAME.K...            lists the N longest of these runs, in seconds
set -uo pipefail

known_file=dv/known_failing.txt
run_timeout=${RUN_TIMEOUT:-1800}
times_dir=${TIMES_DIR:-build/times}

if [[ ${1:-} == --longest ]]; then
  count=$2
  shift 2
  for run in "$@"; do
    run=${run#run-}
    if [[ -f $times_dir/$run ]]; then
      echo "$(cat "$times_dir/$run") $run"
    fi
  done | sort -rn | head -n "$count" | awk 'NR == 1 { printf "longest runs (s):" } { printf " %s %s", $2, $1 } END { if (NR) print "" }'
  exit 0
fi

if [[ ${1:-} == --summary ]]; then
  passed=$(grep -c '^PASS ' "$2")
  failed=$(grep -c '^FAIL ' "$2")
  known=$(grep -c '^FAIL .*(known failing [^ ]*\.[0-9]*: ' "$2")
  if ((known > 0)); then
    echo "$known of the failures are listed in $known_file"
  fi
  # A listed run that passed is named, but does not fail the target
  fixed=$(sed -nE 's/^PASS .*\((\S+) listed as known failing but passed\)$/\1/p' "$2" | sort -V | tr '\n' ' ' | sed 's/ $//')
  if [[ -n $fixed ]]; then
    echo "listed in $known_file but passed: $fixed"
  fi
  missing=$((${3:-0} - passed - failed))
  if ((missing > 0)); then
    echo "$missing of $3 runs gave no result line"
  fi
  echo "$passed passed, $failed failed"
  ((failed == known && missing <= 0))
  exit
fi

only=0
if [[ ${1:-} == --run ]]; then
  only=$2
  shift 2
fi
name=$1
binary=$2
shift 2
if (($# == 0)); then
  set -- ""
fi
if ((only > $#)); then
  echo "FAIL $name: no run $only in its $# plusarg sets"
  exit 1
fi

# A binary built for another test of the same build is told which test runs,
# and its result lines, which carry the build's name, are given this test's.
built=$(basename "$binary")
logs=$(dirname "$binary")/../../$name
mkdir -p "$logs" "$times_dir"

# Reason of a run listed as NAME.K, empty if it is not listed
known_reason() {
  [[ -f $known_file ]] || return 0
  awk -v run="$1" '$1 == run { $1 = ""; sub(/^ +/, ""); print; exit }' "$known_file"
}

status=0
index=0
for run in "$@"; do
  index=$((index + 1))
  if ((only > 0 && index != only)); then
    continue
  fi
  log=$logs/run$index.log
  reason=$(known_reason "$name.$index")
  rm -f "$times_dir/$name.$index"
  if [[ ! -x $binary ]]; then
    result="FAIL $name: build failed, see $(dirname "$binary")/../build.log"
  else
    extra=""
    if [[ $built != "$name" ]]; then
      extra="+test=$name"
    fi
    if [[ -n ${COVERAGE_DIR:-} ]]; then
      extra="$extra +verilator+coverage+file+$COVERAGE_DIR/run$index.dat"
    fi
    started=$SECONDS
    # shellcheck disable=SC2086
    timeout "$run_timeout" "$binary" $run $extra >"$log" 2>&1
    code=$?
    echo $((SECONDS - started)) >"$times_dir/$name.$index"
    result=$(grep -E "^(PASS|FAIL) ($name|$built)[ :]" "$log" | tail -n 1)
    result=$(sed -E "s/^(PASS|FAIL) $built([ :])/\1 $name\2/" <<<"$result")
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
    # Counts of a failed run are kept apart from those of passing runs
    if [[ -n ${COVERAGE_DIR:-} && -f $COVERAGE_DIR/run$index.dat ]]; then
      mv "$COVERAGE_DIR/run$index.dat" "$COVERAGE_DIR/run$index.dat.failed"
    fi
    if [[ -n $reason ]]; then
      result="$result (known failing $name.$index: $reason)"
    else
      status=1
    fi
  elif [[ -n $reason ]]; then
    result="$result ($name.$index listed as known failing but passed)"
  fi
  echo "$result"
  # A mutant run needs only the first failure
  if [[ -n ${STOP_AT_FAIL:-} && $result == FAIL* ]]; then
    break
  fi
done
exit $status
