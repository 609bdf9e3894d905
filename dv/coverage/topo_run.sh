#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/../.."

out=${COV_DIR:-build/coverage_topo}
tests=dv/tests/tests.txt
known=dv/tests/known_issues.txt
jobs=2
run_timeout=${COV_TIMEOUT:-600}

rm -rf "$out/data" "$out/logs"
mkdir -p "$out/data" "$out/logs"
: >"$out/runs.txt"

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

# TESTS
# Seeds follow the line numbering of dv/run_tests.sh, as in run.sh.
index=0
while read -r name binary args; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  index=$((index + 1))
  [[ $binary == zvj_topo_sim || $binary == zvj_topo_sim_small ]] || continue
  # shellcheck disable=SC2086
  launch "$name" "$out/$binary" $args --known-issues "$known" \
    +verilator+rand+reset+2 +verilator+seed+$index
done <"$tests"
wait

# RESULTS
# A run that left no line in the manifest counts as failed, and so does a
# file without a single zvj_topo test.
failed=0
written=$(wc -l <"$out/runs.txt")
if ((launched == 0)); then
  failed=1
  echo "FAIL   no zvj_topo test in $tests"
fi
if ((written != launched)); then
  failed=$((failed + (written > launched ? written - launched : launched - written)))
  echo "FAIL   $launched runs launched, $written results written"
fi
while read -r name status data; do
  reason=$(awk -v test="$name" '$1 == "test" && $2 == test { $1 = ""; $2 = ""; sub(/^ +/, ""); print }' "$known")
  if [[ $status != 0 && -z "$reason" ]]; then
    failed=$((failed + 1))
    echo "FAIL   $name: exit status $status, log $out/logs/$name.log"
  fi
done <"$out/runs.txt"
echo "$written zvj_topo coverage runs, $failed failed"
[[ $failed -eq 0 ]]
