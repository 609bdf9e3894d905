#!/usr/bin/env bash
# Draws RTL lines for one-line mutants and appends them to mutants.tsv.
# usage: draw.sh COUNT FILE... (lines already in the table are never drawn again)
set -euo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
count=$1
shift

# OPERATORS, in the order they are tried on a drawn line
operators=(
  ' == @ != '
  ' != @ == '
  ' && @ || '
  ' || @ && '
  ' >= @ > '
  ' > @ >= '
  " 1'b1@ 1'b0"
  " 1'b0@ 1'b1"
  ' + @ - '
  ' - @ + '
  ' & @ | '
  ' | @ & '
  '(!@('
  ' ~@ '
)

[ -f "$table" ] || printf 'id\tfile\tline\tclass\told\tnew\ttest\n' > "$table"

# CANDIDATE LINES
# Statements only: no comments, declarations, assertions or port lists.
candidates=$(mktemp)
for file in "$@"; do
  awk -v file="$file" '
    /^`ifndef SYNTHESIS/ { skip = 1 }
    /^`endif/ { skip = 0; next }
    skip { next }
    /^[ \t]*\/\// { next }
    /(assert|assume|cover) property|localparam|parameter|typedef|^[ \t]*(input|output|logic|wire|genvar)/ { next }
    /( == | != | && | \|\| | >= | > | 1.b[01]| \+ | - | & | \| |\(!| ~)/ {
      class = ($0 ~ /valid|ready|state|count|open|pop|push|first|last|tag|slot|enable|lost|live|full|empty|hold|start|clear|rst|load|busy|match/) ? "control" : "data"
      print file "\t" FNR "\t" class
    }' "$file"
done > "$candidates"

taken=$(mktemp)
tail -n +2 "$table" | cut -f 2,3 > "$taken"
# Rows whose line is gone have left the table, so numbering goes on from the
# highest id ever used.
next_id=$(( $(tail -n +2 "$table" | cut -f 1 | tr -d m | sort -n | tail -n 1 | sed 's/^0*//') + 1 ))

# DRAW, so that the table holds half control and half data
live=$(tail -n +2 "$table" | wc -l)
live_control=$(tail -n +2 "$table" | cut -f 4 | grep -c control)
want_control=$(( (live + count + 1) / 2 - live_control ))
[ "$want_control" -ge 0 ] || want_control=0
[ "$want_control" -le "$count" ] || want_control=$count
pick() {
  local class=$1 want=$2
  [ "$want" -gt 0 ] || return 0
  grep -P "\t$class\$" "$candidates" | grep -v -F -f <(sed 's/$/\t/' "$taken") \
    | shuf --random-source=<(yes zvj) -n "$want"
}
{ pick control "$want_control"; pick data $((count - want_control)); } | while IFS=$'\t' read -r file line class; do
  text=$(sed -n "${line}p" "$file")
  for operator in "${operators[@]}"; do
    old=${operator%%@*}
    new=${operator#*@}
    if [[ "$text" == *"$old"* ]]; then
      old_line=$text
      new_line=${text/"$old"/"$new"}
      case $(basename "$file" .sv) in
        zvj_jet*) test=jet_tb ;;
        zvj_sort*) test=sort_tb ;;
        zvj_cordic) test=cordic_tb ;;
        zvj_readout* | zvj_ram_sp) test=readout_tb ;;
        zvj_link_rx | zvj_crc16 | zvj_evq | zvj_fifo | zvj_lane_count) test=link_chaos_small ;;
        zvj_regs*) test=registers_small ;;
        *) test=random_small_s4 ;;
      esac
      printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$file" "$line" "$class" \
        "$(echo "$old_line" | sed 's/^[ \t]*//')" "$(echo "$new_line" | sed 's/^[ \t]*//')" "$test" >> "$table"
      next_id=$((next_id + 1))
      break
    fi
  done
done
rm -f "$candidates" "$taken"
