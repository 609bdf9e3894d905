# SUMMARY LINES
/^zvj_sim: expected events [0-9]+, / {
  line = $0
  sub(/^zvj_sim: expected /, "", line)
  count = split(line, fields, ", ")
  for (field = 1; field <= count; ++field) {
    value = fields[field]
    sub(/^.* /, "", value)
    name = fields[field]
    sub(/ [0-9]+$/, "", name)
    gsub(/ /, "_", name)
    seen[name] = value
  }
}
/^zvj_sim: expected [0-9]+ events with jets/ { seen["objects"] = $3 }
/^zvj_sim: readout: [0-9]+ records/ { seen["records"] = $3 }
/^zvj_sim: readout: o_busy rose [0-9]+ times/ { seen["busy_rises"] = $5 }
/^zvj_sim: isolation (e\/gamma|tau): [0-9]+ isolated, [0-9]+ not isolated, [0-9]+ at the table entry, [0-9]+ one above it, [0-9]+ of ET 256/ {
  kind = $3 == "tau:" ? "tau" : "eg"
  seen[kind "_isolated"] = $4
  seen[kind "_not_isolated"] = $6
  seen[kind "_at_entry"] = $9
  seen[kind "_above_entry"] = $14
  seen[kind "_high_et"] = $18
}
/^zvj_sim: [0-9]+ events passed, 0 failed$/ { seen["passed"] = $2 }

# LOWER BOUNDS
END {
  bad = 0
  count = split(least, bounds, " ")
  if (count == 0) {
    printf "gatesim-compare: %s: no quantities to check\n", test
    exit 1
  }
  for (bound = 1; bound <= count; ++bound) {
    if (split(bounds[bound], pair, "=") != 2 || pair[2] !~ /^[0-9]+$/) {
      printf "gatesim-compare: %s: cannot read bound '%s'\n", test, bounds[bound]
      bad = 1
      continue
    }
    if (!(pair[1] in seen)) {
      printf "gatesim-compare: %s: no %s in the log\n", test, pair[1]
      bad = 1
    } else if (seen[pair[1]] + 0 < pair[2] + 0) {
      printf "gatesim-compare: %s: %s %d, at least %d required\n", test, pair[1], seen[pair[1]], pair[2]
      bad = 1
    }
  }
  exit bad
}
