#!/usr/bin/env bash
# Unit synthesis and timing at the slow corner
set -uo pipefail
export TMPDIR=/tmp

root=$(cd "$(dirname "$0")/.." && pwd)
flow_home=${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}
work=$root/build/timing
config=$root/syn/config.mk
limit=${SYNTH_LIMIT:-1200}
cores=${NUM_CORES:-2}
units=${UNITS:-lnk wgt win txd rxd das env reg seq cmp hlth scv}
variant=64
step=${SYNTH_STEP:-all}
summary=$work/summary.txt
mkdir -p "$work"
# shellcheck source=syn/lib.sh
. "$root/syn/lib.sh"

flow=(make -C "$flow_home" --no-print-directory DESIGN_CONFIG="$config" WORK_HOME="$work"
  FLOW_VARIANT=$variant GBF_CHANNELS=64 NUM_CORES="$cores")

# Add one line to the summary
record() {
  printf '%-8s %8s %6s %10s %12s %s\n' "$@" >>"$summary"
}

# Synthesize and time one unit, then add its line to the summary
run_unit() {
  local unit=$1 top=gbf_$1
  local source=$root/rtl/$unit/$top.v
  local log=$work/$top.synth.log
  local report=$work/$top.timing.rpt
  local netlist=$work/results/asap7/$top/$variant/1_2_yosys.v
  local start verdict

  if [ ! -f "$source" ]; then
    echo "synth-units: $top has no source, skipped"
    record "$top" - - - - "no source"
    return 0
  fi
  if head -n 1 "$source" | grep -q STUB; then
    echo "synth-units: $top is a stub, skipped"
    record "$top" - - - - "stub"
    return 0
  fi

  # Synthesize
  if [ "$step" = timing ]; then
    echo "synth-units: $top, timing the netlist already in ${netlist#"$root"/}"
    [ -f "$netlist" ] || {
      echo "synth-units: $top has no netlist to time"
      record "$top" - - - - "FAIL no netlist"
      return 1
    }
  else
    echo "synth-units: $top, synthesis (limit $limit s, log in ${log#"$root"/})"
    start=$(date +%s)
    "${flow[@]}" DESIGN_NAME="$top" clean_synth >/dev/null 2>&1
    timeout -k 30 "$limit" "${flow[@]}" DESIGN_NAME="$top" synth >"$log" 2>&1
    local status=$?
    if [ $status -eq 124 ] || [ $status -eq 137 ]; then
      echo "synth-units: $top ran past $limit s and was stopped"
      record "$top" - - - - "FAIL timeout"
      return 1
    fi
    if [ $status -ne 0 ] || [ ! -f "$netlist" ]; then
      echo "synth-units: $top, synthesis failed"
      grep -E -m 10 'ERROR|Error' "$log" | sed 's/^/  /'
      record "$top" - - - - "FAIL synthesis"
      return 1
    fi
    echo "synth-units: $top, synthesis took $(($(date +%s) - start)) s"
  fi

  # Buffer, size and time the netlist at the slow corner
  if ! time_netlist "$top" "$netlist" "$report" 0; then
    echo "synth-units: $top, timing report is incomplete (${report#"$root"/})"
    record "$top" - - - - "FAIL timing report"
    return 1
  fi
  verdict=PASS
  slack_negative "$timing_wns" && verdict=FAIL
  local crossing
  crossing=$(crossing_problem)
  if [ -n "$crossing" ]; then
    verdict=FAIL
    echo "synth-units: $top, $crossing"
  elif [ -n "$timing_crossing" ]; then
    echo "synth-units: $top, worst crossing path $timing_crossing"
  fi
  echo "synth-units: $top, $timing_cells cells, $timing_macros macros, worst setup slack $timing_wns ps, TNS $timing_tns ps ($verdict)"
  record "$top" "$timing_cells" "$timing_macros" "$timing_wns" "$timing_tns" "$verdict"
  [ "$verdict" = PASS ]
}

: >"$summary"
record unit cells macros "wns (ps)" "tns (ps)" result
failed=0
for unit in $units; do
  run_unit "$unit" || failed=1
done

echo "synth-units: summary at 3125 ps, slow corner"
cat "$summary"
if [ $failed -ne 0 ]; then
  echo "FAIL synth-units: a unit missed timing or did not synthesize"
  exit 1
fi
echo "PASS synth-units"
