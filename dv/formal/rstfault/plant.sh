#!/usr/bin/env bash
# Planted copy of one reset fault
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
id=${1:?usage: plant.sh ID OUTDIR}
out=${2:?usage: plant.sh ID OUTDIR}
table=$root/dv/gate/reset_faults.tsv

# Find the fault's row
row=$(awk -F '\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || { echo "FAIL plant: $id not in $table"; exit 1; }
IFS=$'\t' read -r _ file line old new fault _ <<<"$row"

# Plant it in a copy, and give the copy its own module name
mkdir -p "$out"
name=$(basename "$file" .v)
copy=$out/${name}_fault.v
cp "$root/$file" "$copy"
python3 "$root/dv/mutants/locate.py" apply "$copy" "$line" "$old" "$new"
sed -i "s/^module $name (/module ${name}_fault (/" "$copy"
grep -q "^module ${name}_fault (" "$copy" || { echo "FAIL plant: module $name not renamed in $copy"; exit 1; }
if cmp -s "$root/$file" <(sed "s/^module ${name}_fault (/module $name (/" "$copy"); then
  echo "FAIL plant: $id left $file unchanged"
  exit 1
fi
echo "plant: $id ($fault) in $copy"
