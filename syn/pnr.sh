#!/usr/bin/env bash
# Unit place and route
set -uo pipefail
export TMPDIR=/tmp

root=$(cd "$(dirname "$0")/.." && pwd)
flow_home=${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}
work=${PNR_WORK:-$root/build/pnr}
config=$root/syn/config.mk
units=${UNITS:-reg lnk hlth seq wgt das cmp env txd rxd scv win}
limit=${PNR_LIMIT:-10800}
cores=${NUM_CORES:-4}
step=${PNR_STEP:-all}
rows_set=${GBF_ARRAY_ROWS:-}
depth=${GBF_WIN_DEPTH:-}
summary=$work/summary.txt
commit=$(git -C "$root" rev-parse --short HEAD)
git -C "$root" diff --quiet HEAD -- rtl syn/config.mk syn/constraint.sdc syn/cts_repair.tcl syn/clock_sinks.tcl || commit="$commit+"
if [ -n "$rows_set" ] && [ "$rows_set" != 1 ] && [ "$rows_set" != 8 ]; then
  echo "FAIL pnr: GBF_ARRAY_ROWS must be 1 or 8"
  exit 1
fi
mkdir -p "$work"

# Add one line to the summary
record() {
  printf '%-9s %-6s %7s %6s %9s %5s %8s %8s %8s %8s %5s %7s %-8s %s\n' "$@" >>"$summary"
}

# Place and route one unit, then check its reports
run_unit() {
  local unit=$1 top=gbf_$1
  local source=$root/rtl/$unit/$top.v
  local variant=64 sizes=()
  local log=$work/$top.log report=$work/$top.check.rpt
  local start status minutes=- line libs_wc libs_bc left figure rows=$rows_set

  if [ ! -f "$source" ]; then
    echo "pnr: $top has no source"
    record "$top" - - - - - - - - - - - - "FAIL no source"
    return 1
  fi

  # Take the array of the unit's layout from the config unless it is given
  if [ -z "$rows" ]; then
    rows=$(make -C "$flow_home" --no-print-directory DESIGN_CONFIG="$config" GBF_CHANNELS=64 \
      DESIGN_NAME="$top" print-GBF_PNR_ARRAY_ROWS 2>/dev/null | sed -n 's/^GBF_PNR_ARRAY_ROWS: //p')
    if [ "$rows" != 1 ] && [ "$rows" != 8 ]; then
      echo "pnr: $top, the config gives no array of 1 or 8 rows (GBF_PNR_ARRAY_ROWS '$rows')"
      record "$top" - - - - - - - - - - - "$commit" "FAIL config"
      return 1
    fi
  fi
  if [ "$rows" != 1 ]; then
    variant+=_${rows}x$((64 / rows))
    sizes+=(GBF_ARRAY_ROWS="$rows")
  fi
  if [ -n "$depth" ]; then
    variant+=_d$depth
    sizes+=(GBF_WIN_DEPTH="$depth")
  fi
  local flow=(make -C "$flow_home" --no-print-directory DESIGN_CONFIG="$config" WORK_HOME="$work"
    FLOW_VARIANT="$variant" GBF_CHANNELS=64 NUM_CORES="$cores" DESIGN_NAME="$top" "${sizes[@]}")
  local results=$work/results/asap7/$top/$variant
  local logs=$work/logs/asap7/$top/$variant reports=$work/reports/asap7/$top/$variant

  # Run the flow from synthesis to the final report
  if [ "$step" != check ]; then
    echo "pnr: $top ($variant), flow log in ${log#"$root"/}, limit $limit s"
    start=$(date +%s)

    # Clean the results of an earlier run. The flow's clean_all leaves the
    # SDC of the floorplan and global route and the two pin placement
    # scripts, which their steps write again, so only databases, netlists,
    # parasitics, final files, stage logs and stage reports count as left.
    if ! "${flow[@]}" clean_all >"$work/$top.clean.log" 2>&1; then
      echo "pnr: $top, clean_all failed (${work#"$root"/}/$top.clean.log)"
      record "$top" "$variant" - - - - - - - - - - "$commit" "FAIL clean"
      return 1
    fi
    left=$(find "$results" "$logs" "$reports" -maxdepth 1 -type f \( -name '*.odb' -o -name '*.v' \
      -o -name '*.def' -o -name '*.spef' -o -name '*.gds' -o -name '*.oas' -o -name '6_*' \
      -o -name '[1-6]_*.log' -o -name '[1-6]_*.rpt' \) 2>/dev/null)
    if [ -n "$left" ]; then
      echo "pnr: $top, clean_all left stage results behind, ${left%%$'\n'*} and $(($(wc -l <<<"$left") - 1)) more"
      record "$top" "$variant" - - - - - - - - - - "$commit" "FAIL clean"
      return 1
    fi

    timeout -k 60 "$limit" "${flow[@]}" finish >"$log" 2>&1
    status=$?
    minutes=$((($(date +%s) - start + 30) / 60))
    echo "$minutes" >"$results.minutes"
    if [ $status -eq 124 ] || [ $status -eq 137 ]; then
      echo "pnr: $top ran past $limit s and was stopped"
      record "$top" "$variant" - - - - - - - - - "$minutes" "$commit" "FAIL not finished"
      return 1
    fi
    if [ $status -ne 0 ]; then
      echo "pnr: $top, flow failed after $minutes min"
      grep -E -m 10 'ERROR|Error' "$log" | sed 's/^/  /'
      record "$top" "$variant" - - - - - - - - - "$minutes" "$commit" "FAIL flow"
      return 1
    fi
    echo "pnr: $top, flow took $minutes min"
  elif [ -f "$results.minutes" ]; then
    minutes=$(cat "$results.minutes")
  fi

  # Check the routed design at both corners
  libs_wc=$("${flow[@]}" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
  libs_bc=$("${flow[@]}" print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')
  GBF_TOP=$top GBF_VARIANT=$variant GBF_COMMIT=$commit GBF_RESULTS=$results GBF_REPORTS=$reports \
    GBF_LOGS=$logs GBF_WC_LIBS=$libs_wc GBF_BC_LIBS=$libs_bc \
    openroad -no_init -no_splash -exit "$root/syn/pnr_check.tcl" >"$report" 2>&1
  status=$?
  line=$(sed -n "s/^== summary $top //p" "$report")
  {
    grep '^FAIL' "$report"
    grep -E '^(\[ERROR|Error|drc|unrouted|partially|no (min|max) delay|delay of port)' "$report"
  } | head -n 20 | sed 's/^/  /'
  if [ -z "$line" ]; then
    echo "pnr: $top, check did not finish (${report#"$root"/})"
    record "$top" "$variant" - - - - - - - - - "$minutes" "$commit" "FAIL check"
    return 1
  fi
  set -- $line
  local verdict=PASS
  if [ $status -ne 0 ] || ! grep -q "^PASS $top\$" "$report" || grep -q '^FAIL' "$report"; then
    verdict=FAIL
  fi
  if ! grep -q '^== latency .* registers [1-9]' "$report"; then
    echo "pnr: $top, check gave no clock latency of its registers"
    verdict=FAIL
  fi
  for figure in build die 'hold cts' 'hold grt' 'router iterations' 'router memory' 'flow minutes' delays; do
    if ! grep -q "^== $figure " "$report"; then
      echo "pnr: $top, check gave no $figure line"
      verdict=FAIL
    fi
  done
  record "$top" "$variant" "$2" "$4" "$6" "$8" "${10}" "${11}" "${13}" "${14}" "${16}" "$minutes" "$commit" "$verdict"
  echo "pnr: $top, $2 cells, slack WC ${10}/${11} BC ${13}/${14} ps, ${16} DRC ($verdict)"

  # Give the other figures of the check under the result
  sed -n 's/^== \(build\|die\|liberty\|delays\|reference\|latency\|hold\|router\|flow\) /  \1 /p' "$report" |
    tee -a "$summary"
  [ "$verdict" = PASS ]
}

[ -f "$summary" ] || record unit size cells macros "area um2" util "WC setup" "WC hold" "BC setup" "BC hold" DRC minutes commit result
failed=0
for unit in $units; do
  run_unit "$unit" || failed=1
done

echo "pnr: summary in ${summary#"$root"/}"
cat "$summary"
if [ $failed -ne 0 ]; then
  echo "FAIL pnr: a unit did not pass"
  exit 1
fi
echo "PASS pnr"
