#!/usr/bin/env bash
set -uo pipefail

dir=${1:-build/gatesim}
reset_cycles=${2:-8}
tests=${3:-gatesim_stimulus_small}

# NETLIST
failed=0
passed=0
if [ -s "$dir/cells" ]; then
  cat "$dir/cells"
else
  echo "no cell count in $dir/cells"
  failed=$((failed + 1))
fi

# STEP TIMES AND RESULTS
# A step that has not run in this build is listed and fails, never left
# out. A run passes only on exit status 0 with the closing line of a pass
# in its log.
printf "%-28s %12s %12s  %s\n" step elapsed "peak memory" result
steps=(synth:synthesis: verilate:"Verilator build":)
for test in $tests; do
  steps+=("$test:$test:_sim: [1-9][0-9]* events passed, 0 failed$")
done
steps+=(iverilog:"Icarus compile":)
for cycles in $reset_cycles; do
  steps+=("reset_$cycles:Icarus run, reset $cycles:_gate_reset_tb: PASS,")
done
for step in "${steps[@]}"; do
  file=${step%%:*}
  rest=${step#*:}
  name=${rest%%:*}
  pass=${rest#*:}
  result=pass
  if [ ! -f "$dir/$file.time" ]; then
    printf "%-28s %12s %12s  %s\n" "$name" - - "FAIL, not run"
    failed=$((failed + 1))
    continue
  fi
  elapsed=$(sed -n 's/.*Elapsed (wall clock) time (h:mm:ss or m:ss): //p' "$dir/$file.time")
  rss=$(sed -n 's/.*Maximum resident set size (kbytes): //p' "$dir/$file.time")
  status=$(sed -n 's/.*Exit status: //p' "$dir/$file.time")
  signal=$(sed -n 's/.*Command terminated by signal //p' "$dir/$file.time")
  if [ -z "$elapsed" ] || [ -z "$rss" ] || [ -z "$status" ]; then
    result="FAIL, no figures"
  elif [ -n "$signal" ]; then
    result="FAIL, signal $signal"
  elif [ "$status" != 0 ]; then
    result="FAIL, exit status $status"
  elif [ -n "$pass" ] && [ ! -f "$dir/$file.log" ]; then
    result="FAIL, no log"
  elif [ -n "$pass" ] && ! grep -qE "$pass" "$dir/$file.log"; then
    result="FAIL, no pass line in $dir/$file.log"
  fi
  if [ "$result" = pass ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  memory=-
  [ -n "$rss" ] && memory=$(awk -v kb="$rss" 'BEGIN { printf "%.2f GiB", kb / 1048576 }')
  printf "%-28s %12s %12s  %s\n" "$name" "${elapsed:--}" "$memory" "$result"
done

echo "gatesim report: $passed passed, $failed failed"
[ "$failed" = 0 ]
