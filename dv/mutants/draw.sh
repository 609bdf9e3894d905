#!/usr/bin/env bash
# Draws RTL lines for one-line mutants and appends them to mutants.tsv.
# usage: draw.sh FILE[@SECTION]:COUNT...
# COUNT lines are drawn from each FILE, or only from its sections whose
# capitals title starts with SECTION. Lines already in the table are never
# drawn again.
set -euo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv

# OPERATORS
# Perl pattern and replacement, tried in this order on a drawn line. The
# first pattern that matches is applied once. A loop bound is never moved
# past its array, where the simulator drops the access.
operators=(
  "!i_rst_n\\b@1'b0"
  " && !?[\\w.]*valid\\w*(?:\\[[^\\]]*\\])*@"
  "(?<=[(= ])!?[\\w.]*valid\\w*(?:\\[[^\\]]*\\])* && @"
  " == @ != "
  " != @ == "
  " >= @ > "
  " > @ >= "
  "^(?!\\s*for \\().*?\\K < @ <= "
  "[+-] \\K1'b1@2'd2"
  "[+-] \\K1(?![\\w'])@2"
  "\\[\\w+\\K ?- ?1\\]@]"
  " && @ || "
  " \\|\\| @ && "
  " 1'b1@ 1'b0"
  " 1'b0@ 1'b1"
  " \\+ @ - "
  " - @ + "
  " & @ | "
  " \\| @ & "
  "\\(!@("
  " ~@ "
  "\\bif \\(\\K(?=[\\w.]+(?:\\[[^\\]]*\\])*\\))@!"
)
export OPERATORS
OPERATORS=$(printf '%s\n' "${operators[@]}")

[ -f "$table" ] || printf 'id\tfile\tline\tclass\told\tnew\ttest\n' > "$table"

# Rows never leave the table, so numbering goes on from its highest id.
next_id=$(( $(tail -n +2 "$table" | cut -f 1 | tr -d m | sort -n | tail -n 1 | sed 's/^0*//') + 1 ))
candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT

for spec in "$@"; do
  file=${spec%:*}
  count=${spec##*:}
  section=
  if [[ "$file" == *@* ]]; then
    section=${file#*@}
    file=${file%@*}
  fi
  case $(basename "$file" .sv) in
    zvj_topo_pair | zvj_topo_tables) test=topo_pair_tb ;;
    zvj_topo_sched) test=topo_sched_tb ;;
    zvj_topo_qual) test=topo_legs_small ;;
    zvj_topo_check | zvj_topo_slice) test=topo_windows_small ;;
    zvj_topo_rx | zvj_topo_out) test=topo_frame_errors_small ;;
    zvj_topo_regs*) test=topo_registers_small ;;
    zvj_topo*) test=topo_random_small ;;
    zvj_jet* | zvj_win_info) test=jet_tb ;;
    zvj_sort*) test=sort_tb ;;
    zvj_cordic) test=cordic_tb ;;
    zvj_readout* | zvj_ram_sp | zvj_fifo) test=readout_tb ;;
    zvj_link_rx | zvj_crc16 | zvj_evq | zvj_lane_count) test=link_chaos_small ;;
    zvj_sums*) test=sums_tb ;;
    zvj_frame_tx) test=random_small_s4 ;;
    zvj_eg_tau*) test=isolation_small ;;
    zvj_regs*) test=registers_small ;;
    zvj_calib_table | zvj_iso_table) test=tables_live_small ;;
    *) test=random_small_s4 ;;
  esac

  # CANDIDATE LINES
  # Statements of the simulated build only: no comments, declarations,
  # assertions, port lists or ASAP7 macro wrappers. Initial blocks and the
  # functions that only their assertions call are checks, not logic.
  awk -v section="$section" '
    NR == FNR { if (/assert \(/) checked = checked $0; else if (!/^[ \t]*function /) used = used $0; next }
    /^[ \t]*function / { name = $0; sub(/ *\(.*/, "", name); sub(/.* /, "", name); check = index(checked, name "(") && !index(used, name "(") }
    check { check = !/endfunction/; next }
    /^[ \t]*initial begin/ { block = $0; sub(/initial begin.*/, "end", block) }
    block != "" { if ($0 == block) block = ""; next }
    /^`ifndef SYNTHESIS/ || /^`ifdef ZVJ_ASAP7_MACROS/ { skip = 1 }
    /^`else/ || /^`endif/ { skip = 0; next }
    skip { next }
    /^[ \t]*\/\/ [A-Z][A-Z0-9 ,]*$/ { title = $0; sub(/^[ \t]*\/\/ /, "", title); next }
    section != "" && index(title, section) != 1 { next }
    /^[ \t]*\/\// { next }
    /(assert|assume|cover) property|localparam|parameter|typedef|^[ \t]*(input|output|logic|wire|genvar)/ { next }
    {
      class = ($0 ~ /valid|ready|state|count|open|pop|push|first|last|tag|slot|enable|lost|live|full|empty|hold|start|clear|rst|load|busy|match/) ? "control" : "data"
      print FNR "\t" class "\t" $0
    }' "$file" "$file" | perl -ne '
      chomp;
      my ($line, $class, $text) = split /\t/, $_, 3;
      $text =~ s/^\s+//;
      for (split /\n/, $ENV{OPERATORS}) {
        my ($pattern, $replacement) = split /@/, $_, 2;
        my $new = $text;
        if ($new =~ s/$pattern/$replacement/) { print "$line\t$class\t$text\t$new\n"; last }
      }' | awk -F '\t' -v file="$file" 'NR == FNR { if ($2 == file) taken[$3] = 1; next } !($1 in taken)' "$table" - \
    > "$candidates"

  # DRAW, keeping the rows of each block at half control and half data
  block=zvj_
  [[ "$(basename "$file")" != zvj_topo* ]] || block=zvj_topo
  block_rows=$(tail -n +2 "$table" | awk -F '\t' -v block="$block" '
    { name = $2; sub(/.*\//, "", name) }
    index(name, block) == 1 && (block == "zvj_topo" || index(name, "zvj_topo") != 1)')
  live=$(echo -n "$block_rows" | grep -c . || true)
  live_control=$(echo -n "$block_rows" | cut -f 4 | grep -c control || true)
  have_control=$(grep -c -P '^\d+\tcontrol\t' "$candidates" || true)
  have_data=$(( $(wc -l < "$candidates") - have_control ))
  want_control=$(( (live + count + 1) / 2 - live_control ))
  [ "$want_control" -ge $((count - have_data)) ] || want_control=$((count - have_data))
  [ "$want_control" -le "$have_control" ] || want_control=$have_control
  [ "$want_control" -le "$count" ] || want_control=$count
  [ "$want_control" -ge 0 ] || want_control=0
  pick() {
    { grep -P "^\\d+\\t$1\\t" "$candidates" || true; } | shuf --random-source=<(yes zvj) -n "$2"
  }
  drawn=$({ pick control "$want_control"; pick data $((count - want_control)); } | sort -n)
  [ "$(echo "$drawn" | grep -c .)" -eq "$count" ] || echo "draw.sh: $file has fewer than $count lines left" >&2
  while IFS=$'\t' read -r line class old new; do
    [ -n "$line" ] || continue
    printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$file" "$line" "$class" "$old" "$new" "$test" >> "$table"
    next_id=$((next_id + 1))
  done <<< "$drawn"
done
