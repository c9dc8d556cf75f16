#!/usr/bin/env bash
# Reset faults against the reset structure check
set -uo pipefail
export TMPDIR=/tmp

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1
reset_table=dv/gate/reset_faults.tsv
structure_table=dv/gate/reset_structure_faults.tsv
out=build/reset/structure
results=$out/results.tsv
for file in "$reset_table" "$structure_table" dv/mutants/locate.py syn/elab.sh syn/reset_structure.py; do
  [ -f "$file" ] || { echo "FAIL reset_structure_faults: $file not found"; exit 1; }
done
rm -rf "$out"
mkdir -p "$out"
: >"$results"

# Check the unchanged RTL first, which must pass
echo "reset_structure_faults: unchanged rtl/"
if bash syn/elab.sh --reset rtl "$out/rtl" >"$out/rtl.log" 2>&1 && grep -q '^PASS reset_structure' "$out/rtl.log"; then
  printf 'rtl\tpasses\tunchanged RTL\t%s\n' "$(grep -m 1 '^PASS' "$out/rtl.log")" | tee -a "$results"
else
  printf 'rtl\tfails\tunchanged RTL\t%s\n' "$(grep -m 1 '^FAIL' "$out/rtl.log" || echo "no result")" | tee -a "$results"
fi

# Take f01 and f02, which the RTL reset test misses, and every structure fault
rows=$out/faults.tsv
{
  awk -F '\t' '$1 == "f01" || $1 == "f02"' "$reset_table"
  grep -v -E '^(#|[[:space:]]*$)' "$structure_table"
} >"$rows"
[ "$(awk -F '\t' '$1 == "f01" || $1 == "f02"' "$rows" | wc -l)" -eq 2 ] ||
  echo "FAIL reset_structure_faults: f01 or f02 not found in $reset_table" | tee -a "$out/missing.txt"

# Plant each fault in its own copy of rtl/ and check it
while IFS=$'\t' read -r id file line old new fault _; do
  dir=$out/$id
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"
  if ! python3 dv/mutants/locate.py apply "$dir/$file" "$line" "$old" "$new" </dev/null 2>"$dir/apply.log"; then
    printf '%s\tnot planted\t%s\t%s\n' "$id" "$fault" "$(head -n 1 "$dir/apply.log")" | tee -a "$results"
    continue
  fi
  echo "reset_structure_faults: $id, $fault"
  bash syn/elab.sh --reset "$dir/rtl" "$dir" </dev/null >"$dir/run.log" 2>&1
  if grep -q '^FAIL reset_structure: Yosys failed' "$dir/run.log"; then
    verdict="no build"
  elif grep -q '^FAIL reset_structure: cannot read' "$dir/run.log"; then
    verdict="undecided"
  elif grep -q '^FAIL reset_structure' "$dir/run.log"; then
    verdict="killed"
  elif grep -q '^PASS reset_structure' "$dir/run.log"; then
    verdict="survives"
  else
    verdict="undecided"
  fi
  detail=$(grep -m 1 -E '^(PASS|FAIL) ' "$dir/run.log" || echo "no result")
  printf '%s\t%s\t%s\t%s\n' "$id" "$verdict" "$fault" "$detail" | tee -a "$results"
done <"$rows"

# Pass only if the RTL passes and every fault is caught
killed=$(awk -F '\t' '$2 == "killed"' "$results" | wc -l)
total=$(($(wc -l <"$results") - 1))
echo "reset_structure_faults: $killed of $total faults killed, results in $results"
if grep -q $'^rtl\tpasses' "$results" && [ "$killed" -eq "$total" ] && [ ! -s "$out/missing.txt" ]; then
  echo "PASS reset_structure_faults"
  exit 0
fi
echo "FAIL reset_structure_faults"
exit 1
