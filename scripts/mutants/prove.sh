#!/usr/bin/env bash
# Mutant equivalence proof
set -uo pipefail

if [ $# -lt 1 ]; then
  echo "usage: scripts/mutants/prove.sh <id> [folder]"
  exit 2
fi
id=$1
dir=${2:-build/mutants/prove}
table=dv/mutants/mutants.tsv
config=dv/mutants/equivalence/$id.eqy
root=$(pwd)
here=$(dirname "$0")

if [ ! -f "$config" ]; then
  echo "prove: FAILED, no $config"
  exit 1
fi

# Find the mutant's row
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
if [ -z "$row" ]; then
  echo "prove: FAILED, $id is not in $table"
  exit 1
fi
IFS=$'\t' read -r _ _ _ file line _ old new _ <<< "$row"

# Copy the design twice and apply the mutant to the gate copy
work=$dir/$id
rm -rf "$work"
mkdir -p "$work"
for side in gold gate; do
  mkdir -p "$work/$side/dv/mutants"
  cp -r "$root/rtl" "$work/$side/"
  cp -r "$root/dv/mutants/equivalence" "$work/$side/dv/mutants/"
done
if ! python3 "$here/apply.py" "$work/gate" "$file" "$line" "$old" "$new"; then
  echo "prove: FAILED, $id does not apply"
  exit 1
fi

# Prove gold and gate equal, with the sources relative to the work folder
echo "prove: $id, $file:$line, running eqy in $work"
cp "$config" "$work/$id.eqy"
(cd "$work" && eqy -f -j "${PROVE_JOBS:-$(nproc)}" "$id.eqy" > eqy.log 2>&1)
status=$?
grep "Failed to prove equivalence of partition" "$work/eqy.log" | sed 's/^/prove: /'
if [ $status -eq 0 ] && grep -q "DONE (PASS" "$work/eqy.log"; then
  echo "prove: $id proved equivalent, log in $work/eqy.log"
  exit 0
fi
echo "prove: $id FAILED (status $status), log in $work/eqy.log"
exit 1
