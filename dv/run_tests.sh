#!/usr/bin/env bash
# Regression runner
set -uo pipefail

list=${TEST_LIST:-dv/tests.list}
known_list=${KNOWN_ISSUES:-dv/known_issues.list}
out=${OUT:-build/tests}
figures=${FIGURES:-build/figures.txt}
jobs=${JOBS:-$(nproc)}
build_jobs=${BUILD_JOBS:-2}
waivers=dv/lint/waivers.vlt
default_timeout=900
build_timeout=${BUILD_TIMEOUT:-3600}
coverage=${COVERAGE:-1}
opt_fast=${CXX_OPT:--O1}
opt_slow=${CXX_OPT:--O0}
pydeps=${PYDEPS:-$PWD/build/pydeps}

# Reuse compiled objects through ccache, which saves most of a rebuild after a
# one-line change (mutants) and the Verilator runtime in every build
if [ -z "${OBJCACHE+set}" ] && command -v ccache >/dev/null 2>&1; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
  export CCACHE_SLOPPINESS=${CCACHE_SLOPPINESS:-pch_defines,time_macros,include_file_mtime,include_file_ctime}
fi
export PYTHONPATH="$pydeps${PYTHONPATH:+:$PYTHONPATH}"

split_args() {
  [ "$1" = "-" ] || tr ',' '\n' <<<"$1"
}

# Tell whether a row's Verilator arguments hold nocoverage
nocoverage_row() {
  [[ ",$1," == *,nocoverage,* ]]
}

plan_field() {
  awk -F '\t' -v key="$1" -v col="$2" '$1 == key { print $col; exit }' "$out/plan.tsv"
}

# Run a command and leave its CPU and wall seconds in a file
timed() {
  local file=$1
  shift
  if [ -x /usr/bin/time ]; then
    /usr/bin/time -f '%U %S %e' -o "$file" "$@"
  else
    "$@"
  fi
}

# Build one Verilator model shared by every test with the same file list, top and arguments
build_one() {
  local key=$1 dir="$out/obj/$1" line name filelist top vargs timeout start status
  line=$(awk -F '\t' -v key="$key" '$8 == key { print; exit }' "$out/plan.tsv")
  IFS=$'\t' read -r name _ filelist top vargs _ timeout _ <<<"$line"

  # Give every build at least the build limit, because a loaded machine
  # builds the top-level testbenches slowly
  [ "$timeout" -lt "$build_timeout" ] && timeout=$build_timeout
  rm -rf "$dir"
  mkdir -p "$dir"
  start=$SECONDS
  if [ ! -f "$filelist" ]; then
    echo "missing file list $filelist" >"$dir/status"
  else
    local args=(-MAKEFLAGS "OPT_FAST=$opt_fast" -MAKEFLAGS "OPT_SLOW=$opt_slow") row=() item
    mapfile -t row < <(split_args "$vargs")
    for item in "${row[@]}"; do
      [ "$item" = nocoverage ] || args+=("$item")
    done
    [ "$coverage" = 1 ] && ! nocoverage_row "$vargs" && args+=(--coverage-line --coverage-user)
    timed "$dir/cpu" timeout -k 10 "$timeout" verilator --binary --timing --assert -Wall \
      --x-assign unique --x-initial unique --timescale 1ps/1ps -j "$build_jobs" --output-groups 0 \
      --Mdir "$dir" -o sim --top-module "$top" "$waivers" -f "$filelist" "${args[@]}" \
      >"$dir/build.log" 2>&1 </dev/null
    status=$?
    if [ $status -eq 0 ] && [ -x "$dir/sim" ]; then
      # Drop the generated C++, objects and precompiled headers, about 300 MB
      # for a top-level build, so that a full run fits a small disk
      [ "${KEEP_OBJECTS:-0}" = 1 ] || find "$dir" -mindepth 1 -maxdepth 1 ! -name sim ! -name build.log \
        ! -name cpu -delete
      echo ok >"$dir/status"
    elif [ $status -eq 124 ] || [ $status -eq 137 ]; then
      echo "build timed out after $timeout s" >"$dir/status"
    else
      echo "build failed ($(grep -m1 -E '^%(Error|Warning)' "$dir/build.log" | cut -c1-160))" >"$dir/status"
    fi
  fi
  echo "build  $top for $name: $(cat "$dir/status") ($((SECONDS - start)) s)"
}

# Run one test and leave its verdict in result
run_one() {
  local name=$1 dir="$out/$1" kind filelist top vargs plusargs timeout key status reason start verdict
  IFS=$'\t' read -r _ kind filelist top vargs plusargs timeout key \
    < <(awk -F '\t' -v name="$name" '$1 == name { print; exit }' "$out/plan.tsv")
  rm -rf "$dir"
  mkdir -p "$dir"
  local args=()
  mapfile -t args < <(split_args "$plusargs")

  # Keep the case files of a run in its own folder, so that runs into other
  # folders never share them
  args=("${args[@]/#+case=build\/tests\//+case=$out/}")
  start=$SECONDS
  verdict=FAIL
  reason=""
  if [ "$kind" = sv ]; then
    local build_status waited=0

    # Wait for the build, which runs in another job
    while [ ! -f "$out/obj/$key/status" ] && [ $waited -lt "${BUILD_WAIT:-$build_timeout}" ]; do
      sleep 5
      waited=$((waited + 5))
    done
    start=$SECONDS
    build_status=$(cat "$out/obj/$key/status" 2>/dev/null || echo "no build")
    if [ "$build_status" != ok ]; then
      verdict=NOBUILD
      reason=$build_status
      [ -f "$out/obj/$key/build.log" ] && reason="$reason, see $out/obj/$key/build.log"
    else
      [ "$coverage" = 1 ] && ! nocoverage_row "$vargs" && args+=("+verilator+coverage+file+$dir/coverage.dat")
      timed "$dir/cpu" timeout -k 10 "$timeout" "$out/obj/$key/sim" +verilator+rand+reset+2 \
        "+verilator+seed+${SEED:-1}" ${SEED:+"+seed=$SEED"} "+test=$name" "${args[@]}" \
        >"$dir/run.log" 2>&1 </dev/null
      status=$?
    fi
  elif [ ! -f "$filelist" ]; then
    reason="missing script $filelist"
  else
    timed "$dir/cpu" timeout -k 10 "$timeout" python3 "$filelist" "${args[@]}" >"$dir/run.log" 2>&1 </dev/null
    status=$?
  fi

  # Judge by exit status and the closing line
  if [ -z "$reason" ] && [ "$verdict" = FAIL ]; then
    if [ "$status" -eq 124 ] || [ "$status" -eq 137 ]; then
      reason="timed out after $timeout s"
    elif grep -q -E '^FAIL ' "$dir/run.log"; then
      reason=$(grep -m1 -E '^FAIL ' "$dir/run.log" | sed -E "s/^FAIL [^:]*:? ?//" | cut -c1-200)
    elif [ "$status" -ne 0 ]; then
      reason="exit status $status"
    elif ! grep -q -E "^PASS ${name}[[:space:]]*\$" "$dir/run.log"; then
      reason="no line 'PASS $name' in the output"
    else
      verdict=PASS
    fi
  fi
  printf '%s\t%s\t%s\n' "$verdict" "$((SECONDS - start))" "$reason" >"$dir/result"
  if [ "$verdict" = PASS ]; then
    echo "PASS $name ($((SECONDS - start)) s)"
  else
    echo "FAIL $name: $reason"
  fi
}

case "${1:-}" in
  --build) build_one "$2"; exit 0 ;;
  --run) run_one "$2"; exit 0 ;;
esac

# Tag every process of this run through its environment. timeout puts each
# build and run in a process group of its own, and a stopped xargs leaves its
# jobs to init, so neither the group nor the tree finds them all.
RUN_TESTS_TAG="$$.$(date +%s%N)"
export RUN_TESTS_TAG

# List the live processes of this run other than this shell and the lister
run_processes() {
  local self=$BASHPID pid
  for pid in $(grep -lxzF "RUN_TESTS_TAG=$RUN_TESTS_TAG" /proc/[0-9]*/environ 2>/dev/null | cut -d/ -f3); do
    [ "$pid" != $$ ] && [ "$pid" != "$self" ] && [ -d "/proc/$pid" ] && echo "$pid"
  done
}

# End the builds and runs when stopped. timeout passes the TERM on to its
# group and kills it 10 s later, so wait a little longer before the KILL.
stop_run() {
  local signal=$1 number=$2 pids waited=0
  trap '' INT TERM
  pids=$(run_processes)
  echo "stopped by SIG$signal, ending $(wc -w <<<"$pids") processes of this run"
  [ -n "$pids" ] && kill -TERM $pids 2>/dev/null
  while [ -n "$(run_processes)" ] && [ $waited -lt 15 ]; do
    sleep 1
    waited=$((waited + 1))
  done
  pids=$(run_processes)
  if [ -n "$pids" ]; then
    echo "killing $(wc -w <<<"$pids") processes left after $waited s"
    kill -KILL $pids 2>/dev/null
  fi
  exit $((128 + number))
}
trap 'stop_run INT 2' INT
trap 'stop_run TERM 15' TERM

if [ ! -f "$list" ]; then
  echo "FAIL: test list $list not found"
  echo "0 passed, 1 failed"
  exit 1
fi
mkdir -p "$out" "$(dirname "$figures")"

# Read the test list into a plan
awk -v def="$default_timeout" '
  { sub(/#.*/, "") }
  NF == 0 { next }
  NF < 6 || NF > 7 || ($2 != "sv" && $2 != "py") || seen[$1]++ {
    printf "malformed line %d of the test list: %s\n", NR, $0 > "/dev/stderr"; bad = 1; next
  }
  { print $1 "\t" $2 "\t" $3 "\t" $4 "\t" $5 "\t" $6 "\t" (NF == 7 ? $7 : def) }
  END { exit bad }
' "$list" >"$out/plan.tsv.tmp" || { echo "FAIL: $list is malformed"; echo "0 passed, 1 failed"; exit 1; }

# Key every sv row by the MD5 of its file list, top and arguments. One process
# keys the whole list, because a fork per row costs about a second a run, and
# the mutant runner starts a run for every test of every row.
python3 - "$out/plan.tsv.tmp" >"$out/plan.tsv" <<'EOF' || { echo "FAIL: cannot key $list"; echo "0 passed, 1 failed"; exit 1; }
import hashlib
import sys

for line in open(sys.argv[1]):
    row = line.rstrip("\n").split("\t")
    key = hashlib.md5("|".join(row[2:5]).encode()).hexdigest()[:10] if row[1] == "sv" else "-"
    print("\t".join(row + [key]))
EOF

# Select tests
selected=()
missing=()
if [ -n "${TESTS:-}" ]; then
  IFS=',' read -r -a wanted <<<"$TESTS"
  for name in "${wanted[@]}"; do
    if [ -n "$(plan_field "$name" 1)" ]; then selected+=("$name"); else missing+=("$name"); fi
  done
else
  mapfile -t selected < <(cut -f1 "$out/plan.tsv")
fi
if [ $((${#selected[@]} + ${#missing[@]})) -eq 0 ]; then
  echo "FAIL: no tests in $list"
  echo "0 passed, 1 failed"
  exit 1
fi
echo "running ${#selected[@]} tests on $jobs jobs"

# Build the simulators, then run the tests. Start the top-level testbenches
# and the largest arrays first, and the tests with the longest time-outs
# first, because they set the critical path. Among equal time-outs the
# top-level tests go first, so that short unit tests fill the last slots.
keys=$(for name in "${selected[@]}"; do
  awk -F '\t' -v name="$name" '$1 == name && $8 != "-" {
    if (match($5, /GBF_ARRAY_ROWS=[0-9]+/)) rows = substr($5, RSTART + 15, RLENGTH - 15); else rows = 32
    if (match($5, /GBF_ARRAY_COLS=[0-9]+/)) cols = substr($5, RSTART + 15, RLENGTH - 15); else cols = 32
    print ($4 == "tb_top" ? 0 : 1) "\t" (100000 - rows * cols) "\t" $8
  }' "$out/plan.tsv"
done | sort -u | sort -k1,1n -k2,2n | cut -f3 | uniq)
# Keep a finished build only when the caller sets REUSE_BUILDS=1, because the
# key does not cover the sources. The mutant runner sets it between the tests
# of one mutant.
build_keys=""
for key in $keys; do
  if [ "${REUSE_BUILDS:-0}" = 1 ] && [ "$(cat "$out/obj/$key/status" 2>/dev/null)" = ok ] &&
    [ -x "$out/obj/$key/sim" ]; then
    echo "build  $key reused from an earlier run into $out"
    continue
  fi
  rm -f "$out/obj/$key/status"
  build_keys="$build_keys $key"
done
BUILD_WAIT=$(awk -F '\t' -v wait="$build_timeout" '$7 > wait { wait = $7 } END { print wait + 600 }' "$out/plan.tsv")
export BUILD_WAIT
{
  for key in $build_keys; do
    echo "--build $key"
  done
  for name in "${selected[@]}"; do
    printf '%s\t%s\t%s\n' "$(plan_field "$name" 7)" "$([ "$(plan_field "$name" 4)" = tb_top ] && echo 0 || echo 1)" "$name"
  done | sort -s -k1,1nr -k2,2n | cut -f3 | sed 's/^/--run /'
} | xargs -r -P "$jobs" -L 1 bash "$0" &

# Wait in the background, so that a stop runs its trap at once
wait $!

# Collect verdicts and figures
declare -A known
if [ -f "$known_list" ]; then
  while read -r name reason; do
    known[$name]=$reason
  done < <(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' "$known_list")
fi
passed=0
failed=0
failures=()
known_failed=()
known_passed=()
: >"$figures"
: >"$out/results.tsv"
for name in "${missing[@]}"; do
  failed=$((failed + 1))
  failures+=("FAIL $name: not in $list")
  printf '%s\tFAIL\tnot in the test list\n' "$name" >>"$out/results.tsv"
done
for name in "${selected[@]}"; do
  IFS=$'\t' read -r verdict _ reason <"$out/$name/result" 2>/dev/null || { verdict=FAIL; reason="no result"; }
  printf '%s\t%s\t%s\n' "$name" "$verdict" "$reason" >>"$out/results.tsv"
  [ -f "$out/$name/run.log" ] && grep -E '^FIGURE' "$out/$name/run.log" | sed "s/^/$name  /" >>"$figures"
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    [ -n "${known[$name]+set}" ] && known_passed+=("$name")
  else
    failed=$((failed + 1))
    if [ -n "${known[$name]+set}" ]; then
      known_failed+=("$name: ${known[$name]}")
    else
      failures+=("FAIL $name: $reason")
    fi
  fi
done

# Sum the CPU and wall seconds of the builds and runs
cpu_of() {
  tail -n 1 "$1" 2>/dev/null | awk 'NF == 3 { printf "%.0f\t%.0f", $1 + $2, $3 }'
}
: >"$out/times.tsv"
for key in $build_keys; do
  t=$(cpu_of "$out/obj/$key/cpu")
  [ -n "$t" ] && printf 'build\t%s\t%s\t%s\n' "$key" "$t" "$(awk -F '\t' -v key="$key" '$8 == key { print $1; exit }' "$out/plan.tsv")" >>"$out/times.tsv"
done
for name in "${selected[@]}"; do
  t=$(cpu_of "$out/$name/cpu")
  [ -n "$t" ] && printf 'run\t%s\t%s\t%s\n' "$name" "$t" "$(plan_field "$name" 8)" >>"$out/times.tsv"
done

echo
echo "results in $out/results.tsv"
if [ -s "$out/times.tsv" ]; then
  awk -F '\t' '
    $1 == "build" { build_cpu += $3; build_wall[$2] = $4; first[$2] = $5 }
    $1 == "run" { run_cpu += $3; if ($4 > longest[$5]) longest[$5] = $4 }
    END {
      for (key in build_wall) if (build_wall[key] + longest[key] > path) { path = build_wall[key] + longest[key]; via = first[key] }
      printf "CPU time (user and system): builds %d s, runs %d s, in all %d s\n", build_cpu, run_cpu, build_cpu + run_cpu
      if (via != "") printf "longest build and test: %d s wall (the build of %s and its longest test)\n", path, via
    }' "$out/times.tsv"

  # List the builds and runs by CPU time, each build with the tests that share it
  echo "CPU time of each build (s):"
  printf '  %7s %7s  %s\n' CPU wall tests
  awk -F '\t' '
    $1 == "build" { cpu[$2] = $3; wall[$2] = $4 }
    $1 == "run" { tests[$5] = tests[$5] (tests[$5] == "" ? "" : " ") $2 }
    END { for (key in cpu) printf "%d\t%d\t%s\n", cpu[key], wall[key], tests[key] }
  ' "$out/times.tsv" | sort -t $'\t' -k1,1nr -k3,3 | awk -F '\t' '{ printf "  %7d %7d  %s\n", $1, $2, $3 }'
  echo "CPU time of each run (s):"
  printf '  %7s %7s  %s\n' CPU wall test
  awk -F '\t' '$1 == "run" { printf "%d\t%d\t%s\n", $3, $4, $2 }' "$out/times.tsv" |
    sort -t $'\t' -k1,1nr -k3,3 | awk -F '\t' '{ printf "  %7d %7d  %s\n", $1, $2, $3 }'
  echo "times in $out/times.tsv"
fi
if [ -s "$figures" ]; then
  echo "figures ($figures):"
  sed 's/^/  /' "$figures"
fi
if [ ${#known_failed[@]} -gt 0 ]; then
  echo "known issues (failed, listed in $known_list):"
  printf '  %s\n' "${known_failed[@]}"
fi
if [ ${#known_passed[@]} -gt 0 ]; then
  echo "listed as known issues but passed (remove from $known_list):"
  printf '  %s\n' "${known_passed[@]}"
fi
if [ ${#failures[@]} -gt 0 ]; then
  echo "failures:"
  printf '  %s\n' "${failures[@]}"
fi
echo "$passed passed, $failed failed"
[ ${#failures[@]} -eq 0 ]
