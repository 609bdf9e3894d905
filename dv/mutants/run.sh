#!/usr/bin/env bash
# Applies each mutant of mutants.tsv to its own copy of the tree and runs the
# test named in its row. A mutant is killed when that test fails; a build
# error or a wall-clock time-out is reported and is never a kill. A row with
# a script in equiv/ is judged by that equivalence proof alone.
# usage: run.sh [ID...], every row by default
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
work=build/mutants
mkdir -p "$work"
# Builds at -O0. Every model file compiles on its own, so the shared cache
# holds every file a change leaves alone.
settings="SIM_OPT=-O0 UNIT_OPT=-O0 TOPO_OPT=-O0"
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=$root/build/ccache CCACHE_BASEDIR=$root/build
fi

# TEST COMMANDS
# Unit testbenches run their directed list; top-level tests run their line of
# dv/tests/tests.txt on the 16 x 24 build unless the line names another, and
# end at their first failure.
test_command() {
  case $1 in
    jet_tb | sort_tb | cordic_tb | readout_tb | sums_tb)
      echo "build/$1/$1_small +verilator+rand+reset+2 +seed=1 +test=directed +events=60"
      ;;
    topo_pair_tb)
      echo "build/topo_pair_tb --seed 1 --random 200000"
      ;;
    topo_sched_tb | topo_sched_tb_reduced)
      local size=full
      [ "$1" = topo_sched_tb ] || size=reduced
      echo "build/topo_sched_tb/$size/sched_tb +verilator+rand+reset+2 +seed=1 +events=60"
      ;;
    *)
      local line
      line=$(awk -v test="$1" '$1 == test { $1 = ""; print }' dv/tests/tests.txt)
      [ -n "$line" ] || return 1
      set -- $line
      local binary=$1
      shift
      echo "build/$binary $* --known-issues dv/tests/known_issues.txt --stop-at-failure +verilator+rand+reset+2"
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
  local start=$SECONDS

  # EQUIVALENCE PROOF
  # A script of equiv/ reads the design as gold/rtl from its label gold: and
  # the mutant as rtl from its label gate:. Yosys matches the two netlists and
  # proves every matched signal equal by induction. A script may end in its
  # own label equiv: with other equivalence steps, for example to leave a
  # register unmatched or to look more cycles back. eqy is not used: its sat
  # strategy proved a write flag stuck at 1 equal to the design, and its sby
  # strategy cuts the reset term of write_en away from the flag it gates.
  # An .sby file of equiv/ is a miter proof that reads gold/rtl and rtl from
  # the copy. Each of its tasks must end in PASS with at least one assertion,
  # or one cover in a cover task, and every proof of the row must pass.
  local proofs
  proofs=$(ls dv/mutants/equiv/"$id".ys dv/mutants/equiv/"$id"_*.ys \
    dv/mutants/equiv/"$id".sby dv/mutants/equiv/"$id"_*.sby 2>/dev/null)
  if [ -n "$proofs" ]; then
    ln -s "$root" "$dir/gold"
    local proof name steps gate_end tasks task select status kind checks
    for proof in $proofs; do
      if [[ "$proof" == *.sby ]]; then
        name=$(basename "$proof" .sby)
        tasks=$(awk '/^\[tasks\]/ { on = 1; next } /^\[/ { on = 0 } on && NF { print $1 }' "$proof")
        [ -n "$tasks" ] || tasks=all
        for task in $tasks; do
          select=$task
          [ "$task" != all ] || select=
          (cd "$dir" && timeout 1800 sby -f -d "sby_${name}_$task" "$proof" $select > "sby_${name}_$task.log" 2>&1)
          status=$(awk 'NR == 1 { print $1 }' "$dir/sby_${name}_$task/status" 2>/dev/null)
          kind=assert
          grep -q '^mode cover' "$dir/sby_${name}_$task/config.sby" 2>/dev/null && kind=cover
          checks=$(cat "$dir/sby_${name}_$task"/model/design*.smt2 2>/dev/null | grep -c "yosys-smt2-$kind")
          if [ "$status" != PASS ] || [ "$checks" = 0 ]; then
            echo "$id NOTEQUIV $file:$line, $name $task ${status:-ERROR} with $checks ${kind}s, see $dir/sby_${name}_$task.log ($((SECONDS - start)) s)"
            return
          fi
        done
        continue
      fi
      name=$(basename "$proof" .ys)
      steps="async2sync; dffunmap; equiv_make gold gate equiv; hierarchy -top equiv
          equiv_simple -seq 2; equiv_induct -seq 2; equiv_status -assert"
      gate_end=
      if grep -q '^equiv:' "$proof"; then
        steps="script $root/$proof equiv:"
        gate_end=equiv
      fi
      if ! (cd "$dir" && timeout 900 yosys -q -l "equiv_$name.log" -p "
          script $root/$proof gold:gate; flatten; rename -top gold; design -stash gold
          script $root/$proof gate:$gate_end; flatten; rename -top gate; design -copy-from gold -as gold gold
          $steps" > /dev/null 2>&1); then
        echo "$id NOTEQUIV $file:$line, $name failed, see $dir/equiv_$name.log ($((SECONDS - start)) s)"
        return
      fi
    done
    echo "$id EQUIVALENT $file:$line by equivalence proof ($((SECONDS - start)) s)"
    return
  fi

  # BUILD AND TEST
  # Top-level builds compile the harness without optimisation, because the
  # compile takes most of a mutant's time and the tests run for seconds.
  local command
  if ! command=$(test_command "$test"); then
    echo "$id ERROR   no test named $test"
    return
  fi
  local binary=${command%% *}

  # Verilator builds some illegal selects by dropping them, so the mutant
  # must first elaborate in slang at both sizes of its block.
  local list=rtl/zvj.f top=zvj_top small="-DZVJ_N_ETA=16 -DZVJ_N_PHI=24"
  if [[ "$(basename "$file")" == zvj_topo* ]]; then
    list=rtl/zvj_topo.f top=zvj_topo small="-G N_JETS=4 -G N_EGS=2 -G N_TAUS=2 -G N_ALGO=4 -G N_ETA=32"
  fi
  if ! (cd "$dir" && slang --quiet -f $list --top $top && slang --quiet $small -f $list --top $top) \
      > "$dir/build.log" 2>&1; then
    echo "$id NOBUILD $file:$line, slang, see $dir/build.log"
    return
  fi
  if ! make -C "$dir" -s "$binary" $settings >> "$dir/build.log" 2>&1; then
    echo "$id NOBUILD $file:$line, see $dir/build.log"
    return
  fi
  local built=$SECONDS
  (cd "$dir" && timeout 900 $command > test.log 2>&1)
  local status=$?
  local times="(build $((built - start)) s, test $((SECONDS - built)) s)"
  rm -rf "$dir/build"
  # A testbench ends with status 1 on a failure it counted. Any other status
  # is a crash or a setup error and is no kill.
  case $status in
    0) echo "$id SURVIVED $file:$line $test $times" ;;
    1) echo "$id KILLED  $file:$line by $test $times" ;;
    124) echo "$id TIMEOUT $file:$line $test $times" ;;
    *) echo "$id ERROR   $file:$line $test exit status $status, see $dir/test.log $times" ;;
  esac
}
export -f run_one test_command
export root work settings

# ROWS
# Rows with a proof start first, because the longest proofs outlast many
# builds.
if [ $# -gt 0 ]; then
  ids=$*
  set_name="rows $*"
else
  ids=$(tail -n +2 "$table" | cut -f 1)
  set_name="all $(echo "$ids" | wc -l) rows"
fi
ids=" $(echo $ids) "
proved=" $(ls dv/mutants/equiv | sed -n 's/^\(m[0-9]*\)[._].*/\1/p' | sort -u | tr '\n' ' ') "

begin=$SECONDS

# WARM CACHE
# One build of the unchanged tree fills the compiler cache, so the first
# rows do not each compile the whole model at once. It uses the paths of a
# row's copy, which the cache sees relative to build/.
tests=$(tail -n +2 "$table" | while IFS=$'\t' read -r id file line class old new test; do
  [[ "$ids" == *" $id "* && "$proved" != *" $id "* ]] && test_command "$test" > /dev/null && echo "$test"
done | sort -u)
binaries=$(for test in $tests; do command=$(test_command "$test") && echo "${command%% *}"; done | sort -u)
if [ -n "$binaries" ]; then
  base=$work/base
  rm -rf "$base"
  mkdir -p "$base"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$base" -xf -
  if ! make -C "$base" -s -j "${MUTANT_JOBS:-2}" $binaries $settings > "$work/base.log" 2>&1; then
    echo "mutants: the unchanged tree does not build, see $work/base.log"
    exit 1
  fi

  # Every test that judges a row must pass on the unchanged tree, or its
  # kills would prove nothing.
  failing=$(for test in $tests; do echo "$test"; done | xargs -P "${MUTANT_JOBS:-2}" -I {} bash -c '
    cd "$0" && timeout 900 $(test_command {}) > "$1/base_{}.log" 2>&1 || echo {}' "$base" "$root/$work")
  if [ -n "$failing" ]; then
    echo "mutants: $(echo $failing) fail on the unchanged tree, see $work/base_*.log"
    exit 1
  fi
  rm -rf "$base"
  echo "mutants: unchanged tree built and its $(echo $tests | wc -w) tests passed in $((SECONDS - begin)) s"
fi

for pass in proof test; do
  tail -n +2 "$table" | while IFS=$'\t' read -r id file line class old new test; do
    [[ "$ids" == *" $id "* ]] || continue
    if [[ "$proved" == *" $id "* ]]; then kind=proof; else kind=test; fi
    [ "$kind" = "$pass" ] || continue
    printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
  done
done | xargs -0 -n 6 -P "${MUTANT_JOBS:-2}" bash -c 'run_one "$@"' _ | sort | tee "$work/results.txt"

# SUMMARY
# A mutant that is neither killed nor proved equivalent must be waived with a
# reason (at most two) or listed as a known issue until a test kills it.
total=$(grep -c . "$work/results.txt")
killed=$(grep -c ' KILLED ' "$work/results.txt")
equivalent=$(grep -c ' EQUIVALENT ' "$work/results.txt")
waived_rows=$(tail -n +2 dv/mutants/waived.tsv | cut -f 1 | sort)
known_rows=$(awk '$1 == "mutant" { print $2 }' dv/tests/known_issues.txt | sort)
status=0
waived=0
known=0
open=0
# A waiver or a known issue covers a row that survives or does not build,
# never one whose line is gone, whose proof failed, or whose test crashed or
# ran out of time.
for id in $(grep -v -e ' KILLED ' -e ' EQUIVALENT ' "$work/results.txt" | awk '{ print $1 }'); do
  outcome=$(awk -v id="$id" '$1 == id { print $2 }' "$work/results.txt")
  if [ "$outcome" != SURVIVED ] && [ "$outcome" != NOBUILD ]; then
    open=$((open + 1))
    echo "mutants: $id $outcome"
    status=1
  elif echo "$waived_rows" | grep -qx "$id"; then
    waived=$((waived + 1))
    echo "mutants: $id waived, $(awk -F '\t' -v id="$id" '$1 == id { print $2 }' dv/mutants/waived.tsv)"
  elif echo "$known_rows" | grep -qx "$id"; then
    known=$((known + 1))
    echo "mutants: $id not killed, listed as a known issue"
  else
    open=$((open + 1))
    echo "mutants: $id not killed, not waived and not listed"
    status=1
  fi
done
echo "mutants ($set_name): $total run, $killed killed, $equivalent proved equivalent, $waived waived, $known known issues, $open open, $((SECONDS - begin)) s with MUTANT_JOBS=${MUTANT_JOBS:-2}"
if [ "$total" -ne "$(echo $ids | wc -w)" ]; then
  echo "mutants: $total results for $(echo $ids | wc -w) rows asked for"
  status=1
fi
if [ "$(echo "$waived_rows" | grep -c .)" -gt 2 ]; then
  echo "mutants: more than two waived"
  status=1
fi
exit $status
