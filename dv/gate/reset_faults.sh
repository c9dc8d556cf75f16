#!/usr/bin/env bash
# Reset faults against the RTL reset test
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1
table=dv/gate/reset_faults.tsv
out=${RESET_FAULTS_OUT:-build/reset/faults}
results=$out/results.tsv
for file in "$table" dv/mutants/locate.py dv/gate/reset_rtl.sh; do
  [ -f "$file" ] || { echo "FAIL reset_faults: $file not found"; exit 1; }
done
command -v python3 >/dev/null 2>&1 || { echo "FAIL reset_faults: python3 not found on PATH"; exit 1; }
mkdir -p "$out"
: >"$results"

# Check every fault named on the command line against the table
for id in "$@"; do
  if ! awk -F '\t' -v id="$id" '$1 == id { found = 1 } END { exit !found }' "$table"; then
    echo "FAIL reset_faults: $id not in $table"
    exit 1
  fi
done

# Run the unchanged RTL first, because a test that fails without a fault
# would count every fault as caught
echo "reset_faults: unchanged RTL"
RESET_WORK=$out/none bash dv/gate/reset_rtl.sh >"$out/none.log" 2>&1
if ! grep -q '^PASS' "$out/none/summary.txt" 2>/dev/null; then
  echo "FAIL reset_faults: the reset test does not pass on rtl/ (log in $out/none.log)"
  exit 1
fi

# Plant each fault, or each one named on the command line, in its own copy
# of rtl/ and run the reset test on it up to its first error
grep -v -E '^(#|[[:space:]]*$)' "$table" | while IFS=$'\t' read -r id file line old new fault expect; do
  if [ $# -gt 0 ] && [[ " $* " != *" $id "* ]]; then
    continue
  fi
  if [ "$expect" != killed ] && [ "$expect" != survives ]; then
    printf '%s\t%s\t%s\t%s\t%s\n' "$id" "bad row" "$fault" "expected verdict '$expect' is neither killed nor survives" "$expect" |
      tee -a "$results"
    continue
  fi
  dir=$out/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"
  if ! python3 dv/mutants/locate.py apply "$dir/$file" "$line" "$old" "$new" 2>"$dir/apply.log"; then
    verdict="not planted"
    detail=$(head -n 1 "$dir/apply.log")
  else
    echo "reset_faults: $id, $fault"
    RESET_RTL=$dir/rtl RESET_WORK=$dir RESET_STOP=1 bash dv/gate/reset_rtl.sh >"$dir/run.log" 2>&1
    log=$dir/tb_gate_reset.log
    if grep -q '^FAIL tb_gate_reset (rtl): Icarus build' "$dir/summary.txt" 2>/dev/null; then
      verdict="no build"
      detail=$(grep -m 1 '^FAIL' "$dir/summary.txt")
    elif grep -q '^FAIL tb_gate_reset (rtl): not finished' "$dir/summary.txt" 2>/dev/null; then
      verdict="undecided"
      detail=$(grep -m 1 '^FAIL' "$dir/summary.txt")
    elif grep -q '^PASS' "$dir/summary.txt" 2>/dev/null; then
      verdict="survives"
      detail=$(grep -m 1 '^PASS' "$dir/summary.txt")
    elif detail=$(grep -m 1 -E '^(ERROR|FAIL) ' "$log" 2>/dev/null); then
      verdict="killed"
    else
      verdict="undecided"
      detail=$(grep -m 1 '^FAIL' "$dir/summary.txt" 2>/dev/null || echo "no result")
    fi
  fi
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$verdict" "$fault" "$detail" "$expect" | tee -a "$results"
done

# Pass only if every fault was planted and got the verdict that the table
# expects
killed=$(awk -F '\t' '$2 == "killed"' "$results" | wc -l)
total=$(wc -l <"$results")
echo "reset_faults: $killed of $total faults killed, results in $results"
awk -F '\t' '$2 != $5 { printf "FAIL reset_faults: %s %s, expected %s (%s)\n", $1, $2, $5, $4 }' "$results" >"$out/mismatch.txt"
if [ "$total" -eq 0 ]; then
  echo "FAIL reset_faults: no fault was run"
  exit 1
elif [ -s "$out/mismatch.txt" ]; then
  cat "$out/mismatch.txt"
  echo "FAIL reset_faults"
  exit 1
fi
echo "PASS reset_faults"
