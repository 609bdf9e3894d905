#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/../.."

# usage: run.sh [GRID...], with the grids small and full of zvj (small by
# default) or topo, the topo lines at both sizes of zvj_topo
grids=${*:-small}
out=${COV_DIR:-build/coverage}
tests=dv/tests/tests.txt
known=dv/tests/known_issues.txt
unit_seeds=${COV_UNIT_SEEDS:-1 2}
unit_events=${COV_UNIT_EVENTS:-300}
jobs=2
run_timeout=${COV_TIMEOUT:-1200}

rm -rf "$out/data" "$out/logs"
mkdir -p "$out/data" "$out/logs"
: >"$out/runs.txt"
: >"$out/skipped.txt"

# Each run appends one line to the manifest: name, exit status, data file.
run() {
  local name=$1
  shift
  timeout "$run_timeout" "$@" +verilator+coverage+file+$out/data/$name.dat \
    >"$out/logs/$name.log" 2>&1 </dev/null
  echo "$name $? $out/data/$name.dat" >>"$out/runs.txt"
}

launched=0
launch() {
  launched=$((launched + 1))
  while (($(jobs -rp | wc -l) >= jobs)); do wait -n; done
  run "$@" &
}

# TOP-LEVEL TESTS
# Seeds follow the line numbering of dv/run_tests.sh so that a test sees the
# same random state here as in the regression.
index=0
while read -r name binary args; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  index=$((index + 1))
  case $binary in
    zvj_sim_small) grid=small ;;
    zvj_sim) grid=full ;;
    zvj_topo_sim | zvj_topo_sim_small) grid=topo ;;
    *)
      echo "unknown binary $binary for $name"
      echo "$name 127 -" >>"$out/runs.txt"
      launched=$((launched + 1))
      continue
      ;;
  esac
  if [[ " $grids " != *" $grid "* ]]; then
    echo "$name skipped $grid" >>"$out/skipped.txt"
    continue
  fi
  # shellcheck disable=SC2086
  launch "$name" "$out/$binary" $args --known-issues "$known" \
    +verilator+rand+reset+2 +verilator+seed+$index
done <"$tests"

# UNIT TESTBENCHES
# They belong to zvj, so a zvj_topo measurement runs without them.
if [[ " $grids " == *" small "* || " $grids " == *" full "* ]]; then
  for unit in jet sort cordic readout; do
    for test in directed random; do
      for seed in $unit_seeds; do
        launch "unit_${unit}_${test}_$seed" "$out/${unit}_tb_small" \
          +verilator+rand+reset+2 +verilator+seed+$seed +seed=$seed +test=$test +events=$unit_events
      done
    done
  done
fi
wait

# RESULTS
# A run that left no line in the manifest counts as failed, and so does a
# measurement without a single run.
failed=0
written=$(wc -l <"$out/runs.txt")
if ((launched == 0)); then
  failed=1
  echo "FAIL   no run for the grids $grids"
fi
if ((written != launched)); then
  failed=$((written > launched ? written - launched : launched - written))
  echo "FAIL   $launched runs launched, $written results written"
fi
while read -r name status data; do
  reason=$(awk -v test="$name" '$1 == "test" && $2 == test { $1 = ""; $2 = ""; sub(/^ +/, ""); print }' "$known")
  if [[ $status != 0 && -z "$reason" ]]; then
    failed=$((failed + 1))
    echo "FAIL   $name: exit status $status, log $out/logs/$name.log"
  fi
done <"$out/runs.txt"
echo "$(wc -l <"$out/runs.txt") coverage runs, $failed failed"
[[ $failed -eq 0 ]]
