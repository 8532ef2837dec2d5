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
accept=${MUTANT_ACCEPT:-}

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
  echo "$log_prefix: $status${detail:+, $detail} (${SECONDS} s)"
  # A survivor keeps the equivalent or waived status it already has
  local recorded=$status
  if [[ $status == survived && ($listed == equivalent || $listed == waived) ]]; then
    recorded=$listed
  fi
  if [[ $record == 1 ]]; then
    (
      flock 9
      awk -F'\t' -v OFS='\t' -v id="$id" -v status="$recorded" \
        '!/^#/ && $1 == id { $9 = status } { print }' "$table" > "$table.tmp" && mv "$table.tmp" "$table"
    ) 9> "$obj/mutants/.table.lock"
  fi

  # A row listed with a status that the caller does not accept fails on any result
  if [[ -n $accept && " $accept " != *" $listed "* ]]; then
    echo "$log_prefix: listed as ${listed:-no status}, which is not accepted"
    exit 1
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
# A copy that sits inside another work tree (under its build folder) is copied whole
if [[ $(git rev-parse --show-toplevel 2> /dev/null) == "$root" ]]; then
  git ls-files -z -co --exclude-standard | while IFS= read -r -d '' path; do
    [[ -e $path ]] && printf '%s\0' "$path"
  done | xargs -0 cp -p --parents -t "$work"
else
  tar -C "$root" --exclude=./obj --exclude=./build -cf - . | tar -C "$work" -xf -
fi

# -----------------------------------------------------------------------------
# Mutation
# -----------------------------------------------------------------------------
apply=$(python3 dv/mutants/apply.py "$table" "$id" "$work")
if [[ $apply == gone ]]; then
  finish gone "old text no longer in $file"
fi
echo "$log_prefix: $apply"
diff -u "$root/$file" "$work/$file" > "$work/mutation.diff"

# -----------------------------------------------------------------------------
# Build and test
# -----------------------------------------------------------------------------
# Every copy compiles nearly the same C++ as the main build. Paths under the
# base folder are hashed relative to the build folder, so a copy hits the
# cache that make test filled when OBJ is a folder of the tree.
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$obj/ccache}
  export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$root}
fi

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
  # Only a failure of the test's own command is a kill. A make error before the
  # command ran, or a command that could not be started, is not a result.
  failure=$(grep -E "^make(\[[0-9]+\])?: \*\*\* \[[^]]*: $test\] " "$work/test.log" | tail -n 1)
  if [[ -z $failure || $failure =~ Error\ 12[67]$ ]]; then
    finish error "the test did not run, log $work/test.log"
  fi
  if grep -q 'watchdog:' "$work/test.log"; then
    finish killed "cycle watchdog"
  fi
  finish killed ""
else
  finish survived "log $work/test.log"
fi
