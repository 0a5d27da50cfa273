#!/usr/bin/env bash
# Apply each mutant of mutants.tsv to a copy of the repository and run its test.
# usage: run.sh [ID...]   (all rows when none are given); MUTANT_JOBS rows run at once
set -uo pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table="$here/mutants.tsv"
waivers="$here/waivers.tsv"
work="$root/build/mutants"
jobs=${MUTANT_JOBS:-2}
mkdir -p "$work"

# usage: copy_make DIR TARGET...
copy_make() {
  local dir=$1
  shift
  env -u MAKEFLAGS -u MAKEOVERRIDES -u MFLAGS -u MAKELEVEL \
    make -C "$dir" --no-print-directory JOBS=2 BUILD=build "$@"
}
export -f copy_make

run_row() {
  local id=$1 unit=$2 class=$3 file=$4 line=$5 old=$6 new=$7 test=$8
  local copy="$work/$id" result matches recorded
  rm -rf "$copy"
  mkdir -p "$copy"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -

  # A line that moved is followed to the one place that still holds its text
  recorded=$line
  matches=$(OLD="$old" awk '{ text = $0; gsub(/^[ \t]+|[ \t]+$/, "", text) }
    text == ENVIRON["OLD"] { print NR }' "$copy/$file")
  if ! grep -qx "$line" <<< "$matches"; then
    case $(grep -c . <<< "$matches") in
      0) line= ;;
      1) line=$matches ;;
      *) line=ambiguous ;;
    esac
  fi

  if [ -z "$line" ]; then
    result=line-gone
  elif [ "$line" = ambiguous ]; then
    result=line-ambiguous
  else
    OLD="$old" NEW="$new" LINE="$line" perl -pi -e \
      'if ($. == $ENV{LINE}) { my $o = quotemeta($ENV{OLD}); s/$o/$ENV{NEW}/ }' "$copy/$file"
    [ "$line" = "$recorded" ] || echo "$id: $file line $recorded moved to $line"
    # The copy builds into its own folder, whatever BUILD the caller's make passed down
    if ! copy_make "$copy" "build-${test#test-}" > "$copy/build.log" 2>&1; then
      result=no-build
    elif copy_make "$copy" FIRST_FAIL=1 "$test" > "$copy/test.log" 2>&1; then
      if grep -q "^$id	" "$waivers"; then result=survived-waived; else result=survived; fi
    else
      result=killed
    fi
  fi
  case $result in killed | survived-waived) rm -rf "$copy" ;; esac
  printf '%s\t%s\t%s\t%s\n' "$id" "$unit" "$class" "$result" > "$work/$id.result"
  echo "$id $unit $class $result"
}
export -f run_row
export work waivers root

rm -f "$work"/*.result
awk -F'\t' -v ids=" $* " 'NR > 1 && (ids == "  " || index(ids, " " $1 " "))' "$table" |
  tr '\t' '\n' | xargs -d '\n' -n 8 -P "$jobs" bash -c 'run_row "$@"' _

cat "$work"/*.result > "$work/results.tsv" 2>/dev/null
killed=$(grep -c $'\t''\(killed\|survived-waived\)$' "$work/results.tsv")
total=$(awk -F'\t' -v ids=" $* " 'NR > 1 && (ids == "  " || index(ids, " " $1 " "))' "$table" | wc -l)
echo "mutants: $killed of $total killed or waived"
[ "$killed" -eq "$total" ]
