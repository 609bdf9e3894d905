#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/../.."

out=${COV_DIR:-build/coverage}
limit=${COV_LIMIT:-90}
filelist=${COV_FILELIST:-rtl/zvj.f}
exclusions=${COV_EXCLUSIONS:-dv/coverage/exclusions.txt}
points=${COV_POINTS:-dv/coverage/cover_points.txt}

# INPUTS
for tool in verilator_coverage python3; do
  command -v "$tool" >/dev/null || { echo "coverage: missing tool $tool"; exit 1; }
done
for file in "$out/runs.txt" "$exclusions" "$points" "$filelist"; do
  [[ -s $file ]] || { echo "coverage: missing or empty $file"; exit 1; }
done

data=()
while read -r name _ file; do
  [[ -s $file ]] || { echo "coverage: run $name left no data ($file)"; exit 1; }
  data+=("$file")
done <"$out/runs.txt"

# MERGE
verilator_coverage --write "$out/merged.dat" "${data[@]}" >"$out/merge.log" 2>&1 \
  || { cat "$out/merge.log"; echo "coverage: merge failed"; exit 1; }
rm -rf "$out/annotated"
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" \
  >>"$out/merge.log" 2>&1 || { echo "coverage: annotation failed"; exit 1; }

# REPORT
python3 - "$out" "$limit" "$filelist" "$exclusions" "$points" <<'EOF' | tee "$out/report.txt"
import collections, os, re, sys

out, limit = sys.argv[1], float(sys.argv[2])
filelist, exclusions, points_file = sys.argv[3:6]
exclusions_name = os.path.basename(exclusions)
points_name = os.path.basename(points_file)
errors = []
branch_kinds = {"if", "elsif", "else", "case"}

def lines_of(spec):
    result = set()
    for part in spec.split(","):
        if "-" in part:
            first, last = part.split("-")
            result.update(range(int(first), int(last) + 1))
        elif part:
            result.add(int(part))
    return result

# RTL files, in file list order
rtl = []
for line in open(filelist):
    line = line.split("#")[0].split("//")[0].strip()
    if line.endswith(".sv"):
        rtl.append(line)
if not rtl:
    errors.append(f"{filelist} names no RTL file")

# Points are summed over instances, so a line is hit when any instance runs it.
points = collections.defaultdict(int)
user = collections.defaultdict(int)
for line in open(f"{out}/merged.dat"):
    if not line.startswith("C '"):
        continue
    key, count = line[3:].rsplit("' ", 1)
    fields = dict(f.split("\002", 1) for f in key.split("\001") if "\002" in f)
    if fields.get("t") == "user":
        user[fields.get("o", "")] += int(count)
    elif fields.get("t") in ("line", "branch") and fields.get("f") in rtl:
        ident = (fields["f"], int(fields["l"]), fields.get("n"), fields["t"], fields.get("o"),
                 fields.get("S", ""))
        points[ident] += int(count)

# EXCLUSIONS: file, line or range, kind (line, branch, all or empty), reason
excluded = []
empty = {}
for number, line in enumerate(open(exclusions), 1):
    text = line.strip()
    if not text or text.startswith("#"):
        continue
    parts = text.split(None, 3)
    match = re.fullmatch(r"(\d+)(?:-(\d+))?", parts[1]) if len(parts) > 1 else None
    if len(parts) < 4 or parts[0] not in rtl or not match \
            or parts[2] not in ("line", "branch", "all", "empty"):
        errors.append(f"{exclusions_name}:{number}: not understood: {text}")
        continue
    if parts[2] == "empty":
        empty[parts[0]] = number
        continue
    first = int(match.group(1))
    last = int(match.group(2) or first)
    excluded.append([parts[0], first, last, parts[2], parts[3], 0, number])

def exclusion(file, line, kind):
    for entry in excluded:
        if entry[0] == file and entry[1] <= line <= entry[2] and entry[3] in (kind, "all"):
            entry[5] += 1
            return True
    return False

# LINE AND BRANCH FIGURES
line_state = collections.defaultdict(dict)
branches = collections.defaultdict(lambda: [0, 0])
missed_branches = collections.defaultdict(list)
for (file, line, _, kind, what, spec), count in sorted(points.items()):
    for source_line in lines_of(spec):
        if exclusion(file, source_line, "line"):
            continue
        hit = line_state[file].get(source_line, True)
        line_state[file][source_line] = hit and count > 0
    if kind == "branch" or what in branch_kinds:
        if exclusion(file, line, "branch"):
            continue
        branches[file][1] += 1
        if count > 0:
            branches[file][0] += 1
        else:
            missed_branches[file].append(f"{line}:{what}")

for entry in excluded:
    if entry[5] == 0:
        errors.append(f"{exclusions_name}:{entry[6]}: matches no coverage point")

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0

def ranges(numbers):
    numbers = sorted(numbers)
    result = []
    for n in numbers:
        if result and n == result[-1][1] + 1:
            result[-1][1] = n
        else:
            result.append([n, n])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in result)

print(f"{'file':28} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}")
line_total = [0, 0]
branch_total = [0, 0]
uncovered = []
for file in rtl:
    state = line_state.get(file, {})
    if not state and file not in empty:
        errors.append(f"{file}: no coverage points in the data")
    if state and file in empty:
        errors.append(f"{exclusions_name}:{empty[file]}: {file} has coverage points")
    hit = sum(state.values())
    b_hit, b_total = branches[file]
    line_total[0] += hit
    line_total[1] += len(state)
    branch_total[0] += b_hit
    branch_total[1] += b_total
    print(f"{file[4:]:28} {hit:6}/{len(state):<6} {percent(hit, len(state)):6.1f} "
          f"{b_hit:6}/{b_total:<6} {percent(b_hit, b_total):6.1f}")
    missed = [n for n, ok in state.items() if not ok]
    if missed or missed_branches[file]:
        uncovered.append(f"{file} lines {ranges(missed) or '-'} branches "
                         f"{' '.join(missed_branches[file]) or '-'}")
line_pct = percent(*line_total)
branch_pct = percent(*branch_total)
print(f"{'total':28} {line_total[0]:6}/{line_total[1]:<6} {line_pct:6.1f} "
      f"{branch_total[0]:6}/{branch_total[1]:<6} {branch_pct:6.1f}")

with open(f"{out}/uncovered.txt", "w") as handle:
    handle.write("\n".join(uncovered) + "\n")
print(f"\nexclusions applied: {len(excluded) + len(empty)}, uncovered lines and branches in {out}/uncovered.txt")

# COVER POINTS
print(f"\n{'cover point':36} {'hits':>10}")
planned = []
for number, line in enumerate(open(points_file), 1):
    text = line.strip()
    if not text or text.startswith("#"):
        continue
    parts = text.split(None, 1)
    if len(parts) < 2 or not parts[0].startswith("cp_"):
        errors.append(f"{points_name}:{number}: not understood: {text}")
        continue
    planned.append(parts[0])
    if parts[0] not in user:
        errors.append(f"cover point {parts[0]} is not in the coverage data")
        print(f"{parts[0]:36} {'missing':>10}")
        continue
    print(f"{parts[0]:36} {user[parts[0]]:>10}")
    if user[parts[0]] == 0:
        errors.append(f"cover point {parts[0]} never hit")
for name in sorted(set(user) - set(planned)):
    if name.startswith("cp_"):
        errors.append(f"cover point {name} is not in {points_name}")

# VERDICT
if line_pct < limit:
    errors.append(f"line coverage {line_pct:.1f} % below {limit:g} %")
if branch_pct < limit:
    errors.append(f"branch coverage {branch_pct:.1f} % below {limit:g} %")
print()
for error in errors:
    print(f"FAIL {error}")
print("coverage FAILED" if errors else "coverage passed")
sys.exit(1 if errors else 0)
EOF
exit "${PIPESTATUS[0]}"
