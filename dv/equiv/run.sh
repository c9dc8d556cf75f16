#!/usr/bin/env bash
# Equivalence of refactored units
set -uo pipefail
export TMPDIR=/tmp

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1
work=$root/build/equiv
jobs=${EQUIV_JOBS:-2}
limit=${EQUIV_TIMEOUT:-3600}
reset_limit=${EQUIV_RESET_TIMEOUT:-600}
wanted=${EQUIV:-}
summary=$work/summary.txt
mkdir -p "$work"
: >"$summary"

for tool in eqy sby yosys git; do
  command -v $tool >/dev/null || {
    echo "FAIL equiv: $tool is not on PATH" | tee -a "$summary"
    exit 1
  }
done

# Write a proof of one partition from reset. The partition starts in the state
# that one clock of reset leaves, and registers without reset start unknown, so
# a gold output that is still unknown is not compared.
reset_script() {
  local partition=$1 clock=$2 reset=$3
  cat <<EOF
[options]
mode prove

[engines]
abc pdr

[script]
verilog_defaults -add -D CHECK_OUTPUTS
read_verilog -sv $partition.sv
read_rtlil $partition.il
hierarchy -top miter
proc
flatten -wb
chformal -lower
sim -clock \\__pi_$clock -resetn \\__pi_$reset -rstlen 1 -n 1 -w miter
async2sync
dffunmap
opt_expr -keepdc -undriven
opt_clean
xprop -formal -split-ports -assume-def-inputs miter
opt_clean

[files]
partitions/$partition.sv
partitions/$partition.il
EOF
}

# Run one proof. Each line of dv/equiv/proofs.list names the proof, the commit
# before the change (gold) and the commit after it (gate).
run_proof() {
  local name=$1 gold=$2 gate=$3 dir=$work/$1 start=$SECONDS status total failed
  echo "equiv: $name, gold $gold, gate $gate"

  # Extract both commits
  for side in gold gate; do
    local commit=$gold
    [ $side = gate ] && commit=$gate
    rm -rf "$work/src/${name}_$side"
    mkdir -p "$work/src/${name}_$side"
    git archive "$commit" rtl | tar -x -C "$work/src/${name}_$side" || {
      echo "FAIL $name: commit $commit cannot be read" | tee -a "$summary"
      return
    }
  done

  # Prove every partition from any state of its registers
  (cd "$work" && timeout -k 10 "$limit" eqy -f -j "$jobs" -d "$name" "$root/dv/equiv/$name.eqy" >"$name.log" 2>&1)
  status=$?
  total=$(grep -c . "$dir/partition.list" 2>/dev/null)
  total=${total:-0}
  if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
    echo "FAIL $name: eqy not finished in $limit s" | tee -a "$summary"
    return
  fi
  if [ "$total" -eq 0 ] || ! grep -q 'DONE (' "$work/$name.log"; then
    echo "FAIL $name: eqy did not partition or finish, see $work/$name.log" | tee -a "$summary"
    return
  fi
  mapfile -t failed < <(sed -n 's/.*Failed to prove equivalence of partition \(.*\)$/\1/p' "$work/$name.log")
  if [ "$status" -ne 0 ] && [ ${#failed[@]} -eq 0 ]; then
    echo "FAIL $name: eqy exit status $status, see $work/$name.log" | tee -a "$summary"
    return
  fi
  echo "equiv: $name, eqy proved $((total - ${#failed[@]})) of $total partitions ($((SECONDS - start)) s)"

  # Prove the rest from reset
  local proved=0 unproved=()
  for partition in "${failed[@]}"; do
    local json=$dir/partitions/$partition.json clock reset verdict
    clock=$(python3 -c 'import json, sys; print(" ".join(n for n in json.load(open(sys.argv[1]))["partition"]["inbits"] if n.split(".")[-1] == "clk"))' "$json")
    reset=$(python3 -c 'import json, sys; print(" ".join(n for n in json.load(open(sys.argv[1]))["partition"]["inbits"] if n.split(".")[-1] == "rst_n"))' "$json")
    if [ "$(wc -w <<<"$clock")" -ne 1 ] || [ "$(wc -w <<<"$reset")" -ne 1 ]; then
      echo "equiv: $partition has no single clock and reset (clk: $clock, rst_n: $reset)"
      unproved+=("$partition")
      continue
    fi
    reset_script "$partition" "$clock" "$reset" >"$dir/$partition.reset.sby"
    (cd "$dir" && timeout -k 10 "$reset_limit" sby -f -d "reset/$partition" "$partition.reset.sby" >/dev/null 2>&1)
    verdict=$(cut -d' ' -f1 "$dir/reset/$partition/status" 2>/dev/null)
    echo "equiv: $partition from reset: ${verdict:-no verdict}"
    if [ "$verdict" = PASS ]; then
      proved=$((proved + 1))
    else
      unproved+=("$partition")
    fi
  done

  if [ ${#unproved[@]} -gt 0 ]; then
    echo "FAIL $name: ${#unproved[@]} of $total partitions not proved: ${unproved[*]}" | tee -a "$summary"
  else
    echo "PASS $name: $((total - proved)) of $total partitions proved by eqy and $proved from reset ($((SECONDS - start)) s)" |
      tee -a "$summary"
  fi
}

# Run the proofs of the list
count=0
while read -r name gold gate; do
  [ -n "$wanted" ] && [[ " $wanted " != *" $name "* ]] && continue
  count=$((count + 1))
  if [ ! -f "dv/equiv/$name.eqy" ]; then
    echo "FAIL $name: dv/equiv/$name.eqy not found" | tee -a "$summary"
    continue
  fi
  run_proof "$name" "$gold" "$gate"
done < <(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' dv/equiv/proofs.list)

if [ $count -eq 0 ]; then
  echo "FAIL equiv: no proof selected" | tee -a "$summary"
fi
echo "equiv: summary in $summary"
if grep -q '^FAIL' "$summary"; then
  echo "FAIL equiv"
  exit 1
fi
echo "PASS equiv"
