#!/usr/bin/env bash
# Apply each mutant of mutants.tsv to a copy of the repository and run its test.
# usage: run.sh [ID...]   (all rows when none are given)
set -uo pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table="$here/mutants.tsv"
waivers="$here/waivers.tsv"
work="$root/build/mutants"
mkdir -p "$work"
results="$work/results.tsv"
printf 'id\tresult\n' > "$results"

wanted=" $* "
failures=0
while IFS=$'\t' read -r id unit class file line old new test; do
  [ "$id" = id ] && continue
  [ $# -eq 0 ] || [[ "$wanted" == *" $id "* ]] || continue

  copy="$work/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -

  current=$(sed -n "${line}p" "$copy/$file" | sed 's/^ *//')
  if [ "$current" != "$old" ]; then
    echo "$id: line $file:$line no longer reads as in the table" >&2
    printf '%s\tline-gone\n' "$id" >> "$results"
    failures=$((failures + 1))
    continue
  fi
  OLD="$old" NEW="$new" LINE="$line" perl -pi -e \
    'if ($. == $ENV{LINE}) { my $o = quotemeta($ENV{OLD}); my $n = $ENV{NEW}; s/$o/$n/ }' "$copy/$file"

  if ! make -C "$copy" --no-print-directory "build-${test#test-}" > "$copy/build.log" 2>&1; then
    result=no-build
  elif make -C "$copy" --no-print-directory "$test" > "$copy/test.log" 2>&1; then
    if grep -q "^$id	" "$waivers" 2>/dev/null; then result=survived-waived; else result=survived; fi
  else
    result=killed
  fi
  echo "$id $unit $class $result"
  printf '%s\t%s\n' "$id" "$result" >> "$results"
  case $result in killed | survived-waived) rm -rf "$copy" ;; *) failures=$((failures + 1)) ;; esac
done < "$table"

echo "mutants: $(grep -c killed "$results") killed, $failures not killed"
[ "$failures" -eq 0 ]
