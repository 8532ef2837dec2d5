#!/usr/bin/env bash
# =============================================================================
# run_target.sh : runs one target scenario against the known misses
# =============================================================================
set -u -o pipefail
cd "$(dirname "$0")/.."

name=$1
shift
known_file=dv/tests/known_misses.txt
log_dir=${OBJ:-obj}/target_logs
log=$log_dir/$name.log
mkdir -p "$log_dir"

"$@" | tee "$log"
status=$?

# Exit status 2 means that targets were missed and every other check passed
[[ $status -eq 2 ]] || exit "$status"

missed=0
unlisted=0
while read -r measure; do
  missed=$((missed + 1))
  reason=$(awk -F'|' -v target="$name" -v measure="$measure" '
    { gsub(/ /, "", $1); gsub(/ /, "", $2) }
    $1 == target && $2 == measure { print $3; exit }' "$known_file")
  if [[ -n $reason ]]; then
    echo "KNOWN  $name: $measure missed, listed in doc/known_issues.rst:$reason"
  else
    echo "MISSED $name: $measure missed, not listed in $known_file"
    unlisted=1
  fi
done < <(sed -n 's/^target \([a-z0-9-]*\)(.*, missed$/\1/p' "$log" | sort -u)

if [[ $missed -eq 0 ]]; then
  echo "MISSED $name: the run reports missed targets, but no target line says which"
  exit 2
fi
exit $((unlisted ? 2 : 0))
