#!/usr/bin/env bash
# Whole-top synthesis and timing
set -uo pipefail
export TMPDIR=/tmp

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1
work=$root/build/top
config=$root/syn/config.mk
limit=${SYNTH_LIMIT:-7200}
cores=${NUM_CORES:-4}
step=${SYNTH_STEP:-all}
top=gbf_top
variant=64
flow_netlist=$work/results/asap7/$top/$variant/1_2_yosys.v
netlist=${SYNTH_TOP_NETLIST:-$flow_netlist}
record=$work/netlist.txt
sources="rtl syn/config.mk syn/constraint.sdc"
log=$work/$top.synth.log
report=$work/$top.timing.rpt
summary=$work/summary.txt
commit=$(git -C "$root" rev-parse --short HEAD 2>/dev/null || echo unknown)
git -C "$root" diff --quiet HEAD -- $sources 2>/dev/null || commit="$commit+"
origin=-
synth_seconds=-
timing_seconds=-
mkdir -p "$work"
# shellcheck source=syn/lib.sh
. "$root/syn/lib.sh"

flow=(make -C "${FLOW_HOME:-}" --no-print-directory DESIGN_CONFIG="$config" WORK_HOME="$work"
  FLOW_VARIANT=$variant GBF_CHANNELS=64 NUM_CORES="$cores")

# Write the summary and stop
finish() {
  {
    echo "64-channel $top, slow corner, clk 3125 ps, lnk_clk 2941 ps, commit $commit"
    printf '%-28s %s\n' netlist "${netlist#"$root"/}" "netlist made" "$origin" \
      "synthesis (s)" "$synth_seconds" "timing (s)" "$timing_seconds" \
      cells "${timing_cells:--}" macros "${timing_macros:--}" "area (um2)" "${timing_area:--}" \
      "worst setup slack (ps)" "${timing_wns:--}" "tns (ps)" "${timing_tns:--}" \
      "worst path" "${timing_path:--}" "worst path between units" "${unit_path:--}" \
      "worst crossing path" "${timing_crossing:--}" \
      "registers outside units" "${outside:--}" result "$1"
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

# Digest the files and folders given
digest_of() {
  find "$@" -type f -print0 | sort -z | xargs -0 md5sum | md5sum | cut -d ' ' -f 1
}

# Print why the netlist of build/top is not of the current sources, or
# nothing when it is
netlist_stale() {
  local recorded_commit recorded_sources recorded_digest recorded_netlist
  [ -f "$record" ] || {
    echo "${netlist#"$root"/} has no record of its sources (${record#"$root"/})"
    return
  }
  recorded_commit=$(sed -n 's/^commit //p' "$record")
  recorded_sources=$(sed -n 's/^sources //p' "$record")
  recorded_digest=$(sed -n 's/^digest //p' "$record")
  recorded_netlist=$(sed -n 's/^netlist //p' "$record")
  if [ -z "$recorded_sources" ] || [ -z "$recorded_digest" ] || [ -z "$recorded_netlist" ]; then
    echo "${record#"$root"/} cannot be read"
  elif [ "$(md5sum <"$netlist" | cut -d ' ' -f 1)" != "$recorded_netlist" ]; then
    echo "${netlist#"$root"/} is not the netlist that ${record#"$root"/} records"
  elif [ "$(digest_of $recorded_sources)" != "$recorded_digest" ]; then
    echo "${netlist#"$root"/} was synthesized on commit $recorded_commit from other sources"
  fi
}

echo "synth-top: 64-channel $top at commit $commit"

# Check the settings, tools and flow before the long steps
case $step in
  all | synth | timing) ;;
  *) finish "unknown SYNTH_STEP '$step' (all, synth or timing)" ;;
esac
[ -z "${SYNTH_TOP_NETLIST:-}" ] || [ "$step" = timing ] || finish "SYNTH_TOP_NETLIST is timed only with SYNTH_STEP=timing"
[[ $limit =~ ^[1-9][0-9]*$ ]] || finish "SYNTH_LIMIT '$limit' is not a number of seconds"
[[ $cores =~ ^[1-9][0-9]*$ ]] || finish "the core count '$cores' is not a number"
for tool in git make timeout md5sum; do
  command -v $tool >/dev/null 2>&1 || finish "$tool not found on PATH"
done
[ -n "${FLOW_HOME:-}" ] || finish "FLOW_HOME is not set, it must point to the OpenROAD flow"
[ -f "$FLOW_HOME/Makefile" ] || finish "no OpenROAD flow in FLOW_HOME ($FLOW_HOME)"
if [ "$step" != timing ]; then
  yosys_exe=$("${flow[@]}" DESIGN_NAME=$top print-YOSYS_EXE 2>/dev/null | sed -n 's/^YOSYS_EXE: //p')
  [ -x "$yosys_exe" ] || finish "the flow's Yosys '$yosys_exe' is not an executable"
  "$yosys_exe" -p 'help read_slang' 2>/dev/null | grep -q 'read_slang \[options\]' ||
    finish "the flow's Yosys $yosys_exe has no read_slang"
fi
if [ "$step" != synth ]; then
  command -v openroad >/dev/null 2>&1 || finish "openroad not found on PATH"
  libs=$(flow_libs $top)
  lefs=$(flow_lefs $top)
  [ -n "$libs" ] || finish "the flow gives no Liberty file for $top"
  [ -n "$lefs" ] || finish "the flow gives no LEF file for $top"
  for file in $libs $lefs "$root/syn/top_timing.tcl" "$root/syn/unit_timing.tcl" "$root/syn/constraint.sdc"; do
    [ -f "$file" ] || finish "$file not found"
  done
fi

# Synthesize the whole top as one netlist, and record the sources it was made from
if [ "$step" = timing ]; then
  echo "synth-top: timing the netlist in ${netlist#"$root"/}"
  [ -f "$netlist" ] || finish "no netlist at ${netlist#"$root"/}"
  if [ -n "${SYNTH_TOP_NETLIST:-}" ]; then
    origin="given by SYNTH_TOP_NETLIST, sources not recorded"
  else
    stale=$(netlist_stale)
    [ -z "$stale" ] || finish "$stale, run the synthesis again"
    origin="reused, synthesized on commit $(sed -n 's/^commit //p' "$record") from the same sources"
  fi
else
  echo "synth-top: synthesis started on $cores cores (limit $limit s, log in ${log#"$root"/})"
  rm -f "$record" "$flow_netlist"
  netlist=$flow_netlist
  start=$(date +%s)
  "${flow[@]}" DESIGN_NAME=$top clean_synth >"$log" 2>&1 || finish "clean_synth failed, see ${log#"$root"/}"
  source_digest=$(digest_of $sources)
  timeout -k 60 "$limit" "${flow[@]}" DESIGN_NAME=$top synth >>"$log" 2>&1
  status=$?
  synth_seconds=$(($(date +%s) - start))
  if [ $status -eq 124 ] || { [ $status -eq 137 ] && [ "$synth_seconds" -ge "$limit" ]; }; then
    finish "synthesis not finished in $limit s"
  fi
  [ $status -le 128 ] || finish "synthesis stopped by signal $((status - 128)) after $synth_seconds s"
  signal=$(sed -n 's/^Command terminated by signal \([0-9]*\)$/\1/p' "$log" | head -n 1)
  [ -z "$signal" ] || finish "synthesis stopped by signal $signal"
  if [ $status -ne 0 ] || [ ! -s "$flow_netlist" ]; then
    grep -E -m 10 'ERROR|Error' "$log" | sed 's/^/  /'
    finish "synthesis failed, see ${log#"$root"/}"
  fi
  [ "$(digest_of $sources)" = "$source_digest" ] || finish "the sources changed during synthesis"
  echo "synth-top: synthesis took $synth_seconds s"
fi
grep -q -E "^module $top[ (]" "$netlist" || finish "no module $top in the netlist"
tail -c 4096 "$netlist" | grep -q '^endmodule' || finish "the netlist ends before its last endmodule"
if [ "$step" != timing ]; then
  printf 'commit %s\nsources %s\ndigest %s\nnetlist %s\n' "$commit" "$sources" "$source_digest" \
    "$(md5sum <"$flow_netlist" | cut -d ' ' -f 1)" >"$record"
  origin="synthesized in this run"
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
timing_seconds=$(($(date +%s) - start))
if [ $status -eq 2 ]; then
  [ "$timing_status" -eq 124 ] || [ "$timing_seconds" -ge "$limit" ] ||
    finish "OpenROAD stopped by signal $((timing_status - 128)) after $timing_seconds s"
  finish "timing not finished in $limit s"
fi
echo "synth-top: timing took $timing_seconds s"

# Read the figures back, naming the first one that is missing
error=$(grep -m 1 -E '^(Error|\[ERROR [A-Z]+-[0-9]+\])' "$report")
[ "$timing_status" -eq 0 ] || finish "OpenROAD exit status $timing_status${error:+, $error}"
[ -z "$error" ] || finish "OpenROAD error, $error"
[ "$(tail -n 1 "$report")" = "== end of report" ] || finish "the report ends early"
black_box=$(grep -m 1 'Creating black box' "$report")
[ -z "$black_box" ] || finish "a cell has no model, $black_box"
number='^-?[0-9]+(\.[0-9]+)?$'
unit_path=$(sed -n 's/^== worst unit path //p' "$report")
outside=$(sed -n 's/^== registers outside the units \([0-9]*\).*/\1/p' "$report")
[[ $timing_cells =~ ^[0-9]+$ ]] || finish "no single cell count (== cells) in the report"
[[ $timing_area =~ $number ]] || finish "no single area (== area) in the report"
[[ $timing_wns =~ $number ]] || finish "no single worst slack (== report_worst_slack) in the report"
[[ $timing_tns =~ $number ]] || finish "no single total negative slack (== report_tns) in the report"
[[ $timing_unconstrained =~ ^[0-9]+$ ]] || finish "no single port count (== ports without delay) in the report"
[ -n "$timing_path" ] && [ "$(wc -l <<<"$timing_path")" -eq 1 ] || finish "no single worst path (== worst path) in the report"
grep -q '^== units ' "$report" || finish "no unit list (== units) in the report"
[[ $outside =~ ^[0-9]+$ ]] || finish "no single count of registers outside the units in the report"
grep -q '^== no path between units' "$report" && finish "no path between two units"
[ -n "$unit_path" ] && [ "$(wc -l <<<"$unit_path")" -eq 1 ] ||
  finish "no single worst path between units (== worst unit path) in the report"
[[ ${unit_path##* } =~ $number ]] || finish "no slack on the worst path between units"

# Judge the figures
setup=$(grep -m 1 -E '^(Warning: |\[WARNING [A-Z]+-[0-9]+\] ).*(unclocked|unconstrained|no clock)' "$report")
[ -z "$setup" ] && timing_incomplete "$report" && finish "timing report is incomplete"
[ -z "$setup" ] || finish "check_setup, $setup"
echo "synth-top: $timing_cells cells, $timing_area um2, $timing_macros macros," \
  "worst setup slack $timing_wns ps, TNS $timing_tns ps"
echo "synth-top: worst path between units $unit_path"
echo "synth-top: worst crossing path ${timing_crossing:--}"
[ "$timing_unconstrained" -eq 0 ] || finish "$timing_unconstrained ports without delay"
slack_negative "$timing_wns" && finish "worst setup slack $timing_wns ps, $timing_path"
slack_negative "${unit_path##* }" && finish "setup between units, $unit_path"
crossing=$(crossing_problem)
[ "$timing_crossings" != "none, one clock" ] || finish "$top has only one clock"
[ -z "$crossing" ] || finish "$crossing"
finish PASS
