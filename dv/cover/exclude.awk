# =============================================================================
# exclude.awk : drops the excluded code points from a coverage data file
# =============================================================================

# Exclusions: file | first-last line | text of the first line | reason
FILENAME ~ /exclude/ {
  if ($0 ~ /^[ \t]*(#|$)/) next
  field_count = split($0, field, "|")
  for (i = 1; i <= field_count; i++) gsub(/^[ \t]+|[ \t]+$/, "", field[i])
  split(field[2], range, "-")
  entry_count++
  entry_file[entry_count] = field[1]
  entry_first[entry_count] = range[1] + 0
  entry_last[entry_count] = (range[2] == "" ? range[1] : range[2]) + 0

  # The first line must still hold the text, so a moved line is never excluded
  line_number = 0
  found = 0
  while ((getline source_line < field[1]) > 0) {
    if (++line_number == entry_first[entry_count]) {
      found = index(source_line, field[3]) > 0
      break
    }
  }
  close(field[1])
  if (!found) {
    printf "error: exclusion %s:%s no longer starts with \"%s\"\n", field[1], field[2], field[3] > "/dev/stderr"
    stale = 1
  }
  next
}

# Coverage points, keyed by file (f) and line (l)
/^C '/ {
  point_file = $0
  sub(/.*\001f\002/, "", point_file)
  sub(/\001.*/, "", point_file)
  point_line = $0
  sub(/.*\001l\002/, "", point_line)
  sub(/\001.*/, "", point_line)
  for (i = 1; i <= entry_count; i++) {
    if (point_file == entry_file[i] && point_line + 0 >= entry_first[i] && point_line + 0 <= entry_last[i]) {
      dropped[i]++
      next
    }
  }
}

{ print }

END {
  for (i = 1; i <= entry_count; i++) {
    if (dropped[i] == 0) {
      printf "error: exclusion %s:%d-%d holds no code point\n", entry_file[i], entry_first[i],
             entry_last[i] > "/dev/stderr"
      stale = 1
    }
  }
  exit stale
}
