#!/usr/bin/env bash
# Draw mutant rows for one unit and append them to mutants.tsv.
# usage: draw.sh UNIT TEST CONTROL_COUNT DATA_COUNT FILE...
set -euo pipefail
here=$(cd "$(dirname "$0")" && pwd)
table="$here/mutants.tsv"
unit=$1 test=$2 n_control=$3 n_data=$4
shift 4
files=("$@")

# Operators, tried in this order; the first whose text occurs in the line is used
# (a sized literal is taken before '+ 1', so that 1'b1 never becomes 2'b1)
old_text=('==' '!=' '&&' '||' ' < ' ' > ' "1'b1" "1'b0" '+ 1' '- 1' ' & ' ' | ' "'1" "'0" '~' '(!')
new_text=('!=' '==' '||' '&&' ' <= ' ' >= ' "1'b0" "1'b1" '+ 2' '- 2' ' | ' ' & ' "'0" "'1" '' '(')

control_re='if \(|case|state|valid|ready|grant|_en|busy|full|empty|hit|miss|lock|excl'
skip_re='^[[:space:]]*(//|$)|^[[:space:]]*(module|import|input|output|inout|parameter|localparam|typedef|logic|`|end|begin|else[[:space:]]*$)|THB_ASSERT|THB_COVER|[|][-=]>|[$]error|[$]fatal'

[ -f "$table" ] || printf 'id\tunit\tclass\tfile\tline\told\tnew\ttest\n' > "$table"
# Ids are never reused, also when a row has left the table: the README names
# every row that left
next_id=$( (cut -f1 "$table"; grep -o 'M[0-9][0-9]*' "$here/README.rst") |
  awk '/^M[0-9]+$/ { id = substr($1, 2) + 0; if (id > max) max = id } END { print max + 1 }')

candidates() {
  local class=$1
  awk '{ printf "%s\t%d\t%s\n", FILENAME, FNR, $0 }' "${files[@]}" |
    awk -F'\t' -v skip="$skip_re" '$3 !~ skip' |
    if [ "$class" = control ]; then grep -P "\t.*($control_re)"; else grep -Pv "\t.*($control_re)"; fi
}

draw() {
  local class=$1 count=$2 taken=0
  while IFS=$'\t' read -r file line text; do
    [ "$taken" -lt "$count" ] || break
    for i in "${!old_text[@]}"; do
      old=${old_text[$i]}
      [[ "$text" == *"$old"* ]] || continue
      # An increment must be the literal 1, not the first digit of a width or number
      if [[ "$old" == '+ 1' || "$old" == '- 1' ]]; then
        rest=${text#*"$old"}
        [[ "$rest" =~ ^[0-9\'a-zA-Z_] ]] && continue
      fi
      mutated=${text/"$old"/"${new_text[$i]}"}
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$class" "$file" "$line" \
        "$(sed 's/^ *//' <<< "$text")" "$(sed 's/^ *//' <<< "$mutated")" "$test" >> "$table"
      next_id=$((next_id + 1))
      taken=$((taken + 1))
      break
    done
  done < <(candidates "$class" | shuf --random-source=<(yes "$unit-$class"))
  [ "$taken" -eq "$count" ] || { echo "only $taken of $count $class lines for $unit" >&2; exit 1; }
}

draw control "$n_control"
draw data "$n_data"
