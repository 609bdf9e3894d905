#!/usr/bin/env bash
# usage: run_tests.sh [PATTERN], with TEST_JOBS tests at a time (2 by default)
# and only the tests of the harness builds in TEST_BINARIES when it is set
set -u
cd "$(dirname "$0")/.."

tests=dv/tests/tests.txt
known=dv/tests/known_issues.txt
logs=build/tests
pattern=${1:-.}
jobs=${TEST_JOBS:-2}
[[ "$jobs" =~ ^[1-9][0-9]*$ ]] || { echo "run_tests: TEST_JOBS must be a positive number"; exit 1; }
mkdir -p "$logs"

# One run at a time per checkout, because the result files are shared.
exec 9>"$logs/.lock"
flock -n 9 || { echo "run_tests: another run uses $logs"; exit 1; }
rm -f "$logs"/*.result

# ONE TEST
# Prints its line and leaves PASS, KNOWN or FAIL in its result file.
run_one() {
  local index=$1 name=$2 binary=$3
  shift 3
  local reason log status summary outcome line
  reason=$(awk -v test="$name" '$1 == "test" && $2 == test { $1 = ""; $2 = ""; sub(/^ +/, ""); print }' "$known")
  log="$logs/$name.log"

  # Each test gets its line number as Verilator seed, to start from its own random state.
  timeout 3600 "build/$binary" "$@" --known-issues "$known" \
    +verilator+rand+reset+2 +verilator+seed+$index >"$log" 2>&1 </dev/null
  status=$?
  summary=$(grep -hE "events passed|failures$" "$log" | sed -E 's/^zvj(_topo)?_sim: //' | paste -sd ';' | sed 's/;/, /g')
  [[ -n "$summary" ]] || summary="exit status $status, see $log"

  if [[ $status -eq 0 ]]; then
    outcome=PASS
    if [[ -n "$reason" ]]; then
      line="FIXED  $name: $summary (listed as known: $reason)"
    else
      line="PASS   $name: $summary"
    fi
  elif [[ -n "$reason" ]]; then
    outcome=KNOWN
    line="KNOWN  $name: $summary ($reason)"
  else
    outcome=FAIL
    line="FAIL   $name: $summary, log $log"
  fi
  echo "$outcome" >"$logs/$name.result"
  echo "$line"
}

# ALL TESTS
index=0
names=()
while read -r name binary args; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  index=$((index + 1))
  [[ "$name" =~ $pattern ]] || continue
  [[ -z "${TEST_BINARIES:-}" || " $TEST_BINARIES " == *" $binary "* ]] || continue
  names+=("$name")
  while (($(jobs -rp | wc -l) >= jobs)); do wait -n; done
  # shellcheck disable=SC2086
  run_one "$index" "$name" "$binary" $args &
done <"$tests"
wait

# SUMMARY
# A test without a result file never finished, and counts as failed.
[[ ${#names[@]} -gt 0 ]] || { echo "run_tests: no test matches"; exit 1; }
passed=0
failed=0
for name in "${names[@]}"; do
  case $(cat "$logs/$name.result" 2>/dev/null) in
    PASS) passed=$((passed + 1)) ;;
    KNOWN) ;;
    *) failed=$((failed + 1)) ;;
  esac
done
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
