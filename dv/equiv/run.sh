#!/usr/bin/env bash
# Equivalence of refactored units
set -uo pipefail
export TMPDIR=/tmp

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1
work=$root/build/equiv
jobs=${EQUIV_JOBS:-2}
limit=${EQUIV_TIMEOUT:-14400}
reset_limit=${EQUIV_RESET_TIMEOUT:-600}
wanted=${EQUIV:-}
summary=$work/summary.txt
mkdir -p "$work"
: >"$summary"

for tool in eqy sby yosys git patch python3; do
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

# Prove one partition of an eqy directory from reset and print the verdict
prove_from_reset() {
  local dir=$1 partition=$2 json clock reset pick
  json=$dir/partitions/$partition.json
  pick='import json, sys; print(" ".join(n for n in json.load(open(sys.argv[1]))["partition"]["inbits"] if n.split(".")[-1] == sys.argv[2]))'
  clock=$(python3 -c "$pick" "$json" clk 2>/dev/null)
  reset=$(python3 -c "$pick" "$json" rst_n 2>/dev/null)
  if [ "$(wc -w <<<"$clock")" -ne 1 ] || [ "$(wc -w <<<"$reset")" -ne 1 ]; then
    echo "no single clock and reset"
    return
  fi
  reset_script "$partition" "$clock" "$reset" >"$dir/$partition.reset.sby"
  rm -rf "$dir/reset/$partition"
  (cd "$dir" && timeout -k 10 "$reset_limit" sby -f -d "reset/$partition" "$partition.reset.sby" >/dev/null 2>&1)
  local verdict
  verdict=$(cut -d' ' -f1 "$dir/reset/$partition/status" 2>/dev/null)
  echo "${verdict:-NONE}"
}

# Read the strategy that proved a partition from its status files. Only a
# status of exactly PASS counts, because eqy writes "PASS (cached)" into every
# strategy after the one that proved the partition.
proving_strategy() {
  local dir=$1 partition=$2 strategy
  for strategy in $(strategy_names "$3"); do
    if [ "$(cat "$dir/strategies/$partition/$strategy/status" 2>/dev/null)" = PASS ]; then
      echo "$strategy"
      return
    fi
  done
}

# List the strategies of an .eqy file in their order
strategy_names() {
  sed -n 's/^\[strategy \([^]]*\)\].*/\1/p' "$1"
}

# List the strategies of an .eqy file that use sby
sby_strategies() {
  awk '/^\[strategy /{name = $2; sub(/\]$/, "", name)} /^\[/ && !/^\[strategy /{name = ""}
    name != "" && $1 == "use" && $2 == "sby" {print name}' "$1"
}

# Extract the rtl/ tree of a commit
extract() {
  local commit=$1 dest=$2
  rm -rf "$dest"
  mkdir -p "$dest"
  git archive "$commit" rtl | tar -x -C "$dest"
}

# Run one proof. Each line of dv/equiv/proofs.list names the proof, the commit
# before the change (gold) and the commit after it (gate).
run_proof() {
  local name=$1 gold=$2 gate=$3 config=$root/dv/equiv/$1.eqy dir=$work/$1 start=$SECONDS status total
  echo "equiv: $name, gold $gold, gate $gate"

  # Accept only strategies that use sby. eqy's sat strategy is left out, because
  # it passed the planted change lnk_slot_erase.
  local strategy accepted
  accepted=" $(sby_strategies "$config" | tr '\n' ' ') "
  for strategy in $(strategy_names "$config"); do
    if [[ "$accepted" != *" $strategy "* ]]; then
      echo "FAIL $name: strategy $strategy of $name.eqy does not use sby" | tee -a "$summary"
      return
    fi
  done
  if [ "$accepted" = "  " ]; then
    echo "FAIL $name: $name.eqy has no sby strategy" | tee -a "$summary"
    return
  fi

  # Extract both commits
  extract "$gold" "$work/src/${name}_gold" && extract "$gate" "$work/src/${name}_gate" || {
    echo "FAIL $name: commit $gold or $gate cannot be read" | tee -a "$summary"
    return
  }

  # Prove every partition from any state of its registers
  echo "equiv: $name, eqy with $jobs jobs, log in $work/$name.log"
  (cd "$work" && timeout -k 10 "$limit" eqy -f -j "$jobs" -d "$name" "$config" >"$name.log" 2>&1)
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
  if [ "$status" -ne 0 ] && ! grep -q 'Failed to prove equivalence of partition' "$work/$name.log"; then
    echo "FAIL $name: eqy exit status $status, see $work/$name.log" | tee -a "$summary"
    return
  fi

  # Sort the partitions by the strategy that proved them
  local partition proved_by failed=() counts=""
  declare -A tally=()
  while read -r partition; do
    proved_by=$(proving_strategy "$dir" "$partition" "$config")
    if [ -n "$proved_by" ]; then
      tally[$proved_by]=$((${tally[$proved_by]:-0} + 1))
    else
      failed+=("$partition")
    fi
  done < <(awk '{print $2}' "$dir/partition.list")
  echo "equiv: $name, eqy proved $((total - ${#failed[@]})) of $total partitions ($((SECONDS - start)) s)"

  # Prove the rest from reset
  local verdict unproved=()
  for partition in "${failed[@]}"; do
    verdict=$(prove_from_reset "$dir" "$partition")
    echo "equiv: $partition from reset: $verdict"
    if [ "$verdict" = PASS ]; then
      tally[reset]=$((${tally[reset]:-0} + 1))
    else
      unproved+=("$partition")
    fi
  done

  for strategy in $(strategy_names "$config") reset; do
    counts="$counts, ${tally[$strategy]:-0} by $strategy"
  done
  if [ ${#unproved[@]} -gt 0 ]; then
    echo "FAIL $name: ${#unproved[@]} of $total partitions not proved: ${unproved[*]}" | tee -a "$summary"
  else
    echo "PASS $name: $total partitions${counts} ($((SECONDS - start)) s)" | tee -a "$summary"
  fi
}

# Print the partitions of a control whose logic differs from its proof. Yosys
# numbers its internal names in order of creation, so they are renamed in
# order of first use before the comparison. Cell types keep their names,
# because some carry a reset value ($_DFF_PN1_).
changed_partitions() {
  local dir=$1 base=$2 partition
  canon() {
    sed '/^autoidx /d; /^# Generated by/d' "$1" |
      perl -pe 'BEGIN { %seen = (); $next = 0 } my $type = s/^(\s*cell\s+\S+)// ? $1 : "";
        s/\$\S*[0-9]\S*/exists $seen{$&} ? $seen{$&} : ($seen{$&} = "\$n" . $next++)/ge; $_ = $type . $_'
  }
  while read -r partition; do
    if [ ! -f "$base/partitions/$partition.il" ] ||
      ! cmp -s <(canon "$dir/partitions/$partition.il") <(canon "$base/partitions/$partition.il"); then
      echo "$partition"
    fi
  done < <(awk '{print $2}' "$dir/partition.list")
}

# Run one planted change. Each line of dv/equiv/controls.list names the change
# and the proof whose gate it is applied to, in a copy, from
# dv/equiv/controls/<name>.patch. The proof must fail on that copy.
run_control() {
  local name=$1 proof=$2 patchfile=$root/dv/equiv/controls/$1.patch dir=$work/$1 base=$work/$2 start=$SECONDS
  local config=$work/$name.eqy status partition strategy verdict accepted
  accepted=$(sby_strategies "$root/dv/equiv/$proof.eqy" | tr '\n' ' ')
  echo "equiv: control $name on $proof"
  if [ ! -f "$base/partition.list" ] || [ ! -d "$work/src/${proof}_gate" ]; then
    echo "FAIL control $name: proof $proof did not run" | tee -a "$summary"
    return
  fi

  # Plant the change in a copy of the gate
  rm -rf "$work/src/${name}_gate"
  cp -r "$work/src/${proof}_gate" "$work/src/${name}_gate"
  if ! patch -s -p1 -d "$work/src/${name}_gate" <"$patchfile"; then
    echo "FAIL control $name: $patchfile does not apply" | tee -a "$summary"
    return
  fi

  # Add eqy's SAT induction and sby k-induction next to the proof's own
  # strategies, to report what each finds
  local strategies=(sat_depth5 kind_depth10 $(strategy_names "$root/dv/equiv/$proof.eqy"))
  {
    sed "s#src/${proof}_gate/#src/${name}_gate/#g" "$root/dv/equiv/$proof.eqy" |
      awk '/^\[strategy /{skip = 1} /^\[/ && !/^\[strategy /{skip = 0} !skip'
    printf '\n[strategy sat_depth5]\nuse sat\ndepth 5\n\n'
    printf '[strategy kind_depth10]\nuse sby\ndepth 10\nengine smtbmc bitwuzla\ntimeout %s\n\n' "$reset_limit"
    awk '/^\[strategy /{keep = 1} /^\[/ && !/^\[strategy /{keep = 0} keep' "$root/dv/equiv/$proof.eqy"
  } >"$config"

  # Partition without running the strategies
  (cd "$work" && timeout -k 10 "$limit" eqy -f -m -d "$name" "$config" >"$name.log" 2>&1)
  status=$?
  if [ "$status" -ne 0 ] || [ ! -s "$dir/partition.list" ]; then
    echo "FAIL control $name: eqy did not partition, see $work/$name.log" | tee -a "$summary"
    return
  fi
  local changed=()
  mapfile -t changed < <(changed_partitions "$dir" "$base")
  echo "equiv: control $name changed ${#changed[@]} partitions: ${changed[*]}"
  if [ ${#changed[@]} -eq 0 ]; then
    echo "FAIL control $name: the change reaches no partition" | tee -a "$summary"
    return
  fi

  # Run every strategy on every changed partition
  local caught=() detected="" proved_by
  for partition in "${changed[@]}"; do
    proved_by=""
    for strategy in "${strategies[@]}"; do
      if [ ! -f "$dir/strategies/$partition/$strategy/run.sh" ]; then
        verdict="not run"
      else
        (cd "$dir/strategies/$partition/$strategy" && timeout -k 10 "$limit" bash run.sh >run.out 2>&1)
        verdict=$(cut -d' ' -f1 "$dir/strategies/$partition/$strategy/status" 2>/dev/null)
        verdict=${verdict:-NONE}
      fi
      [[ " $accepted " == *" $strategy "* ]] && [ "$verdict" = PASS ] && [ -z "$proved_by" ] && proved_by=$strategy
      [[ "$verdict" =~ ^(FAIL|UNKNOWN)$ ]] && [[ " ${caught[*]} " != *" $strategy "* ]] && caught+=("$strategy")
      echo "equiv: control $name, $partition, $strategy: $verdict"
    done
    verdict=$(prove_from_reset "$dir" "$partition")
    echo "equiv: control $name, $partition, from reset: $verdict"
    [ "$verdict" = FAIL ] && [[ " ${caught[*]} " != *" reset "* ]] && caught+=(reset)
    # Stop at the first partition found not equivalent, because a change can
    # reach dozens of partitions that only read the changed net
    if [ -z "$proved_by" ] && [ "$verdict" = FAIL ]; then
      detected=$partition
      break
    fi
  done

  local missed=()
  for strategy in "${strategies[@]}" reset; do
    [[ " ${caught[*]} " != *" $strategy "* ]] && missed+=("$strategy")
  done
  if [ -n "$detected" ]; then
    echo "PASS control $name: not equivalent, $detected fails from reset, caught by ${caught[*]}, missed by ${missed[*]:-none} ($((SECONDS - start)) s)" |
      tee -a "$summary"
  else
    echo "FAIL control $name: not reported as not equivalent, caught by ${caught[*]:-none}, missed by ${missed[*]} ($((SECONDS - start)) s)" |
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

# Run the planted changes of the proofs that ran
controls=0
while read -r name proof; do
  [ -n "$wanted" ] && [[ " $wanted " != *" $proof "* ]] && continue
  controls=$((controls + 1))
  if [ ! -f "dv/equiv/controls/$name.patch" ]; then
    echo "FAIL control $name: dv/equiv/controls/$name.patch not found" | tee -a "$summary"
    continue
  fi
  run_control "$name" "$proof"
done < <(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' dv/equiv/controls.list)
if [ $controls -eq 0 ]; then
  echo "FAIL equiv: no planted change for the selected proofs" | tee -a "$summary"
fi
echo "equiv: summary in $summary"
if grep -q '^FAIL' "$summary"; then
  echo "FAIL equiv"
  exit 1
fi
echo "PASS equiv"
