#!/usr/bin/env bash
# =============================================================================
# run_target.sh : runs one target scenario against the known misses
# =============================================================================
set -u -o pipefail
cd "$(dirname "$0")/.."

name=$1
read -ra seeds <<< "$2"
shift 2
known_file=dv/tests/known_misses.txt
log_dir=${OBJ:-obj}/target_logs
parallel=${TARGET_JOBS:-1}
mkdir -p "$log_dir"

if [[ ! $parallel =~ ^[1-9][0-9]*$ ]]; then
  echo "FAIL   $name: TARGET_JOBS must be a whole number of at least 1, not '$parallel'" >&2
  exit 1
fi

# Background seeds are stopped with the script, the harness first
stop_seeds() {
  local job
  for job in $(jobs -p); do
    pkill -TERM -P "$job"
    kill "$job"
  done 2> /dev/null
  exit 1
}
trap stop_seeds INT TERM

# A scenario without a seed list runs once on the seed of its own options
(( ${#seeds[@]} )) || seeds=("")

log_of() {
  if [[ -n $1 ]]; then
    echo "$log_dir/$name.seed$1.log"
  else
    echo "$log_dir/$name.run.log"
  fi
}

# Seeds run TARGET_JOBS at a time, each with its exit status beside its log
for seed in "${seeds[@]}"; do
  log=$(log_of "$seed")
  rm -f "$log.exit"
  while (( $(jobs -rp | wc -l) >= parallel )); do
    wait -n
  done
  { "$@" ${seed:+--seed "$seed"} > "$log" 2>&1; echo $? > "$log.exit"; } &
done
wait

summary=()
failed=0
missed=0
for seed in "${seeds[@]}"; do
  run="$name${seed:+ seed $seed}"
  log=$(log_of "$seed")
  cat "$log"
  status=none
  [[ -s $log.exit ]] && read -r status < "$log.exit"

  # Exit status 2 means that targets were missed and every other check passed
  targets=$(grep '^target ' "$log")
  verdict=
  if [[ $status == 0 ]]; then
    line="PASS   $run"
  elif [[ $status != 2 ]]; then
    line="FAIL   $run: harness exit status $status, log $log"
    failed=1
  elif verdict=$(awk -F'|' -v test="$name" -f dv/check_misses.awk "$known_file" "$log"); then
    line="KNOWN  $run, listed in $known_file"
  else
    line="MISSED $run: beyond $known_file, log $log"
    missed=1
  fi
  summary+=("$line" "$(printf '%s\n%s\n' "$targets" "$verdict" | grep -v '^$' | sed 's/^/       /')")
done

printf '%s\n' "${summary[@]}" | grep -v '^$' | tee "$log_dir/$name.log"
(( failed )) && exit 1
(( missed )) && exit 2
exit 0
