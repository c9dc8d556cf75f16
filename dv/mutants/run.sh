#!/usr/bin/env bash
# Mutation testing
set -uo pipefail

table=dv/mutants/mutants.tsv
mapping=dv/mutants/unit_tests.tsv
waivers=dv/mutants/waivers.tsv
out=build/mutants
jobs=${JOBS:-$(nproc)}
export PYDEPS=${PYDEPS:-$PWD/build/pydeps}

rows() {
  grep -v -E '^(#|[[:space:]]*$)' "$1"
}

# Run one mutant in its own copy of rtl/ and dv/
run_one() {
  local id=$1 file line old new tests dir results verdict detail
  IFS=$'\t' read -r _ file line old new tests _ < <(awk -F '\t' -v id="$id" '$1 == id' "$out/selected.tsv")
  dir="$out/$id"
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl dv "$dir/"

  # Apply the change where the old text still stands, at the drawn line or,
  # when edits above it have moved it, at the nearest line with the same text
  if ! OLD=$old NEW=$new awk -v n="$line" '
      { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text); body[NR] = $0; trimmed[NR] = text }
      END {
        best = 0
        for (i = 1; i <= NR; i++)
          if (trimmed[i] == ENVIRON["OLD"] && (best == 0 || (i > n ? i - n : n - i) < (best > n ? best - n : n - best)))
            best = i
        if (best == 0) exit 1
        for (i = 1; i <= NR; i++) {
          if (i == best) {
            at = index(body[i], ENVIRON["OLD"])
            body[i] = substr(body[i], 1, at - 1) ENVIRON["NEW"] substr(body[i], at + length(ENVIRON["OLD"]))
          }
          print body[i]
        }
      }
    ' "$file" >"$dir/$file.mutant"; then
    printf 'stale\told text not found in the file (drawn at line %s)\n' "$line" >"$dir/status"
  else
    mv "$dir/$file.mutant" "$dir/$file"
    for test in ${tests//,/ }; do
      if ! awk -v name="$test" '$1 == name { found = 1 } END { exit !found }' dv/tests.list; then
        printf 'no test\t%s is not in dv/tests.list\n' "$test" >"$dir/status"
        echo "$id no test: $test is not in dv/tests.list"
        return 0
      fi
    done
    (cd "$dir" && OUT=build/tests FIGURES=build/figures.txt TESTS=$tests JOBS=1 BUILD_JOBS=1 \
      bash dv/run_tests.sh >run.log 2>&1)
    results="$dir/build/tests/results.tsv"
    if grep -q -P '\tFAIL\t' "$results" 2>/dev/null; then
      verdict=killed
      detail=$(grep -m1 -P '\tFAIL\t' "$results" | awk -F '\t' '{ print $1 ": " $3 }')
    elif grep -q -P '\tNOBUILD\t' "$results" 2>/dev/null; then
      verdict="no build"
      detail=$(grep -m1 -P '\tNOBUILD\t' "$results" | cut -f3)
    elif [ -s "$results" ]; then
      verdict=survived
      detail="$tests passed"
    else
      verdict=killed
      detail="no result from the test runner, see $dir/run.log"
    fi
    printf '%s\t%s\n' "$verdict" "$detail" >"$dir/status"
  fi
  echo "$id $(cut -f1 "$dir/status"): $(cut -f2 "$dir/status" | cut -c1-120)"
}

case "${1:-}" in
  --one) run_one "$2"; exit 0 ;;
  --update) update=1 ;;
  *) update=0 ;;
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

# Select rows of enabled units and fill in their tests
declare -A unit_tests=()
while read -r unit tests state; do
  [ "$state" = on ] && unit_tests[$unit]=$tests
done < <(rows "$mapping")
mkdir -p "$out"
: >"$out/selected.tsv"
while IFS=$'\t' read -r id file line old new tests status; do
  unit=$(cut -d/ -f2 <<<"$file")
  [ -n "${unit_tests[$unit]+set}" ] || continue
  [ "$tests" = - ] && tests=${unit_tests[$unit]}
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$old" "$new" "$tests" "$status" >>"$out/selected.tsv"
done < <(rows "$table")
total=$(rows "$table" | wc -l)
count=$(wc -l <"$out/selected.tsv")
enabled=$(printf '%s\n' "${!unit_tests[@]}" | sort | paste -s -d ' ')
echo "mutants: $count of $total rows belong to enabled units (${enabled:-none})"
[ "$count" -eq 0 ] && exit 0

# Check that the tests pass on the unchanged RTL
tests=$(cut -f6 "$out/selected.tsv" | tr ',' '\n' | sort -u | paste -s -d,)
echo "mutants: baseline run of $tests"
OUT=$out/baseline FIGURES=$out/baseline/figures.txt TESTS=$tests bash dv/run_tests.sh >"$out/baseline.log" 2>&1
if grep -q -v -P '\tPASS\t' "$out/baseline/results.tsv" 2>/dev/null || [ ! -s "$out/baseline/results.tsv" ]; then
  echo "FAIL mutants: the tests do not pass on the unchanged RTL, see $out/baseline.log"
  grep -v -P '\tPASS\t' "$out/baseline/results.tsv" 2>/dev/null | sed 's/^/  /'
  exit 1
fi

# Run the mutants
cut -f1 "$out/selected.tsv" | xargs -P "$jobs" -n 1 bash "$0" --one

# Report every row
killed=0
survived=0
nobuild=0
notest=0
stale=0
waived_count=0
survivors=()
: >"$out/results.tsv"
echo
printf '%-5s %-9s %-34s %s\n' id status "file:line" "old -> new"
while IFS=$'\t' read -r id file line old new tests _; do
  IFS=$'\t' read -r verdict detail <"$out/$id/status" 2>/dev/null || { verdict=killed; detail="no status"; }
  case "$verdict" in
    killed) killed=$((killed + 1)) ;;
    "no build") nobuild=$((nobuild + 1)) ;;
    "no test") notest=$((notest + 1)) ;;
    stale) stale=$((stale + 1)) ;;
    survived)
      if [ -n "${waived[$id]+set}" ]; then
        verdict=waived
        waived_count=$((waived_count + 1))
      else
        survived=$((survived + 1))
        survivors+=("$id $file:$line ($tests)")
      fi
      ;;
  esac
  printf '%s\t%s\t%s\n' "$id" "$verdict" "$detail" >>"$out/results.tsv"
  printf '%-5s %-9s %-34s %s -> %s\n' "$id" "$verdict" "$file:$line" "$old" "$new"
done <"$out/selected.tsv"
echo
echo "mutants: $killed killed, $survived survived, $waived_count waived, $nobuild no build, $stale stale, $notest without a test (results in $out/results.tsv)"
if [ ${#survivors[@]} -gt 0 ]; then
  echo "survivors without a waiver:"
  printf '  %s\n' "${survivors[@]}"
fi
[ $((nobuild + stale)) -gt 0 ] && echo "rows that do not build or whose line is gone leave $table"

# Record the verdicts in the table's status column
if [ "$update" -eq 1 ]; then
  awk -F '\t' -v OFS='\t' 'NR == FNR { verdict[$1] = $2; next }
    !/^#/ && ($1 in verdict) { $7 = verdict[$1] } { print }' "$out/results.tsv" "$table" >"$out/table.tsv" &&
    cp "$out/table.tsv" "$table" && echo "mutants: status column of $table updated"
fi
[ "$notest" -gt 0 ] && echo "FAIL mutants: $notest rows name a test that is not in dv/tests.list"
[ "$survived" -eq 0 ] && [ "$notest" -eq 0 ]
