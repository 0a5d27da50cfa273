#!/usr/bin/env bash
# Runs the reference model self-tests and the top-level tests, a few at a time.
# Usage: run_tests.sh BUILD_DIR JOBS "SEEDS" "EXTRA" "KNOWN" TEST...
# EXTRA lists further test:seed runs, such as the seeds of cases found before.
# TOP_ARGS in the environment adds plusargs to every run, and FIRST_FAIL stops
# the list at its first unexpected failure.
# KNOWN lists test:seed runs that fail on an open design issue. They still run
# (once, also when the run is in the main list) and print their result, but only
# an unexpected failure fails the suite.
set -uo pipefail

build=$1
jobs=$2
seeds=$3
extra=$4
known=$5
shift 5
logs=$build/logs
mkdir -p "$logs"

run_one() {
  local build=$1 logs=$2 name=$3 seed=$4 log status last
  if [[ $name == *_selftest ]]; then
    log=$logs/$name.log
    timeout 300 "$build/$name" > "$log" 2>&1
  else
    log=$logs/$name.$seed.log
    # shellcheck disable=SC2086
    timeout 2400 "$build/obj/tb_top" +test="$name" +seed="$seed" ${TOP_ARGS:-} > "$log" 2>&1
  fi
  status=$?
  last=$(tail -n 1 "$log")

  # A test that dies or hangs never prints its own line
  if [ $status -ne 0 ] && [[ $last != FAIL* ]]; then
    last="FAIL $name (exit $status)"
  elif [ $status -eq 0 ] && [[ $last != PASS* ]]; then
    last="FAIL $name (no result line)"
  fi
  echo "$last seed $seed"

  # With FIRST_FAIL set, a failure off the known list stops xargs from starting more
  if [[ $last != PASS* ]] && [ -n "${FIRST_FAIL:-}" ] && [[ " $KNOWN " != *" $name:$seed "* ]]; then
    exit 255
  fi
}
export -f run_one
export KNOWN=$known

{
  echo ref_selftest 0
  echo write_ref_selftest 0
  for name in "$@"; do
    for seed in $seeds; do echo "$name $seed"; done
  done
  for run in $extra $known; do echo "${run%%:*} ${run##*:}"; done
} | awk '!seen[$0]++' | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1" "$2" "$3"' "$build" "$logs" > "$build/results.txt"

sort "$build/results.txt"
passed=$(grep -c '^PASS' "$build/results.txt")
failed=0
known_failed=0
while read -r result name seed_word seed; do
  [ "$result" = PASS ] && continue
  name=${name%:}
  base=${name%_"$seed"}
  if [[ " $known " == *" $base:$seed "* ]]; then
    known_failed=$((known_failed + 1))
  else
    failed=$((failed + 1))
  fi
done < <(awk '{print $1, $2, $(NF-1), $NF}' "$build/results.txt")
if [ -n "$known" ]; then
  echo "top: $known_failed known issues still failing ($known)"
fi
echo "top: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
