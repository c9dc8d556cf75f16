#!/usr/bin/env bash
# Full-size synthesis and timing by unit
set -uo pipefail
export TMPDIR=/tmp

root=$(cd "$(dirname "$0")/.." && pwd)
flow_home=${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}
channels=${GBF_CHANNELS:-1024}
work=$root/build/synth
config=$root/syn/config.mk
limit=${SYNTH_LIMIT:-7200}
jobs=${SYNTH_JOBS:-3}
units=${UNITS:-lnk txd env reg seq cmp scv hlth wgt win das rxd}
big=${SYNTH_BIG:-wgt win das rxd}
step=${SYNTH_STEP:-all}
deadline=${SYNTH_DEADLINE:-}
summary=$work/summary.txt
run_start=${SYNTH_RUN_START:-$(date +%s)}
export SYNTH_RUN_START=$run_start
commit=$(git -C "$root" rev-parse HEAD)
lines=$work/lines
mkdir -p "$work" "$lines"
# shellcheck source=syn/lib.sh
. "$root/syn/lib.sh"

flow=(make -C "$flow_home" --no-print-directory DESIGN_CONFIG="$config" WORK_HOME="$work"
  FLOW_VARIANT="$channels" GBF_CHANNELS="$channels" NUM_CORES=1)

# Write one summary line for a unit
record() {
  printf '%-8s %8s %12s %6s %10s %12s %s\n' "$@" >"$lines/$top"
}

# Shorten the limit to end at the deadline
shorten_limit() {
  [ -n "$deadline" ] || return 0
  local end
  end=$(date -u -d "$deadline" +%s)
  # A clock time earlier than the start of the run means the next day
  [ "$end" -lt "$run_start" ] && end=$((end + 86400))
  local left=$((end - $(date +%s)))
  [ $left -lt "$limit" ] && limit=$left
  if [ "$limit" -le 0 ]; then
    echo "synth: $top not finished by $deadline"
    record "$top" - - - - - "FAIL not finished by $deadline"
    return 1
  fi
}

# Synthesize and time one unit
run_unit() {
  local unit=$1
  top=gbf_$unit
  local source=$root/rtl/$unit/$top.v
  local log=$work/$top.synth.log
  local report=$work/$top.timing.rpt
  local netlist=$work/results/asap7/$top/$channels/1_2_yosys.v
  local start status signal verdict

  if [ ! -f "$source" ]; then
    echo "synth: $top has no source"
    record "$top" - - - - - "FAIL no source"
    return 1
  fi

  shorten_limit || return 1

  # Synthesize with the macros as black boxes from their Liberty files
  if [ "$step" != timing ]; then
    echo "synth: $top, synthesis started (limit $limit s, log in ${log#"$root"/})"
    start=$(date +%s)
    "${flow[@]}" DESIGN_NAME="$top" clean_synth >/dev/null 2>&1
    timeout -k 60 "$limit" "${flow[@]}" DESIGN_NAME="$top" synth >"$log" 2>&1
    status=$?
    if [ $status -eq 124 ] || [ $status -eq 137 ]; then
      echo "synth: $top did not finish within $limit s"
      record "$top" - - - - - "FAIL not finished in $limit s${deadline:+ (deadline $deadline)}"
      return 1
    fi
    signal=$(sed -n 's/^Command terminated by signal \([0-9]*\)$/\1/p' "$log" | head -n 1)
    if [ -n "$signal" ]; then
      echo "synth: $top, Yosys was stopped by signal $signal after $(($(date +%s) - start)) s"
      record "$top" - - - - - "FAIL not finished, stopped by signal $signal"
      return 1
    fi
    if [ $status -ne 0 ] || [ ! -f "$netlist" ]; then
      echo "synth: $top, synthesis failed"
      grep -E -m 10 'ERROR|Error' "$log" | sed 's/^/  /'
      record "$top" - - - - - "FAIL synthesis"
      return 1
    fi
    echo "synth: $top, synthesis took $(($(date +%s) - start)) s"
  fi
  if [ ! -f "$netlist" ]; then
    echo "synth: $top has no netlist to time"
    record "$top" - - - - - "FAIL no netlist"
    return 1
  fi

  # Time the netlist at the slow corner
  shorten_limit || return 1
  start=$(date +%s)
  time_netlist "$top" "$netlist" "$report" "$limit"
  status=$?
  if [ $status -eq 2 ]; then
    echo "synth: $top, timing did not finish within $limit s"
    record "$top" - - - - - "FAIL timing not finished in $limit s"
    return 1
  fi
  echo "synth: $top, timing took $(($(date +%s) - start)) s"
  if [ $status -ne 0 ] || timing_incomplete "$report"; then
    echo "synth: $top, timing report is incomplete or has a setup problem (${report#"$root"/})"
    record "$top" "${timing_cells:--}" "${timing_area:--}" "${timing_macros:--}" "${timing_wns:--}" \
      "${timing_tns:--}" "FAIL timing report"
    return 1
  fi
  verdict=PASS
  if [ "$timing_unconstrained" -ne 0 ]; then
    verdict="FAIL $timing_unconstrained ports without delay"
  elif slack_negative "$timing_wns"; then
    verdict="FAIL setup, $timing_path"
  fi
  echo "synth: $top, $timing_cells cells, $timing_area um2, $timing_macros macros," \
    "worst setup slack $timing_wns ps, TNS $timing_tns ps ($verdict)"
  record "$top" "$timing_cells" "$timing_area" "$timing_macros" "$timing_wns" "$timing_tns" "$verdict"
  [ "$verdict" = PASS ]
}

case "${1:-}" in
  --unit)
    run_unit "$2"
    exit $?
    ;;
esac

# Sort the units into the small ones, run one after another, and the big ones,
# run side by side on the other cores
small_units=()
big_units=()
for unit in $units; do
  rm -f "$lines/gbf_$unit"
  if [[ " $big " == *" $unit "* ]] && [ "$jobs" -gt 1 ]; then
    big_units+=("$unit")
  else
    small_units+=("$unit")
  fi
done
echo "synth: $channels-channel build at commit $commit"
echo "synth: small units ${small_units[*]:-none} one at a time, big units ${big_units[*]:-none} $((jobs - 1)) at a time"

# Run both queues
for unit in "${small_units[@]}"; do
  bash "$0" --unit "$unit"
done &
if [ ${#big_units[@]} -gt 0 ]; then
  printf '%s\n' "${big_units[@]}" | xargs -P "$((jobs - 1))" -I {} bash "$0" --unit {} &
fi
wait

# Collect the summary, and fail a unit without a line
{
  echo "$channels-channel build, slow corner, clk 3125 ps, lnk_clk 2941 ps, commit $commit"
  printf '%-8s %8s %12s %6s %10s %12s %s\n' unit cells "area (um2)" macros "wns (ps)" "tns (ps)" result
} >"$summary"
failed=0
for unit in $units; do
  top=gbf_$unit
  if [ -f "$lines/$top" ]; then
    cat "$lines/$top" >>"$summary"
    grep -q ' PASS$' "$lines/$top" || failed=1
  else
    record "$top" - - - - - "FAIL no result"
    cat "$lines/$top" >>"$summary"
    failed=1
  fi
done

echo "synth: summary in ${summary#"$root"/}"
cat "$summary"
if [ $failed -ne 0 ]; then
  echo "FAIL synth: a unit missed timing, did not finish or did not synthesize"
  exit 1
fi
echo "PASS synth"
