#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : runs make test targets and totals the results
# =============================================================================
set -u
cd "$(dirname "$0")/.."

known_file=dv/tests/known_failures.txt
log_dir=${OBJ:-obj}/test_logs
mkdir -p "$log_dir"

passed=0
failed=0
known=0
failed_names=()

# Known failures
declare -A known_reason
if [[ -f $known_file ]]; then
  while IFS='|' read -r name reason; do
    name=${name// /}
    [[ -z $name || $name == \#* ]] && continue
    known_reason[$name]=$reason
  done < "$known_file"
fi

for target in "$@"; do
  log="$log_dir/$target.log"
  start=$(date +%s)
  if make --no-print-directory "$target" > "$log" 2>&1; then
    status=pass
  else
    status=fail
  fi
  seconds=$(( $(date +%s) - start ))

  if [[ $status == pass ]]; then
    passed=$((passed + 1))
    if [[ -n ${known_reason[$target]+x} ]]; then
      echo "PASS  $target (${seconds}s), listed as a known failure: update $known_file"
    else
      echo "PASS  $target (${seconds}s)"
    fi
  elif [[ -n ${known_reason[$target]+x} ]]; then
    known=$((known + 1))
    echo "KNOWN $target (${seconds}s):${known_reason[$target]}"
  else
    failed=$((failed + 1))
    failed_names+=("$target")
    echo "FAIL  $target (${seconds}s), log $log"
    tail -n 30 "$log" | sed 's/^/      /'
  fi
done

echo "known failures, listed in doc/known_issues.rst: $known"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
