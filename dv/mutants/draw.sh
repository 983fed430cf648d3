#!/usr/bin/env bash
# Draws one-line faults for a unit or for one file and appends them to table.tsv.
# Usage: draw.sh UNIT COUNT SEED TEST
#        draw.sh FILE.v COUNT SEED TEST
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

# A file draw skips a line whose text occurs more than once in the file,
# because such a row could not follow its line through a later edit. It also
# takes a net declared with an assignment (wire x = a & b;), which the unit
# draw leaves out with the other declarations.
if [[ "$unit" == *.v ]]; then
  [ -f "$unit" ] || { echo "no file $unit"; exit 1; }
  files=("$unit") one_file=1
else
  files=(rtl/units/emp_"$unit".v rtl/units/emp_"$unit"_*.v) one_file=0
fi

candidates() {  # class
  for f in "${files[@]}"; do
    [ -f "$f" ] || continue
    awk -v f="$f" -v one_file="$one_file" '
      { seen[$0]++; text[NR] = $0 }
      END {
        for (n = 1; n <= NR; n++) {
          line = text[n]
          if (line ~ /^[ \t]*\/\//) continue
          if (one_file && seen[line] > 1) continue
          declared = one_file && line ~ /^[ \t]*wire .*=/
          if (declared || (line ~ /assign|<=|=|if \(|case/ && line !~ /localparam|parameter|input|output|wire |reg |`include|module|integer|for \(/))
            print f ":" n ":" line
        }
      }' "$f"
  done | grep -E "$1" || true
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
draw_class() {  # class want -> sets got
  local class=$1 want=$2 lines entry file rest line text op old new
  if [ "$class" = control ]; then
    lines=$(candidates "$control_re")
  else
    lines=$(candidates '.' | grep -Ev "$control_re" || true)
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
}

# A class with too few lines leaves its share to the other one. The second
# control pass sees the same order and skips the lines it has drawn already.
want=$(((count + 1) / 2))
draw_class control "$want"
want=$((count / 2 + want - got))
draw_class data "$want"
[ "$got" -lt "$want" ] && draw_class control $((want - got))
echo "drew $drawn mutants for $unit"
