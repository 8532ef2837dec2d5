# =============================================================================
# table.awk : per-unit coverage table and cover-point list
# =============================================================================

# Known misses
FILENAME ~ /known_misses/ {
  if ($0 ~ /^[ \t]*(#|$)/) next
  split($0, field, "|")
  name = field[1]
  gsub(/[ \t]/, "", name)
  reason = substr($0, index($0, "|") + 1)
  sub(/^[ \t]+/, "", reason)
  known[name] = reason
  next
}

# lcov records, one per source file. The branch file also counts the lines of
# its points, so lines are taken from the line file alone.
/^SF:/ { source = substr($0, 4); sub(/.*\//, "", source); next }
FILENAME ~ /line\.info$/ && /^LF:/ { lines_found[source] = substr($0, 4); next }
FILENAME ~ /line\.info$/ && /^LH:/ { lines_hit[source] = substr($0, 4); next }
FILENAME ~ /branch\.info$/ && /^BRF:/ { branches_found[source] = substr($0, 5); next }
FILENAME ~ /branch\.info$/ && /^BRH:/ { branches_hit[source] = substr($0, 5); next }

# Annotated cover points. A point whose condition spans several lines has its
# count on the line where the condition starts, so the name waits for it.
/QLD_COVER\(cp_/ {
  pending = $0
  sub(/.*QLD_COVER\(/, "", pending)
  sub(/[ ,].*/, "", pending)
  points[++point_count] = pending
  hits[pending] = 0
}
pending != "" && /^[ %~+]*[0-9][0-9][0-9][0-9][0-9][0-9]+ / {
  count = $1
  gsub(/[^0-9]/, "", count)
  hits[pending] = count + 0
  pending = ""
}

function percent(hit, found) {
  return found == 0 ? 100.0 : 100.0 * hit / found
}

END {
  failed = 0
  unit_count = split(units, unit_list, " ")

  # Units
  printf "%-20s %8s %13s %8s %13s  %s\n", "unit", "lines", "", "branches", "", "status"
  for (i = 1; i <= unit_count; i++) {
    unit = unit_list[i]
    sub(/.*\//, "", unit)
    if (!(unit in lines_found)) {
      printf "%-20s no coverage data\n", unit
      failed = 1
      continue
    }
    if (!(unit in branches_found)) {
      branches_found[unit] = 0
      branches_hit[unit] = 0
    }
    line_rate = percent(lines_hit[unit], lines_found[unit])
    branch_rate = percent(branches_hit[unit], branches_found[unit])
    if (line_rate >= target && branch_rate >= target) {
      status = "met"
    } else if (unit in known) {
      status = "missed, listed: " known[unit]
    } else {
      status = "MISSED"
      failed = 1
    }
    printf "%-20s %7.1f%% %13s %7.1f%% %13s  %s\n", unit, line_rate,
           "(" lines_hit[unit] "/" lines_found[unit] ")", branch_rate,
           "(" branches_hit[unit] "/" branches_found[unit] ")", status
  }

  # Cover points
  printf "\n%-28s %10s  %s\n", "cover point", "hits", "status"
  if (point_count == 0) {
    print "no cover points found"
    failed = 1
  }
  for (i = 1; i <= point_count; i++) {
    name = points[i]
    if (hits[name] > 0) {
      status = "hit"
    } else if (name in known) {
      status = "not hit, listed: " known[name]
    } else {
      status = "NOT HIT"
      failed = 1
    }
    printf "%-28s %10d  %s\n", name, hits[name], status
  }

  print ""
  print failed ? "coverage: target missed" : "coverage: target met"
  exit failed
}
