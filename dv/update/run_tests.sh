#!/usr/bin/env bash
# Runs the update engine's model self-test and its bench tests, a few at a time.
# Usage: run_tests.sh BUILD_DIR JOBS "KNOWN" TESTS_LIST
# KNOWN lists test:seed runs that fail on an open design issue; only an
# unexpected failure fails the suite. FIRST_FAIL in the environment stops the
# list at the first one.
set -uo pipefail

build=$1
jobs=$2
known=$3
list=$4
logs=$build/logs
mkdir -p "$logs"

run_one() {
  local build=$1 logs=$2 name=$3 seed=$4 log status last
  if [ "$name" = update_ref_selftest ]; then
    log=$logs/update_ref_selftest.log
    timeout 300 "$build/update_ref_test" > "$log" 2>&1
  else
    log=$logs/$name.$seed.log
    timeout 1200 "$build/obj/tb_update" "$name" "$seed" > "$log" 2>&1
  fi
  status=$?
  last=$(tail -n 1 "$log")

  # A test that dies or hangs never prints its own line
  if [ $status -ne 0 ] && [[ $last != FAIL* ]]; then
    last="FAIL $name: exit $status"
  elif [ $status -eq 0 ] && [[ $last != PASS* ]]; then
    last="FAIL $name: no result line"
  fi
  echo "$last (seed $seed)"

  # With FIRST_FAIL set, a failure off the known list stops xargs from starting more
  if [[ $last != PASS* ]] && [ -n "${FIRST_FAIL:-}" ] && [[ " $KNOWN " != *" $name:$seed "* ]]; then
    exit 255
  fi
}
export -f run_one
export KNOWN=$known

{
  echo update_ref_selftest 0
  grep -v '^#' "$list"
} | awk 'NF && !seen[$0]++' | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1" "$2" "$3"' "$build" "$logs" \
  > "$build/results.txt"

sort "$build/results.txt"
passed=$(grep -c '^PASS' "$build/results.txt")
failed=0
known_failed=0
while read -r line; do
  [[ $line == PASS* ]] && continue
  name=$(echo "$line" | awk '{print $2}' | tr -d ':')
  seed=$(echo "$line" | sed -n 's/.*(seed \([0-9]*\))$/\1/p')
  if [[ " $known " == *" $name:$seed "* ]]; then
    known_failed=$((known_failed + 1))
  else
    failed=$((failed + 1))
  fi
done < "$build/results.txt"
if [ -n "$known" ]; then
  echo "update: $known_failed known issues still failing ($known)"
fi
echo "update: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
