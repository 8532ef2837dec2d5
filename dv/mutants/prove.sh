#!/usr/bin/env bash
# =============================================================================
# prove.sh : proves one mutant equivalent to the design with eqy
# =============================================================================
set -u
cd "$(dirname "$0")/../.."
root=$(pwd)

id=${1:?usage: prove.sh MUTANT_ID [BUILD]}
build=${2:-z64}
table=dv/mutants/mutants.tsv
obj=${OBJ:-obj}
[[ $obj == /* ]] || obj=$root/$obj
record=${MUTANT_RECORD:-0}
proofs=dv/mutants/proofs.tsv
proof_mode=${MUTANT_PROOFS:-prove}

# -----------------------------------------------------------------------------
# Row, unit and build
# -----------------------------------------------------------------------------
file=$(awk -F'\t' -v id="$id" '!/^#/ && $1 == id { print $2 }' "$table")
if [[ -z $file ]]; then
  echo "error: no row $id in $table" >&2
  exit 2
fi
unit=$(basename "$file" .sv)
config=dv/mutants/eqy/$unit.eqy
[[ -f dv/mutants/eqy/$id.eqy ]] && config=dv/mutants/eqy/$id.eqy
if [[ ! -f $config ]]; then
  echo "error: no proof set up for $unit ($config)" >&2
  exit 2
fi

words=$(awk -v name="BUILD_$build" '$1 == name { print $3, $4, $5, $6, $7 }' dv/builds.mk)
if [[ -z $words ]]; then
  echo "error: no build $build in dv/builds.mk" >&2
  exit 2
fi
read -r z ctx msg queues rows <<< "$words"
gflags="-G Z=$z -G NUM_CTX=$ctx -G MSG_W=$msg -G NUM_QUEUES=$queues -G MAX_ROWS=$rows"

# -----------------------------------------------------------------------------
# Proof record
# -----------------------------------------------------------------------------
# A proof holds for the mutated file, the mutant text, the proof script and
# every other file the proof reads (package, submodules, environments, this
# script), at one set of parameters. A record row whose fields all match is
# taken with MUTANT_PROOFS=use, and any other row is proved again.
row_text=$(awk -F'\t' -v OFS='\t' -v id="$id" '!/^#/ && $1 == id { print $6, $7 }' "$table")
mapfile -t read_files < <(grep -o 'gold/[^ ]*\.sv' "$config" | sed -e 's#^gold/rtl/#rtl/#' -e 's#^gold/qld#dv/mutants/eqy/qld#' |
  grep -vx "$file" | LC_ALL=C sort -u)
inputs=$({
  echo "$gflags"
  sha256sum "${read_files[@]}" rtl/*.svh dv/mutants/prove.sh dv/mutants/apply.py
} | sha256sum | cut -d' ' -f1)
key=$(printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s' "$id" "$file" "$(sha256sum < "$file" | cut -d' ' -f1)" \
  "$config" "$(sha256sum < "$config" | cut -d' ' -f1)" "$build" "$inputs" "$row_text")

if [[ $proof_mode == use || $proof_mode == record ]] && grep -qxF "$key" "$proofs" 2> /dev/null; then
  echo "mutant $id: equivalent, taken from $proofs (file, mutant, script and inputs unchanged)"
  exit 0
fi

# -----------------------------------------------------------------------------
# Gold and gate trees
# -----------------------------------------------------------------------------
work=$obj/mutants/$id-eqy-$build
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
for side in gold gate; do
  cp -r rtl "$work/$side/"
  cp dv/mutants/eqy/*.sv "$work/$side/"
done
apply=$(python3 dv/mutants/apply.py "$table" "$id" "$work/gate")
if [[ $apply == gone ]]; then
  echo "error: old text of $id no longer in $file" >&2
  exit 1
fi
sed "s/@GFLAGS@/$gflags/" "$config" > "$work/$unit.eqy"

# -----------------------------------------------------------------------------
# Proof
# -----------------------------------------------------------------------------
echo "mutant $id ($file, $build): $apply, proving with $config"
(cd "$work" && TMPDIR=/tmp eqy -f "$unit.eqy" > eqy.log 2>&1)
code=$?
grep -E "Successfully proved equivalence of|Failed to prove equivalence of|DONE" "$work/eqy.log" | sed 's/^EQY *[0-9:]* *//'
if [[ $code != 0 ]] || ! grep -q "DONE (PASS" "$work/eqy.log"; then
  echo "mutant $id: not proved equivalent, log $work/eqy.log (${SECONDS} s)"
  exit 1
fi

# A partition whose gold and gate differ must be proved by the reset-aware
# strategy. Only identical partitions may fall back to unknown initial values.
python3 - "$work/$unit" << 'CHECK'
import collections
import glob
import os
import re
import sys

work = sys.argv[1]
with open(os.path.join(work, "logfile.txt")) as handle:
    proved = dict(re.findall(r"Proved equivalence of partition '([^']+)' using strategy '([^']+)'",
                             handle.read()))


def lines(text):
    return collections.Counter(re.sub(r"\$[0-9]+\b", "$N", line.strip()) for line in text.split("\n"))


changed = []
paths = sorted(glob.glob(os.path.join(work, "partitions", "*.il")))
if not paths:
    sys.exit("no partition netlists found")
for path in paths:
    name = os.path.basename(path)[:-3]
    with open(path) as handle:
        text = handle.read()
    body = {side: code for side, code in
            re.findall(r"^module \\(gold|gate)\.\S+\n(.*?)^end$", text, re.M | re.S)}
    if set(body) != {"gold", "gate"}:
        sys.exit(f"partition {name}: gold and gate netlists not found")
    if lines(body["gold"]) != lines(body["gate"]):
        changed.append(name)
        if proved.get(name) != "pdr":
            sys.exit(f"partition {name} differs from the design and was not proved by pdr")
print(f"{len(changed)} changed partitions, all proved by pdr: {' '.join(changed)}")
CHECK
if [[ $? != 0 ]]; then
  echo "mutant $id: not proved equivalent (${SECONDS} s)"
  exit 1
fi

echo "mutant $id: equivalent (${SECONDS} s)"
if [[ $proof_mode == record ]]; then
  (
    flock 9
    {
      printf '%s\n' "# Proof record of the equivalent mutant rows, generated by make mutants-record after" \
        "# each passing proof. make mutants-ci takes a row only while every field matches."
      printf 'id\tfile\tfile_sha256\tscript\tscript_sha256\tbuild\tinputs_sha256\told\tnew\n'
      { grep -v -e '^#' -e '^id' -e "^$id	" "$proofs" 2> /dev/null; printf '%s\n' "$key"; } | LC_ALL=C sort
    } > "$proofs.tmp" && mv "$proofs.tmp" "$proofs"
  ) 9> "$obj/mutants/.proofs.lock"
fi
if [[ $record == 1 ]]; then
  (
    flock 9
    awk -F'\t' -v OFS='\t' -v id="$id" '!/^#/ && $1 == id { $9 = "equivalent" } { print }' "$table" > "$table.tmp" &&
      mv "$table.tmp" "$table"
  ) 9> "$obj/mutants/.table.lock"
fi
