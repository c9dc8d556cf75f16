#!/usr/bin/env bash
# Whole-top synthesis and timing
set -uo pipefail
export TMPDIR=/tmp

root=$(cd "$(dirname "$0")/.." && pwd)
flow_home=${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}
work=$root/build/top
config=$root/syn/config.mk
limit=${SYNTH_LIMIT:-7200}
cores=${NUM_CORES:-4}
step=${SYNTH_STEP:-all}
top=gbf_top
variant=64
netlist=${SYNTH_TOP_NETLIST:-$work/results/asap7/$top/$variant/1_2_yosys.v}
log=$work/$top.synth.log
report=$work/$top.timing.rpt
summary=$work/summary.txt
commit=$(git -C "$root" rev-parse HEAD)
mkdir -p "$work"
# shellcheck source=syn/lib.sh
. "$root/syn/lib.sh"

flow=(make -C "$flow_home" --no-print-directory DESIGN_CONFIG="$config" WORK_HOME="$work"
  FLOW_VARIANT=$variant GBF_CHANNELS=64 NUM_CORES="$cores")

# Write the summary and stop
finish() {
  {
    echo "64-channel $top, slow corner, clk 3125 ps, lnk_clk 2941 ps, commit $commit"
    printf '%-28s %s\n' netlist "${netlist#"$root"/}" cells "${timing_cells:--}" macros "${timing_macros:--}" "area (um2)" "${timing_area:--}" \
      "worst setup slack (ps)" "${timing_wns:--}" "tns (ps)" "${timing_tns:--}" \
      "worst path" "${timing_path:--}" "worst path between units" "${unit_path:--}" result "$1"
  } >"$summary"
  echo "synth-top: summary in ${summary#"$root"/}"
  cat "$summary"
  if [ "$1" != PASS ]; then
    echo "FAIL synth-top: $1"
    exit 1
  fi
  echo "PASS synth-top"
  exit 0
}

echo "synth-top: 64-channel $top at commit $commit"

# Synthesize the whole top as one netlist
if [ "$step" = timing ]; then
  echo "synth-top: timing the netlist in ${netlist#"$root"/}"
  [ -f "$netlist" ] || finish "no netlist"
else
  echo "synth-top: synthesis started on $cores cores (limit $limit s, log in ${log#"$root"/})"
  start=$(date +%s)
  "${flow[@]}" DESIGN_NAME=$top clean_synth >/dev/null 2>&1
  timeout -k 60 "$limit" "${flow[@]}" DESIGN_NAME=$top synth >"$log" 2>&1
  status=$?
  if [ $status -eq 124 ] || [ $status -eq 137 ]; then
    finish "synthesis not finished in $limit s"
  fi
  signal=$(sed -n 's/^Command terminated by signal \([0-9]*\)$/\1/p' "$log" | head -n 1)
  [ -z "$signal" ] || finish "synthesis stopped by signal $signal"
  if [ $status -ne 0 ] || [ ! -f "$netlist" ]; then
    grep -E -m 10 'ERROR|Error' "$log" | sed 's/^/  /'
    finish "synthesis failed"
  fi
  echo "synth-top: synthesis took $(($(date +%s) - start)) s"
fi
if [ "$step" = synth ]; then
  echo "synth-top: netlist in ${netlist#"$root"/}, timing left out (SYNTH_STEP=synth)"
  exit 0
fi

# Buffer, size and time the netlist at the slow corner, and find the worst
# path between two units
echo "synth-top: timing started (limit $limit s, report in ${report#"$root"/})"
start=$(date +%s)
TIMING_THREADS=$cores time_netlist $top "$netlist" "$report" "$limit" "$root/syn/top_timing.tcl"
status=$?
[ $status -eq 2 ] && finish "timing not finished in $limit s"
echo "synth-top: timing took $(($(date +%s) - start)) s"
unit_path=$(sed -n 's/^== worst unit path //p' "$report")
if [ $status -ne 0 ] || timing_incomplete "$report" || [ -z "$unit_path" ]; then
  finish "timing report is incomplete or has a setup problem"
fi
echo "synth-top: $timing_cells cells, $timing_area um2, $timing_macros macros," \
  "worst setup slack $timing_wns ps, TNS $timing_tns ps"
echo "synth-top: worst path between units $unit_path"
[ "$timing_unconstrained" -eq 0 ] || finish "$timing_unconstrained ports without delay"
slack_negative "$timing_wns" && finish "setup, $timing_path"
finish PASS
