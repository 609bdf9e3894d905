#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/.."

tests=dv/tests/tests.txt
known=dv/tests/known_issues.txt
logs=build/tests
pattern=${1:-.}
mkdir -p "$logs"

passed=0
failed=0
index=0

while read -r name binary args; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  index=$((index + 1))
  [[ "$name" =~ $pattern ]] || continue

  reason=$(awk -v test="$name" '$1 == "test" && $2 == test { $1 = ""; $2 = ""; sub(/^ +/, ""); print }' "$known")
  log="$logs/$name.log"

  # Each test gets its line number as Verilator seed, to start from its own random state.
  # shellcheck disable=SC2086
  timeout 3600 "build/$binary" $args --known-issues "$known" \
    +verilator+rand+reset+2 +verilator+seed+$index >"$log" 2>&1 </dev/null
  status=$?
  summary=$(grep -hE "events passed|failures$" "$log" | sed 's/^zvj_sim: //' | paste -sd ';' | sed 's/;/, /g')
  [[ -n "$summary" ]] || summary="exit status $status, see $log"

  if [[ $status -eq 0 ]]; then
    passed=$((passed + 1))
    if [[ -n "$reason" ]]; then
      echo "FIXED  $name: $summary (listed as known: $reason)"
    else
      echo "PASS   $name: $summary"
    fi
  elif [[ -n "$reason" ]]; then
    echo "KNOWN  $name: $summary ($reason)"
  else
    failed=$((failed + 1))
    echo "FAIL   $name: $summary, log $log"
  fi
done <"$tests"

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
