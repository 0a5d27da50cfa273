#!/usr/bin/env bash
# Check the protocol models with rumur: model/run.sh [NAME...]
set -euo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
build="$root/build/model"
mkdir -p "$build"

command -v rumur >/dev/null || { echo "rumur not found (apt-get install rumur)" >&2; exit 1; }

# deadlock mode per model: ownership ends in a quiescent rule that changes
# nothing, the cache model toggles a ghost bit when idle instead
declare -A deadlock=([ownership]=stuck [cache_pipeline]=stuttering)

models=("$@")
[ ${#models[@]} -gt 0 ] || models=(ownership cache_pipeline)

status=0
for name in "${models[@]}"; do
  src="$root/model/$name.m"
  log="$build/$name.log"

  rumur --deadlock-detection "${deadlock[$name]:-stuttering}" --output "$build/$name.c" "$src"
  gcc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread

  start=$(date +%s)
  set +e
  "$build/$name" >"$log" 2>&1
  rc=$?
  set -e
  seconds=$(( $(date +%s) - start ))

  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$log" | tail -n 1)
  if [ "$rc" -eq 0 ] && grep -q "No error found" "$log"; then
    echo "PASS $name: ${states:-?} states in ${seconds} s"
  else
    echo "FAIL $name (exit $rc, ${seconds} s), see $log"
    awk '/error trace for/{show=1} show' "$log" | grep -v "^[[:space:]]*thread" | head -n 20 || true
    status=1
  fi
done
exit $status
