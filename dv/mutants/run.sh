#!/usr/bin/env bash
# =============================================================================
# run.sh : applies one mutant to a copy and runs its test
# =============================================================================
set -u
cd "$(dirname "$0")/../.."
root=$(pwd)

id=${1:?usage: run.sh MUTANT_ID}
table=dv/mutants/mutants.tsv
obj=${OBJ:-obj}
[[ $obj == /* ]] || obj=$root/$obj
test_timeout=${MUTANT_TIMEOUT:-600}
record=${MUTANT_RECORD:-0}

# -----------------------------------------------------------------------------
# Row
# -----------------------------------------------------------------------------
# Fields one a line, because read would merge the empty new text of a removal
mapfile -t fields < <(awk -F'\t' -v id="$id" '!/^#/ && $1 == id { for (i = 1; i <= 9; i++) print $i }' "$table")
if [[ ${#fields[@]} != 9 ]]; then
  echo "error: no row $id in $table" >&2
  exit 2
fi
file=${fields[1]}
hint=${fields[2]}
operator=${fields[4]}
old=${fields[5]}
new=${fields[6]}
test=${fields[7]}
listed=${fields[8]}

work=$obj/mutants/$id
log_prefix="mutant $id ($file:$hint, $operator, $test)"

finish() {
  local status=$1
  local detail=$2
  echo "$status" > "$work/status"
  echo "$log_prefix: $status${detail:+, $detail}"
  if [[ $record == 1 ]]; then
    (
      flock 9
      awk -F'\t' -v OFS='\t' -v id="$id" -v status="$status" \
        '!/^#/ && $1 == id { $9 = status } { print }' "$table" > "$table.tmp" && mv "$table.tmp" "$table"
    ) 9> "$obj/mutants/.table.lock"
  fi

  # A survivor passes only where the table already holds it as proved equivalent or waived
  case $status in
    killed) exit 0 ;;
    survived) [[ $listed == equivalent || $listed == waived ]] && exit 0 || exit 1 ;;
    *) exit 1 ;;
  esac
}

# -----------------------------------------------------------------------------
# Copy of the tree
# -----------------------------------------------------------------------------
rm -rf "$work"
mkdir -p "$work"
if git rev-parse --is-inside-work-tree > /dev/null 2>&1; then
  git ls-files -z -co --exclude-standard | while IFS= read -r -d '' path; do
    [[ -e $path ]] && printf '%s\0' "$path"
  done | xargs -0 cp -p --parents -t "$work"
else
  tar -C "$root" --exclude=./obj --exclude=./build -cf - . | tar -C "$work" -xf -
fi

# -----------------------------------------------------------------------------
# Mutation
# -----------------------------------------------------------------------------
# The row is found by its exact old text. Where the text occurs more than once,
# the occurrence nearest to the recorded line is taken.
apply=$(python3 - "$work/$file" "$hint" "$old" "$new" <<'EOF'
import sys

path, hint, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as handle:
    lines = handle.read().split("\n")
found = [index for index, text in enumerate(lines) if text.strip() == old]
if not found:
    print("gone")
    sys.exit(0)
index = min(found, key=lambda number: abs(number + 1 - hint))
indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + new if new else ""
with open(path, "w") as handle:
    handle.write("\n".join(lines))
print(f"applied {index + 1}")
EOF
)
if [[ $apply == gone ]]; then
  finish gone "old text no longer in $file"
fi
echo "$log_prefix: $apply"
diff -u "$root/$file" "$work/$file" > "$work/mutation.diff"

# -----------------------------------------------------------------------------
# Build and test
# -----------------------------------------------------------------------------
binary=$(make -s --no-print-directory -C "$work" OBJ="$work/obj" mutant-print-bin MUTANT_TEST="$test")
if [[ -z $binary ]]; then
  echo "error: no executable known for test $test" >&2
  exit 2
fi

if ! make --no-print-directory -C "$work" OBJ="$work/obj" "$binary" > "$work/build.log" 2>&1; then
  finish no-build "log $work/build.log"
fi

timeout --kill-after=10 "$test_timeout" \
  make --no-print-directory -C "$work" OBJ="$work/obj" "$test" > "$work/test.log" 2>&1
code=$?
if [[ $code == 124 || $code == 137 ]]; then
  finish timeout "no result within ${test_timeout}s, log $work/test.log"
elif [[ $code != 0 ]]; then
  if grep -q 'watchdog\|timeout' "$work/test.log"; then
    finish killed "cycle watchdog"
  fi
  finish killed ""
else
  finish survived "log $work/test.log"
fi
