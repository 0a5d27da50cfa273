#!/usr/bin/env bash
# One coverage run: NAME COMMAND [ARG...], with COV_DATA, COV_LOGS and COV_KNOWN set.
# Prints PASS, known FAIL or unexpected FAIL with the run's name.
set -uo pipefail

name=$1
shift
log=$COV_LOGS/$name.log
# Processor seconds of the run go to its own file, for choosing the top-level subset
TIMEFORMAT='%U %S %R'
{ time timeout 3000 "$@" +verilator+coverage+file+"$COV_DATA/$name.dat" > "$log" 2>&1; } 2> "$COV_LOGS/$name.time"
status=$?

if [ $status -eq 0 ] && grep -q '^PASS' "$log" && [ -s "$COV_DATA/$name.dat" ]; then
  echo "PASS $name"
  exit 0
fi

# A failing run still leaves its data, but only a listed one may fail
for pattern in $COV_KNOWN; do
  # shellcheck disable=SC2053
  if [[ $name == ${pattern//%/*} ]]; then
    echo "known FAIL $name (exit $status)"
    exit 0
  fi
done
echo "unexpected FAIL $name (exit $status)"
