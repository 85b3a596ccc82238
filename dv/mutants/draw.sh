#!/usr/bin/env bash
# Draw mutant lines of one unit with shuf and append them to table.tsv.
#   draw.sh [--base COMMIT] [--either COUNT] UNIT CONTROL_COUNT DATA_COUNT TEST
# With --base, only lines added or changed since COMMIT are candidates, and the seed names COMMIT.
# --either draws COUNT more rows of whichever class comes up, for a unit that gets a single row.
# A line is control when it decides flow (if, case, state, valid, ready, enable); data otherwise.
# The fault is the first operator of the fixed list that the line holds, starting at the row's
# position in the list so that successive rows use different operators.
set -euo pipefail
cd "$(dirname "$0")/../.."
base=
neither=0
while [ $# -gt 0 ]; do
  case $1 in
    --base) base=$(git rev-parse --verify "$2^{commit}"); shift 2 ;;
    --either) neither=$2; shift 2 ;;
    *) break ;;
  esac
done
unit=$1 ncontrol=$2 ndata=$3 test=$4
table=dv/mutants/table.tsv
seed="burgundy-eloran-$unit${base:+-since-$base}"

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

# file:line of every line that the working tree adds or changes since the base commit
changed() {
  git diff --no-ext-diff --no-color --find-renames -U0 "$base" -- "rtl/$unit" | awk '
    /^\+\+\+ / { file = ($2 == "/dev/null") ? "" : substr($2, 3); next }
    /^@@ / && file != "" {
      split($3, range, ",")
      first = substr(range[1], 2)
      count = (2 in range) ? range[2] : 1
      for (i = 0; i < count; i++) print file ":" (first + i)
    }'
}

drawable() {
  if [ -z "$base" ]; then
    candidates
  else
    # the changed lines are read first, then the candidates from stdin
    candidates | awk 'FILENAME == ARGV[1] { keep[$0] = 1; next }
      { split($0, part, ":") } (part[1] ":" part[2]) in keep' <(changed) -
  fi
}

is_control() { grep -q -E '\b(if|case|state|valid|ready|_en|enable|busy|full|empty|last|pending)\b|state_|valid|ready' <<<"$1"; }

pick() {
  local want=$1 count=$2
  local row=0
  # the loop stops reading once it has its rows, so shuf may end on a broken pipe
  drawable | shuf --random-source=<(yes "$seed-$want") | while IFS= read -r hit && [ "$row" -lt "$count" ]; do
    file=${hit%%:*}; rest=${hit#*:}; line=${rest%%:*}; text=${rest#*:}
    if is_control "$text"; then class=control; else class=data; fi
    [ "$want" = either ] || [ "$class" = "$want" ] || continue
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
pick either "$neither"
