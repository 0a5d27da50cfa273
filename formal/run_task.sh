#!/usr/bin/env bash
# One proof task: run_task.sh OUT_DIR FILE:TASK. Prints PASS or FAIL with the task.
set -uo pipefail

out=$1
job=$2
IFS=: read -r file task <<< "$job"
log=$out/$file.$task.log

# sby exits with 0 only on a pass, so a timeout or an undecided task fails
if (cd "$(dirname "$0")" && TMPDIR=/tmp sby -f -d "$out/$file.$task" "$file.sby" "$task" > "$log" 2>&1); then
  echo "PASS formal $job ($(grep -o 'Elapsed clock time.*' "$log" | tail -n 1))"
else
  echo "FAIL formal $job"
  tail -n 5 "$log"
fi
