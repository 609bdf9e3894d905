#!/usr/bin/env bash
# Applies each mutant of mutants.tsv to its own copy of the tree and runs the
# test named in its row. A mutant is killed when that test fails; a build
# error or a wall-clock time-out is reported and is never a kill.
# usage: run.sh [ID...]
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
work=build/mutants
mkdir -p "$work"
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=$root/build/ccache CCACHE_BASEDIR=$root/build
fi

# TEST COMMANDS
# Unit testbenches run their directed list; top-level tests run their line of
# dv/tests/tests.txt on the 16 x 24 build unless the line names another.
test_command() {
  case $1 in
    jet_tb | sort_tb | cordic_tb | readout_tb)
      echo "build/$1/$1_small +verilator+rand+reset+2 +seed=1 +test=directed +events=60"
      ;;
    *)
      local line
      line=$(awk -v test="$1" '$1 == test { $1 = ""; print }' dv/tests/tests.txt)
      [ -n "$line" ] || return 1
      set -- $line
      local binary=$1
      shift
      echo "build/$binary $* +verilator+rand+reset+2"
      ;;
  esac
}

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir=$work/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$dir" -xf -

  # APPLY
  # Edits above a drawn line move it, so a line that no longer reads as in
  # the table is looked up by its text, which must then be unique.
  local text
  text=$(sed -n "${line}p" "$dir/$file")
  if [ "$(echo "$text" | sed 's/^[ \t]*//')" != "$old" ]; then
    local found
    found=$(awk -v old="$old" '{ t = $0; sub(/^[ \t]+/, "", t) } t == old { print FNR }' "$dir/$file")
    if [ "$(echo "$found" | grep -c .)" != 1 ]; then
      echo "$id GONE    $file:$line no longer reads as in the table"
      return
    fi
    line=$found
    text=$(sed -n "${line}p" "$dir/$file")
  fi
  local indent=${text%%[! ]*}
  OLD="$old" NEW="$indent$new" LINE=$line perl -i -pe 'if ($. == $ENV{LINE}) { $_ = "$ENV{NEW}\n" }' "$dir/$file"

  local command
  if ! command=$(test_command "$test"); then
    echo "$id ERROR   no test named $test"
    return
  fi
  local binary=${command%% *}
  if ! make -C "$dir" -s "$binary" > "$dir/build.log" 2>&1; then
    echo "$id NOBUILD $file:$line, see $dir/build.log"
    return
  fi
  (cd "$dir" && timeout 900 $command > test.log 2>&1)
  local status=$?
  if [ $status -eq 124 ]; then
    echo "$id TIMEOUT $file:$line $test"
  elif [ $status -ne 0 ]; then
    echo "$id KILLED  $file:$line by $test"
  else
    echo "$id SURVIVED $file:$line $test"
  fi
}
export -f run_one test_command
export root work

ids=" $* "
tail -n +2 "$table" | while IFS=$'\t' read -r id file line class old new test; do
  if [ "$ids" = "  " ] || [[ "$ids" == *" $id "* ]]; then
    printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
  fi
done | xargs -0 -n 6 -P "${MUTANT_JOBS:-2}" bash -c 'run_one "$@"' _ | sort | tee "$work/results.txt"

# SUMMARY
# A mutant that is not killed must be waived with a reason (at most two) or
# listed as a known issue until a test kills it.
killed=$(grep -c ' KILLED ' "$work/results.txt")
total=$(grep -c . "$work/results.txt")
waived=$(tail -n +2 dv/mutants/waived.tsv | cut -f 1 | sort)
known=$(awk '$1 == "mutant" { print $2 }' dv/tests/known_issues.txt | sort)
echo "mutants: $killed of $total killed"
status=0
if [ "$(echo "$waived" | grep -c .)" -gt 2 ]; then
  echo "mutants: more than two waived"
  status=1
fi
for id in $(grep -v ' KILLED ' "$work/results.txt" | awk '{ print $1 }'); do
  if echo "$waived" | grep -qx "$id"; then
    echo "mutants: $id waived, $(awk -F '\t' -v id="$id" '$1 == id { print $2 }' dv/mutants/waived.tsv)"
  elif echo "$known" | grep -qx "$id"; then
    echo "mutants: $id not killed, listed as a known issue"
  else
    echo "mutants: $id not killed, not waived and not listed"
    status=1
  fi
done
exit $status
