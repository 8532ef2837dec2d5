# =============================================================================
# check_misses.awk : missed target lines against their listed figures
# =============================================================================

function trim(text) {
  gsub(/^[ \t]+|[ \t]+$/, "", text)
  return text
}

function number(text) {
  gsub(/[^0-9.]/, "", text)
  return text + 0
}

# Bounds of this test, from the list given first
FNR == NR {
  if ($0 ~ /^[ \t]*(#|$)/) next
  if (trim($1) != test) next
  bound[trim($2)]  = trim($3)
  reason[trim($2)] = trim($4)
  next
}

/^qld_sim: FAIL with [0-9]+ targets missed/ {
  counted = number($0)
}

/^target .*, missed$/ {
  missed++
  measure = $0
  sub(/^target /, "", measure)
  sub(/\(.*/, "", measure)

  # A figure in cycles is taken as a percentage of its target
  if (!match($0, /: measured (worst )?[0-9.]+(%| cycles)/)) {
    printf "MISSED %s: target line not understood: %s\n", measure, $0
    bad = 1
    next
  }
  figure = substr($0, RSTART, RLENGTH)
  in_cycles = figure ~ /cycles$/
  figure = number(figure)
  if (!match($0, /, target [0-9.]+%?, missed$/)) {
    printf "MISSED %s: target line not understood: %s\n", measure, $0
    bad = 1
    next
  }
  goal = number(substr($0, RSTART, RLENGTH))
  if (in_cycles) {
    if (goal <= 0) {
      printf "MISSED %s: target line not understood: %s\n", measure, $0
      bad = 1
      next
    }
    figure = 100 * figure / goal
    goal = 100
  }

  if (!(measure in bound)) {
    printf "MISSED %s: %.1f%%, not listed for %s\n", measure, figure, test
    bad = 1
  } else if (bound[measure] !~ /^[0-9]+(\.[0-9]+)?$/) {
    printf "MISSED %s: %.1f%%, listed figure '%s' is not a number\n", measure, figure, bound[measure]
    bad = 1
  } else if (figure >= goal ? figure > bound[measure] + 0 : figure < bound[measure] + 0) {
    printf "MISSED %s: %.1f%%, beyond the listed %s%%\n", measure, figure, bound[measure]
    bad = 1
  } else {
    printf "KNOWN  %s: %.1f%%, listed %s%%: %s\n", measure, figure, bound[measure], reason[measure]
  }
}

END {
  if (missed == 0) {
    print "MISSED no target line says which target was missed"
    bad = 1
  } else if (counted != missed) {
    printf "MISSED the harness counted %d missed targets and printed %d target lines\n", counted, missed
    bad = 1
  }
  exit bad
}
