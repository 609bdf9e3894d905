#!/usr/bin/env bash
set -uo pipefail

dir=${1:-build/gatesim}
reset_cycles=${2:-8}
tests=${3:-gatesim_stimulus_small}

# STEP TIMES
# A step that has not run in this build is listed as such, never left out.
printf "%-28s %12s %12s\n" step elapsed "peak memory"
steps=(synth:synthesis verilate:"Verilator build")
for test in $tests; do
  steps+=("$test:$test")
done
steps+=(iverilog:"Icarus compile")
for cycles in $reset_cycles; do
  steps+=("reset_$cycles:Icarus run, reset $cycles")
done
for step in "${steps[@]}"; do
  file=$dir/${step%%:*}.time
  name=${step#*:}
  if [ ! -f "$file" ]; then
    printf "%-28s %12s\n" "$name" "not run"
    continue
  fi
  elapsed=$(sed -n 's/.*Elapsed (wall clock) time (h:mm:ss or m:ss): //p' "$file")
  rss=$(sed -n 's/.*Maximum resident set size (kbytes): //p' "$file")
  status=$(sed -n 's/.*Exit status: //p' "$file")
  if [ -z "$elapsed" ] || [ -z "$rss" ]; then
    printf "%-28s %12s\n" "$name" "no figures"
    continue
  fi
  printf "%-28s %12s %8.2f GiB" "$name" "$elapsed" "$(awk -v kb="$rss" 'BEGIN { print kb / 1048576 }')"
  [ -n "$status" ] && [ "$status" != 0 ] && printf "  exit status %s" "$status"
  printf "\n"
done
