#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : runs make test targets and totals the results
# =============================================================================
set -u
cd "$(dirname "$0")/.."

known_file=dv/tests/known_failures.txt
log_dir=${OBJ:-obj}/test_logs
parallel=${TEST_JOBS:-1}
mkdir -p "$log_dir"

# Known failures
declare -A known
if [[ -f $known_file ]]; then
  while IFS='|' read -r name _; do
    name=${name// /}
    [[ -z $name || $name == \#* ]] && continue
    known[$name]=1
  done < "$known_file"
fi

# One test, its status and time written beside its log
run_one() {
  local target=$1
  local log="$log_dir/$target.log"
  local start
  start=$(date +%s)
  # OBJ and COVER go on the command line because a parent make's command-line
  # values reach this make through MAKEFLAGS and would beat the environment
  if make --no-print-directory ${OBJ:+OBJ="$OBJ"} ${COVER:+COVER="$COVER"} "$target" > "$log" 2>&1; then
    echo "pass $(( $(date +%s) - start ))" > "$log.status"
  else
    echo "fail $(( $(date +%s) - start ))" > "$log.status"
  fi
}

# Tests run TEST_JOBS at a time, then report in the order given
for target in "$@"; do
  rm -f "$log_dir/$target.log.status" "$log_dir/$target.exit"
  while (( $(jobs -rp | wc -l) >= parallel )); do
    wait -n
  done
  run_one "$target" &
done
wait

passed=0
failed=0
known_count=0
for target in "$@"; do
  log="$log_dir/$target.log"
  read -r status seconds < "$log.status" || { status=fail; seconds=0; }

  if [[ $status == pass ]]; then
    passed=$((passed + 1))
    if [[ -n ${known[$target]+x} ]]; then
      echo "PASS  $target (${seconds}s), listed as a known failure: update $known_file"
    else
      echo "PASS  $target (${seconds}s)"
    fi
    continue
  fi

  # A listed test is known only when its harness missed targets alone, each
  # within its listed figure. The top_rule recipe writes the harness status.
  why=
  if [[ -n ${known[$target]+x} ]]; then
    harness=none
    [[ -s $log_dir/$target.exit ]] && read -r harness < "$log_dir/$target.exit"
    if [[ $harness != 2 ]]; then
      why="listed as a known failure, but the harness exit status is $harness, not 2"
    elif verdict=$(awk -F'|' -v test="$target" -f dv/check_misses.awk "$known_file" "$log"); then
      known_count=$((known_count + 1))
      echo "KNOWN $target (${seconds}s), listed in $known_file"
      echo "$verdict" | sed 's/^/      /'
      continue
    else
      why=$verdict
    fi
  fi

  failed=$((failed + 1))
  echo "FAIL  $target (${seconds}s), log $log"
  [[ -n $why ]] && echo "$why" | sed 's/^/      /'
  tail -n 30 "$log" | sed 's/^/      /'
done

echo "known failures, listed in doc/known_issues.rst: $known_count"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
