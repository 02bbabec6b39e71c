#!/usr/bin/env bash
# Runs a gate-level test once a seed: run_gls.sh NAME WORK "SEEDS" TIMEOUT SIMULATOR...
# A seed passes only with exit status 0, its PASS line, and no error or
# failure in the log.
set -uo pipefail

name=$1
work=$2
seeds=$3
limit=$4
shift 4

mkdir -p "$work"
passed=0
failed=0
for seed in $seeds; do
  log=$work/seed$seed.log
  start=$SECONDS
  timeout "$limit" "$@" +seed="$seed" > "$log" 2>&1
  status=$?
  elapsed=$((SECONDS - start))
  if ((status == 124)); then
    echo "FAIL $name seed=$seed: no result in $limit s ($log)"
    failed=$((failed + 1))
  elif ((status == 0)) && grep -q "^PASS $name" "$log" && ! grep -qE '^(ERROR|FAIL)|Error|Fatal' "$log"; then
    echo "$(grep "^PASS $name" "$log") seconds=$elapsed"
    passed=$((passed + 1))
  else
    echo "FAIL $name seed=$seed: exit status $status ($log)"
    grep -m 5 -E '^(ERROR|FAIL)|Error|Fatal' "$log"
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
((failed == 0 && passed > 0))
