#!/usr/bin/env bash
# Draws one-line faults for a unit and appends them to table.tsv.
# Usage: draw.sh UNIT COUNT SEED TEST
# Lines are drawn with shuf from the unit's RTL, half from control lines and
# half from datapath lines, and each gets the first operator of the fixed list
# that applies to it. Rows are only ever added.
set -euo pipefail
cd "$(dirname "$0")/../.."
unit=$1 count=$2 seed=$3 test=$4
table=dv/mutants/table.tsv
[ -f "$table" ] || printf '# Deliberate test bugs. Each row is applied by run.sh to a copy of the tree only, never to the product.\nid\tfile\tline\tclass\ttest\told\tnew\n' >"$table"

# Fixed operator list: pattern, replacement
operators=(
  '==@!='  '!=@=='  '&&@||'  '||@&&'  ' < @ <= '  ' >= @ > '  ' > @ >= '
  "1'b1@1'b0"  "1'b0@1'b1"  ' + @ - '  ' - @ + '  ' & @ | '  ' | @ & '  '~@'  '!@'
)
control_re='valid|ready|state|count|ptr|busy|stop|first|last|pop|push|grant|free|enable|head|tail|credit|turn|pending|done|full|empty'

candidates() {  # class
  for f in rtl/units/emp_"$unit".v rtl/units/emp_"$unit"_*.v; do
    [ -f "$f" ] || continue
    awk -v f="$f" '
      /^[ \t]*\/\// { next }
      /assign|<=|=|if \(|case/ && !/localparam|parameter|input|output|wire |reg |`include|module|integer|for \(/ {
        print f ":" NR ":" $0 }' "$f"
  done | grep -E "$1"
}

pick_op() {  # text -> prints "old<TAB>new" or nothing
  local text=$1 i pat rep
  for ((i = 0; i < ${#operators[@]}; i++)); do
    pat=${operators[$i]%%@*}; rep=${operators[$i]#*@}
    if [[ "$text" == *"$pat"* ]]; then
      # Skip a "<=" that is a nonblocking assignment and "!" of "!="
      [[ "$pat" == ' < ' && "$text" != *' < '* ]] && continue
      [[ "$pat" == '!' && "$text" != *'!('* && "$text" != *'!'[a-z_]* ]] && continue
      local new=${text/"$pat"/"$rep"}
      [ "$new" != "$text" ] && { printf '%s\t%s\n' "$text" "$new"; return; }
    fi
  done
}

# Ids are never reused. Removed rows are named in the test plan's mutant
# notes, so the numbering continues past them too.
last_id=$(cat "$table" doc/verification.rst | grep -oE '\bM[0-9]{2,}\b' | tr -d M | sort -n | tail -n 1)
next_id=$((10#${last_id:-0} + 1))
drawn=0
for class in control data; do
  [ "$class" = control ] && want=$(((count + 1) / 2)) || want=$((count / 2))
  if [ "$class" = control ]; then
    lines=$(candidates "$control_re")
  else
    lines=$(candidates '.' | grep -Ev "$control_re")
  fi
  got=0
  while IFS= read -r entry && [ "$got" -lt "$want" ]; do
    file=${entry%%:*}; rest=${entry#*:}; line=${rest%%:*}; text=${rest#*:}
    op=$(pick_op "$text") || true
    [ -n "$op" ] || continue
    old=${op%%$'\t'*}; new=${op#*$'\t'}
    grep -qF "$(printf '%s\t%s\t' "$file" "$line")" "$table" && continue
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$file" "$line" "$class" "$test" "$old" "$new" >>"$table"
    next_id=$((next_id + 1)); got=$((got + 1)); drawn=$((drawn + 1))
  done < <(printf '%s\n' "$lines" | shuf --random-source=<(yes "$seed"))
done
echo "drew $drawn mutants for $unit"
