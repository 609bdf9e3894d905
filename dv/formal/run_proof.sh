#!/usr/bin/env bash
# Usage: run_proof.sh JOB TASK BUILD_DIR TIMEOUT_SECONDS
set -u

job=$1
task=$2
build=$(realpath -m "$3")
limit=$4
here=$(cd "$(dirname "$0")" && pwd)
dir=$build/${job}_${task}
log=$dir.log
name=$job.$task

mkdir -p "$build"
start=$(date +%s)

# RUN
# sby now and then fails to open its status database when two tasks start
# together, so a run that died before any engine started is tried once more.
for attempt in 1 2; do
  (cd "$here" && TMPDIR=/tmp timeout "$limit" sby -f -d "$dir" "$job.sby" "$task") >"$log" 2>&1
  rc=$?
  if [ "$attempt" = 1 ] && grep -q "disk I/O error" "$log" && ! grep -q "engine_0:" "$log"; then
    sleep 2
    continue
  fi
  break
done
elapsed=$(($(date +%s) - start))

# RESULT
result=ERROR
if [ "$rc" = 124 ]; then
  result=TIMEOUT
elif [ -f "$dir/status" ]; then
  case $(awk 'NR == 1 {print $1}' "$dir/status") in
    PASS) result=PASS ;;
    FAIL) result=FAIL ;;
    UNKNOWN) result=UNDECIDED ;;
    *) result=ERROR ;;
  esac
fi

# DEPTH
mode=$(awk '$1 == "mode" {print $2}' "$dir/config.sby" 2>/dev/null)
depth=$(awk '$1 == "depth" {print $2}' "$dir/config.sby" 2>/dev/null)
case $mode in
  prove)
    engine=$(awk '/^\[engines\]/ {on = 1; next} /^\[/ {on = 0} on && NF {print $1, $2; exit}' \
      "$dir/config.sby" 2>/dev/null)
    if [ "$engine" = "abc pdr" ]; then bound="unbounded, pdr"; else bound="unbounded, k ${depth:-20}"; fi
    ;;
  cover) bound="cover to depth ${depth:-20}" ;;
  bmc) bound="depth ${depth:-20}" ;;
  *) bound="mode ${mode:-unknown}" ;;
esac

# A proof of a model without a single check would pass, so it is an error.
if [ "$mode" = cover ]; then
  checks=$(cat "$dir"/model/design*.smt2 2>/dev/null | grep -c "yosys-smt2-cover")
else
  checks=$(cat "$dir"/model/design*.smt2 2>/dev/null | grep -c "yosys-smt2-assert")
  if [ "$checks" = 0 ] && [ -f "$dir/model/design_aiger.ywa" ]; then
    checks=$(python3 -c 'import json, sys; print(len(json.load(open(sys.argv[1]))["asserts"]))' \
      "$dir/model/design_aiger.ywa")
  fi
fi
if [ "$result" = PASS ] && [ "${checks:-0}" = 0 ]; then
  result=ERROR
fi

line=$(printf "%-20s %-9s %-20s %3s checks %5d s" "$name" "$result" "$bound" "${checks:-0}" "$elapsed")
echo "$line" | tee "$build/$name.result"
[ "$result" = PASS ]
