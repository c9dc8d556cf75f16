#!/usr/bin/env bash
# Mutation testing
set -uo pipefail

table=dv/mutants/mutants.tsv
mapping=dv/mutants/unit_tests.tsv
waivers=dv/mutants/waivers.tsv
locate=dv/mutants/locate.py
out=build/mutants
jobs=${JOBS:-$(nproc)}
cxx_opt=${CXX_OPT:--O0}
timeout_scale=${TIMEOUT_SCALE:-3}
watchdog_scale=${WATCHDOG_SCALE:-2}
watchdog_margin=${WATCHDOG_MARGIN:-10000}
export PYDEPS=${PYDEPS:-$PWD/build/pydeps}

rows() {
  grep -v -E '^(#|[[:space:]]*$)' "$1"
}

# Set cpu to the CPU seconds of this shell's finished children. The times
# builtin must run in this shell, not in a command substitution.
count_cpu() {
  times >"$1"
  cpu=$(awk 'NR == 2 {
    total = 0
    for (i = 1; i <= 2; i++) { split($i, part, "m"); total += part[1] * 60 + part[2] }
    printf "%d", total
  }' "$1")
}

# Judge one test of a mutant from its result and log
judge() {
  local name=$1 results=$2 logs=$3 verdict reason line
  line=$(awk -F '\t' -v name="$name" '$1 == name { print; exit }' "$results" 2>/dev/null)
  if [ -z "$line" ]; then
    printf 'undecided\t%s: no result\n' "$name"
    return
  fi
  IFS=$'\t' read -r _ verdict reason <<<"$line"
  case "$verdict" in
    PASS) printf 'passed\t%s\n' "$name" ;;
    NOBUILD)
      if [[ "$reason" == "build timed out"* ]]; then
        printf 'undecided\t%s: %s\n' "$name" "$reason"
      else
        printf 'no build\t%s: %s\n' "$name" "$reason"
      fi
      ;;
    *)
      # A FAIL line or a failed assertion is a kill, a wall-clock time-out is not
      if line=$(grep -m1 -E '^FAIL ' "$logs/$name/run.log" 2>/dev/null); then
        printf 'killed\t%s: %s\n' "$name" "$(cut -c1-200 <<<"$line")"
      elif line=$(grep -m1 -E '%Error: .*Assertion failed' "$logs/$name/run.log" 2>/dev/null); then
        printf 'killed\t%s: %s\n' "$name" "$(cut -c1-200 <<<"$line")"
      else
        printf 'undecided\t%s: %s\n' "$name" "${reason:-no reason given}"
      fi
      ;;
  esac
}

# Run one mutant in its own copy of rtl/ and dv/
run_one() {
  local id=$1 file line old new tests dir verdict detail test kind rank cpu
  IFS=$'\t' read -r _ file line old new tests _ < <(awk -F '\t' -v id="$id" '$1 == id' "$out/selected.tsv")
  dir="$out/$id"
  rm -rf "$dir"
  mkdir -p "$dir/build"
  cp -r rtl dv "$dir/"
  cp "$out/tests.list" "$dir/build/tests.list"
  if ! python3 "$locate" apply "$dir/$file" "$line" "$old" "$new" 2>"$dir/apply.log"; then
    printf 'stale\t%s\n' "$(cat "$dir/apply.log")" >"$dir/status"
    echo "$id stale: could not apply the change to $file:$line"
    return 0
  fi
  diff "$file" "$dir/$file" >"$dir/change.diff"

  # Run the tests one at a time and stop at the first kill. The next test
  # reuses the build of the same mutant when its file list, top and arguments
  # are equal, and ccache serves the rest.
  local start=$SECONDS
  : >"$dir/tests.tsv"
  : >"$dir/run.log"
  for test in ${tests//,/ }; do
    (cd "$dir" && COVERAGE=0 TEST_LIST=build/tests.list OUT=build/tests FIGURES=build/figures.txt \
      TESTS=$test JOBS=1 BUILD_JOBS=1 REUSE_BUILDS=1 bash dv/run_tests.sh >>run.log 2>&1)
    judge "$test" "$dir/build/tests/results.tsv" "$dir/build/tests" >>"$dir/tests.tsv"
    [ "$(tail -n 1 "$dir/tests.tsv" | cut -f1)" = killed ] && break
  done

  # Keep the strongest verdict over the tests
  verdict=survived
  detail="$tests passed"
  for kind in killed "no build" undecided; do
    rank=$(awk -F '\t' -v kind="$kind" '$1 == kind { print NR; exit }' "$dir/tests.tsv")
    if [ -n "$rank" ]; then
      verdict=$kind
      detail=$(sed -n "${rank}p" "$dir/tests.tsv" | cut -f2)
      [ "$kind" = undecided ] && detail="$detail, see $dir/run.log"
      break
    fi
  done
  printf '%s\t%s\n' "$verdict" "$detail" >"$dir/status"

  # Drop the objects of decided rows
  case "$verdict" in
    killed | survived) find "$dir/build/tests/obj" -mindepth 2 ! -name build.log ! -name status -delete 2>/dev/null ;;
  esac
  count_cpu "$dir/times"
  printf '%s\t%s\t%s\t%s\n' "$cpu" "$((SECONDS - start))" "$(wc -l <"$dir/tests.tsv")" \
    "$(tail -n 1 "$dir/tests.tsv" | cut -f2 | cut -d: -f1)" >"$dir/cpu"
  echo "$id $verdict ($((SECONDS - start)) s, $cpu s CPU): $(cut -c1-120 <<<"$detail")"
}

# Write the verdicts of the last full run into the status column
update_status() {
  local info=$out/run.info commit tree rows date
  [ -f "$info" ] && [ -f "$out/results.tsv" ] || {
    echo "FAIL mutants: no full run in $out, run make mutants first"
    return 1
  }
  read -r commit tree rows date <"$info"
  if [ "$rows" != all ]; then
    echo "FAIL mutants: the last run in $out ran only rows $rows, --update needs a full run"
    return 1
  fi
  if [ "$tree" != clean ]; then
    echo "FAIL mutants: rtl/ or dv/ had uncommitted changes during the last run, commit them and run make mutants again"
    return 1
  fi
  if ! diff -q <(rows "$table" | cut -f1 | sort) <(cut -f1 "$out/results.tsv" | sort) >/dev/null; then
    echo "FAIL mutants: the rows of $table differ from those of the last run, run make mutants again"
    return 1
  fi
  # Move the test that killed a row to the front of its own list, because the
  # row stops at its first kill and the others may need builds of their own
  awk -F '\t' -v OFS='\t' -v header="# status: make mutants at commit $commit on $date" '
    function killer_first(list, name, count, part, i, order) {
      count = split(list, part, ",")
      order = name
      for (i = 1; i <= count; i++) if (part[i] != name) order = order "," part[i]
      return ("," list ",") ~ ("," name ",") ? order : list
    }
    NR == FNR { verdict[$1] = $2; killer[$1] = ($2 == "killed") ? substr($3, 1, index($3, ":") - 1) : ""; next }
    /^# status: / { next }
    /^# id\t/ { print header }
    !/^#/ && ($1 in verdict) {
      $7 = verdict[$1]
      if ($6 != "-" && killer[$1] != "") $6 = killer_first($6, killer[$1])
    }
    { print }
  ' "$out/results.tsv" "$table" >"$out/table.tsv" && cp "$out/table.tsv" "$table" || return 1
  echo "mutants: status column of $table set from the run at commit $commit, each killing test first in its row"
}

case "${1:-}" in
  --one)
    run_one "$2"
    exit 0
    ;;
  --update)
    update_status
    exit
    ;;
  --repoint)
    shift
    python3 "$locate" repoint "$table" "$@"
    exit
    ;;
  "") ;;
  *)
    echo "usage: run.sh [--update | --repoint [ID=FILE:LINE ...]]"
    exit 1
    ;;
esac

[ -f "$table" ] || { echo "FAIL mutants: $table not found"; exit 1; }
[ -f "$mapping" ] || { echo "FAIL mutants: $mapping not found"; exit 1; }
declare -A waived=()
if [ -f "$waivers" ]; then
  while read -r id reason; do
    waived[$id]=$reason
  done < <(rows "$waivers")
fi
if [ ${#waived[@]} -gt 2 ]; then
  echo "FAIL mutants: ${#waived[@]} waivers in $waivers, at most 2 are allowed"
  exit 1
fi

# Note the commit, and whether rtl/ and dv/ differ from it
commit=$(git rev-parse --short HEAD 2>/dev/null || echo unknown)
tree=clean
[ "$commit" = unknown ] && tree=changed
[ -n "$(git status --porcelain -- rtl dv ':!dv/mutants' 2>/dev/null)" ] && tree=changed

# Find every row's line
mkdir -p "$out"
python3 "$locate" check "$table" >"$out/located.tsv" || {
  echo "FAIL mutants: cannot read $table"
  exit 1
}

# Select the rows of enabled units and fill in their tests
declare -A unit_tests=()
while read -r unit tests state; do
  [ "$state" = on ] && unit_tests[$unit]=$tests
done < <(rows "$mapping")
declare -A wanted=()
rows_wanted=${ROWS:-}
for id in ${rows_wanted//,/ }; do
  wanted[$id]=1
done
: >"$out/selected.tsv"
: >"$out/results.tsv"
declare -A early=()
while IFS=$'\t' read -r id file line old new tests _; do
  [ -n "${ROWS:-}" ] && [ -z "${wanted[$id]+set}" ] && continue
  IFS=$'\t' read -r _ place found_file found_line detail < <(awk -F '\t' -v id="$id" '$1 == id' "$out/located.tsv")
  unit=$(cut -d/ -f2 <<<"$file")
  [ "$tests" = - ] && [ -n "${unit_tests[$unit]+set}" ] && tests=${unit_tests[$unit]}
  missing=""
  for test in ${tests//,/ }; do
    awk -v name="$test" '$1 == name { found = 1 } END { exit !found }' dv/tests.list || missing="$missing $test"
  done
  if [ "$place" = gone ]; then
    early[$id]="gone	$detail"
  elif [ "$place" != ok ]; then
    early[$id]="stale	$detail"
  elif [ -z "${unit_tests[$unit]+set}" ]; then
    early[$id]="not run	unit $unit is off in $mapping"
  elif [ -n "$missing" ]; then
    early[$id]="no test	not in dv/tests.list:$missing"
  else
    printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$found_file" "$found_line" "$old" "$new" "$tests" >>"$out/selected.tsv"
    continue
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$old" "$new" "$tests" >>"$out/selected.tsv"
done < <(rows "$table")
total=$(rows "$table" | wc -l)
count=$(wc -l <"$out/selected.tsv")
for id in "${!wanted[@]}"; do
  grep -q -P "^$id\t" "$out/selected.tsv" || { echo "FAIL mutants: row $id is not in $table"; exit 1; }
done
echo "mutants: $count of $total rows selected, $((count - ${#early[@]})) to run, on $jobs jobs"
[ "$count" -eq 0 ] && { echo "FAIL mutants: no rows to run"; exit 1; }

# Build the mutants at a lower C++ optimization, through ccache when it is installed
objcache=""
if command -v ccache >/dev/null 2>&1; then
  objcache=",-MAKEFLAGS,OBJCACHE=ccache"
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
  export CCACHE_NOHASHDIR=1
else
  echo "mutants: ccache is not installed, every mutant compiles in full"
fi
fast="-MAKEFLAGS,OPT_FAST=$cxx_opt"
extra="-MAKEFLAGS,OPT_SLOW=$cxx_opt,-MAKEFLAGS,OPT_GLOBAL=$cxx_opt$objcache"

# Scale the wall-clock limits, so that a hung mutant meets its testbench's cycle
# watchdog, which is a kill, before the limit, which is not
default_timeout=$(sed -n 's/^default_timeout=\([0-9][0-9]*\)$/\1/p' dv/run_tests.sh)
[ -n "$default_timeout" ] || { echo "FAIL mutants: no default_timeout in dv/run_tests.sh"; exit 1; }
# Leave the clocked code of a row at the runner's -O1 when the row sets no
# OPT_FAST of its own. dv/tests.list sets -O0 for the testbenches whose runs are
# short, so the other rows run for longer than the clocked code takes to compile.
awk -v fast="$fast" -v extra="$extra" -v scale="$timeout_scale" -v def="$default_timeout" '
  { sub(/#.*/, "") }
  NF < 6 { next }
  $2 == "sv" && $5 ~ /OPT_FAST=/ { $5 = $5 "," fast }
  $2 == "sv" { $5 = ($5 == "-") ? extra : $5 "," extra }
  { $7 = (NF >= 7 ? $7 : def) * scale; print }
' dv/tests.list >"$out/tests.list"
echo "mutants: C++ at $cxx_opt${objcache:+ through ccache in $CCACHE_DIR}, clocked code at -O1 where dv/tests.list sets no OPT_FAST, time limits ${timeout_scale}x those of dv/tests.list"

# Check that the tests pass on the unchanged RTL
tests=$(awk -F '\t' -v skip="${!early[*]}" 'BEGIN { split(skip, list, " "); for (i in list) drop[list[i]] = 1 }
  !($1 in drop) { print $6 }' "$out/selected.tsv" | tr ',' '\n' | sort -u | paste -s -d,)
if [ -n "$tests" ]; then
  echo "mutants: baseline run of $tests"
  rm -rf "$out/baseline"
  COVERAGE=0 TEST_LIST=$out/tests.list OUT=$out/baseline FIGURES=$out/baseline/figures.txt TESTS=$tests \
    bash dv/run_tests.sh >"$out/baseline.log" 2>&1
  count_cpu "$out/times"
  baseline_cpu=$cpu
  echo "mutants: baseline done ($SECONDS s, $cpu s CPU)"
  if grep -q -v -P '\tPASS\t' "$out/baseline/results.tsv" 2>/dev/null || [ ! -s "$out/baseline/results.tsv" ]; then
    echo "FAIL mutants: the tests do not pass on the unchanged RTL, see $out/baseline.log"
    grep -v -P '\tPASS\t' "$out/baseline/results.tsv" 2>/dev/null | sed 's/^/  /'
    exit 1
  fi

  # Give every test a cycle watchdog derived from its own baseline, never above
  # the testbench's own limit. The runs are repeatable under their fixed seeds,
  # so a hung mutant meets the watchdog, which is a kill, soon after the point
  # where the unchanged RTL had finished.
  : >"$out/watchdogs.tsv"
  for test in ${tests//,/ }; do
    clocks=""
    read -r clocks limit < <(sed -n 's/^watchdog count \([0-9][0-9]*\) of \([0-9][0-9]*\)$/\1 \2/p' \
      "$out/baseline/$test/run.log" 2>/dev/null | tail -n 1)
    if [ -z "${clocks:-}" ]; then
      echo "mutants: $test prints no watchdog count, its mutants keep its testbench's own watchdog"
      continue
    fi
    watchdog=$((clocks * watchdog_scale + watchdog_margin))
    [ "$watchdog" -gt "$limit" ] && watchdog=$limit
    printf '%s\t%s\t%s\t%s\n' "$test" "$clocks" "$limit" "$watchdog" >>"$out/watchdogs.tsv"
  done
  awk -v OFS='\t' 'FILENAME == ARGV[1] { watchdog[$1] = $4; next }
    ($1 in watchdog) { $6 = ($6 == "-" ? "" : $6 ",") "+watchdog=" watchdog[$1] }
    { print }' "$out/watchdogs.tsv" "$out/tests.list" >"$out/tests.list.tmp" &&
    mv "$out/tests.list.tmp" "$out/tests.list" || { echo "FAIL mutants: cannot set the watchdogs in $out/tests.list"; exit 1; }
  echo "mutants: $(wc -l <"$out/watchdogs.tsv") tests run to a watchdog of ${watchdog_scale}x their baseline clocks plus $watchdog_margin (list in $out/watchdogs.tsv)"

  # Run the mutants
  for id in $(cut -f1 "$out/selected.tsv"); do
    [ -n "${early[$id]+set}" ] || echo "$id"
  done | xargs -P "$jobs" -n 1 bash "$0" --one
fi

# Report every row
declare -A counts=()
failures=()
echo
printf '%-5s %-10s %-34s %s\n' id status "file:line" "old -> new"
while IFS=$'\t' read -r id file line old new tests; do
  if [ -n "${early[$id]+set}" ]; then
    IFS=$'\t' read -r verdict detail <<<"${early[$id]}"
  elif ! IFS=$'\t' read -r verdict detail <"$out/$id/status" 2>/dev/null; then
    verdict=undecided
    detail="no status from the mutant run, see $out/$id/run.log"
  fi
  if [ "$verdict" = survived ] && [ -n "${waived[$id]+set}" ]; then
    verdict=waived
  elif [ "$verdict" = killed ] && [ -n "${waived[$id]+set}" ]; then
    echo "note: $id is killed, its waiver in $waivers is no longer needed"
  fi
  counts[$verdict]=$((${counts[$verdict]:-0} + 1))
  case "$verdict" in
    killed | waived) ;;
    *) failures+=("$id $verdict: $file:$line, $detail") ;;
  esac
  printf '%s\t%s\t%s\n' "$id" "$verdict" "$detail" >>"$out/results.tsv"
  printf '%-5s %-10s %-34s %s -> %s\n' "$id" "$verdict" "$file:$line" "$old" "$new"
done <"$out/selected.tsv"

# List the mutants by CPU time, with the number of tests run and the last one
if [ -n "${baseline_cpu:-}" ]; then
  echo
  echo "mutants: CPU time of each mutant (s), baseline $baseline_cpu s:"
  printf '  %-5s %7s %7s %6s  %s\n' id CPU wall tests "last test"
  for id in $(cut -f1 "$out/selected.tsv"); do
    [ -n "${early[$id]+set}" ] && continue
    [ -f "$out/$id/cpu" ] && printf '%s\t%s\n' "$id" "$(cat "$out/$id/cpu")"
  done | sort -t $'\t' -k2,2nr -k1,1 | awk -F '\t' '
    { printf "  %-5s %7d %7d %6d  %s\n", $1, $2, $3, $4, $5; cpu += $2 }
    END { printf "  %-5s %7d\n", "all", cpu }'
fi

# Record what was run for --update
if [ "$tree" = clean ] && ! git diff --quiet "$commit" -- rtl dv ':!dv/mutants' 2>/dev/null; then
  tree=changed
fi
printf '%s %s %s %s\n' "$commit" "$tree" "${ROWS:-all}" "$(date -u +%Y-%m-%d)" >"$out/run.info"

echo
summary=""
for verdict in killed waived survived undecided "no build" stale gone "no test" "not run"; do
  summary="$summary, ${counts[$verdict]:-0} $verdict"
done
echo "mutants: ${summary#, } (results in $out/results.tsv)"
if [ ${#failures[@]} -gt 0 ]; then
  echo "FAIL mutants: ${#failures[@]} rows are neither killed nor waived:"
  printf '  %s\n' "${failures[@]}"
  [ $((${counts[stale]:-0} + ${counts[gone]:-0})) -gt 0 ] &&
    echo "run dv/mutants/run.sh --repoint to set stale rows on their lines, a gone row leaves $table"
  [ "${counts["no build"]:-0}" -gt 0 ] && echo "a row that does not build leaves $table"
  exit 1
fi
echo "PASS mutants"
