#!/usr/bin/env bash
# Draw mutant lines of one unit with shuf and append them to table.tsv.
#   draw.sh UNIT CONTROL_COUNT DATA_COUNT TEST
# A line is control when it decides flow (if, case, state, valid, ready, enable); data otherwise.
# The fault is the first operator of the fixed list that the line holds, starting at the row's
# position in the list so that successive rows use different operators.
set -euo pipefail
cd "$(dirname "$0")/../.."
unit=$1 ncontrol=$2 ndata=$3 test=$4
table=dv/mutants/table.tsv
seed="burgundy-eloran-$unit"

ops=('==@!=' '!=@==' '&&@||' '||@&&' ' + @ - ' ' - @ + ' '>=@>' ' < @ <= ' "1'b1@1'b0" "1'b0@1'b1" '!@' '>>>@>>' ' ^ @ | ')

candidates() {
  # design lines only: the assertion block at the end of each module is left out
  for f in rtl/"$unit"/*.sv; do
    # and so are concurrent assertions outside that block, up to the line that closes them
    awk -v f="$f" '/`ifndef SYNTHESIS/ { skip = 1 } /`endif/ { skip = 0 }
      /(assert|assume|cover)[ \t]+property/ { prop = 1 }
      prop { if ($0 ~ /\);[ \t]*$/) prop = 0; next }
      !skip { print f ":" FNR ":" $0 }' "$f"
  done | grep -v -E ':[0-9]+:\s*(//|$|`|import|localparam|parameter|input|output|logic|typedef|end|begin|module|endmodule|\)|\()' |
    grep -v -E 'rst_ni|\$error|\$fatal|assert|assume|cover' || true
}

is_control() { grep -q -E '\b(if|case|state|valid|ready|_en|enable|busy|full|empty|last|pending)\b|state_|valid|ready' <<<"$1"; }

pick() {
  local want=$1 count=$2
  local row=0
  # the loop stops reading once it has its rows, so shuf may end on a broken pipe
  candidates | shuf --random-source=<(yes "$seed-$want") | while IFS= read -r hit && [ "$row" -lt "$count" ]; do
    file=${hit%%:*}; rest=${hit#*:}; line=${rest%%:*}; text=${rest#*:}
    if is_control "$text"; then class=control; else class=data; fi
    [ "$class" = "$want" ] || continue
    for k in "${!ops[@]}"; do
      op=${ops[$(( (k + $(wc -l <"$table")) % ${#ops[@]} ))]}
      old=${op%%@*}; new=${op#*@}
      if [[ -n "$old" && "$text" == *"$old"* ]]; then
        [[ "$old" == " < " && "$text" == *"<="* ]] && continue
        id=$(printf 'M%02d' "$(wc -l <"$table")")
        printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t-\n' "$id" "$unit" "$file" "$line" "$class" "$old" "$new" "$test" >>"$table"
        row=$((row + 1))
        break
      fi
    done
  done || true
}

[ -f "$table" ] || printf 'id\tunit\tfile\tline\tclass\told\tnew\ttest\tproof\n' >"$table"
pick control "$ncontrol"
pick data "$ndata"
