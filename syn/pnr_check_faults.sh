#!/usr/bin/env bash
# Planted faults of the layout check
set -uo pipefail
export TMPDIR=/tmp

root=$(cd "$(dirname "$0")/.." && pwd)
flow_home=${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}
unit=${UNIT:?UNIT must name a finished unit, such as env}
top=gbf_$unit
work=${PNR_WORK:-$root/build/pnr}
variant=${FLOW_VARIANT:-64}
out=$root/build/pnr_faults/$top
results=$out/results.tsv
jobs=${JOBS:-1}
selected=" $* "
commit=$(git -C "$root" rev-parse --short HEAD)
source_dirs=("$work/results/asap7/$top/$variant" "$work/logs/asap7/$top/$variant" "$work/reports/asap7/$top/$variant")
for dir in "${source_dirs[@]}"; do
  [ -d "$dir" ] || { echo "FAIL pnr_check_faults: $dir not found"; exit 1; }
done
[ -f "${source_dirs[0]}.minutes" ] || { echo "FAIL pnr_check_faults: ${source_dirs[0]}.minutes not found"; exit 1; }
command -v python3 >/dev/null 2>&1 || { echo "FAIL pnr_check_faults: python3 not found on PATH"; exit 1; }
flow=(make -C "$flow_home" --no-print-directory DESIGN_CONFIG="$root/syn/config.mk" FLOW_VARIANT="$variant"
  GBF_CHANNELS=64 DESIGN_NAME="$top")
libs_wc=$("${flow[@]}" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
libs_bc=$("${flow[@]}" print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')
mkdir -p "$out"
: >"$results"

# Find the pins that the reference faults need
echo "pnr_check_faults: finding the latest register and a clock buffer of $top"
cat >"$out/pins.tcl" <<'TCL'
suppress_msg 1212 1111 1140
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(GBF_${corner}_LIBS) {
    read_liberty -corner $corner $lib
  }
}
read_db $::env(GBF_RESULTS)/6_final.odb
read_sdc $::env(GBF_RESULTS)/6_final.sdc
set_propagated_clock [all_clocks]
read_spef -corner WC $::env(GBF_RESULTS)/6_final.spef
source $::env(GBF_ROOT)/syn/clock_sinks.tcl
set latest ""
foreach pin [lindex [gbf_clock_sinks clk] 0] {
  set latency [gbf_pin_latency $pin WC]
  if {$latest eq "" || $latency > $latest_latency} {
    set latest [get_full_name $pin]
    set latest_latency $latency
  }
}
puts "latest $latest"

# Find the register with the earliest clock above the third quartile at WC
lassign [gbf_clock_sinks clk] registers macros
set all [lmap pin [concat $registers $macros] {gbf_pin_latency $pin WC}]
set third [lindex [gbf_quartiles $all] 1]
set above ""
foreach pin $registers {
  set latency [gbf_pin_latency $pin WC]
  if {$latency > $third && ($above eq "" || $latency < $above_latency)} {
    set above [get_full_name $pin]
    set above_latency $latency
  }
}
puts "above $above"
puts "buffer [get_full_name [lindex [get_pins -of_objects [get_nets clk] -filter {direction == input}] 0]]"
TCL
pins=$(GBF_ROOT=$root GBF_RESULTS=${source_dirs[0]} GBF_WC_LIBS=$libs_wc GBF_BC_LIBS=$libs_bc \
  openroad -no_init -no_splash -exit "$out/pins.tcl" 2>&1)
latest=$(sed -n 's/^latest //p' <<<"$pins")
buffer=$(sed -n 's/^buffer //p' <<<"$pins")
above=$(sed -n 's/^above //p' <<<"$pins")
if [ -z "$latest" ] || [ -z "$buffer" ] || [ -z "$above" ]; then
  echo "FAIL pnr_check_faults: cannot find the pins of the reference faults"
  echo "$pins" | tail -n 5
  exit 1
fi

# Edit one file of the copy with a Python expression on its text
edit() {
  local file=$1 expression=$2
  FAULT_LATEST=$latest FAULT_BUFFER=$buffer FAULT_ABOVE=$above python3 - "$file" "$expression" <<'PY'
import os, re, sys
path, expression = sys.argv[1], sys.argv[2]
latest, buffer, above = os.environ["FAULT_LATEST"], os.environ["FAULT_BUFFER"], os.environ["FAULT_ABOVE"]
text = open(path).read()
lines = text.split("\n")

def last_index(pattern):
    found = [i for i, line in enumerate(lines) if re.search(pattern, line)]
    if not found:
        sys.exit("no line matches " + pattern)
    return found[-1]

def first_index(pattern):
    found = [i for i, line in enumerate(lines) if re.search(pattern, line)]
    if not found:
        sys.exit("no line matches " + pattern)
    return found[0]

def port_of(pattern):
    return re.search(r"\[get_ports \{[^}]+\}\]$", lines[first_index(pattern)]).group(0)

def replace_line(index, change):
    return "\n".join(lines[:index] + [change(lines[index])] + lines[index + 1:])

def on_port(pattern, change):
    port = port_of(pattern)
    return "\n".join(change(line) if line.endswith(port) else line for line in lines)

reference = re.compile(r" -reference_pin \[get_pins \{[^}]+\}\]")
crossing = r"\\\n\s*-from \[get_clocks \{%s\}\]\\\n\s*-to \[get_clocks \{%s\}\]"

def spef_nets():
    return re.finditer(r"(?ms)^\*D_NET .*?^\*END\n", text)

def drop_first_net():
    net = next(spef_nets())
    return text[:net.start()] + text[net.end():]

def drop_load_resistor():
    for net in spef_nets():
        section = net.group(0)
        if "\n*RES\n" not in section:
            continue
        head, body = section.split("\n*RES\n", 1)
        loads = set(re.findall(r"(?m)^\*I (\S+) I ", head))
        resistors = re.findall(r"(?m)^[0-9]+ \S+ \S+ \S+ ?$", body)
        if len(resistors) < 2:
            continue
        for resistor in resistors:
            if loads & set(resistor.split()[1:3]):
                body = body.replace(resistor + "\n", "", 1)
                return text[:net.start()] + head + "\n*RES\n" + body + text[net.end():]
    sys.exit("no net with a resistor into a load")

new = eval(expression)
if new == text:
    sys.exit("the fault changes nothing")
open(path, "w").write(new)
PY
}

# Tell whether a fault was named on the command line, or none was
wanted() {
  [ "$selected" = "  " ] || [[ $selected == *" $1 "* ]]
}

# Plant one fault in a fresh copy, run the check and record its first failure
run_fault() {
  wanted "$1" || return
  ids+=" $1"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  check_fault "$@" &
}

check_fault() {
  local id=$1 description=$2 file=$3 expression=$4
  local fault_wc=${5:-$libs_wc} fault_bc=${6:-$libs_bc}
  local dir=$out/$id verdict detail
  rm -rf "$dir"
  mkdir -p "$dir/results"
  cp "${source_dirs[0]}"/6_final.{odb,spef,sdc} "$dir/results"
  cp "${source_dirs[0]}.minutes" "$dir/results.minutes"
  cp -r "${source_dirs[1]}" "$dir/logs"
  cp -r "${source_dirs[2]}" "$dir/reports"
  mkdir -p "$dir/syn"
  cp "$root"/syn/{pnr_check.tcl,clock_sinks.tcl,constraint.sdc} "$dir/syn"
  ln -s "$root/rtl" "$dir/rtl"
  echo "pnr_check_faults: $id, $description"
  if [ "$file" = - ]; then
    :
  elif [ "$expression" = delete ]; then
    rm -f "$dir/$file"
  elif ! edit "$dir/$file" "$expression" 2>"$dir/plant.log"; then
    printf '%s\t%s\t%s\n' "$id" "not planted" "$(tail -n 1 "$dir/plant.log")" >"$dir/result.tsv"
    return
  fi
  GBF_TOP=$top GBF_VARIANT=$variant GBF_COMMIT=$commit GBF_RESULTS=$dir/results GBF_REPORTS=$dir/reports \
    GBF_LOGS=$dir/logs GBF_WC_LIBS=$fault_wc GBF_BC_LIBS=$fault_bc \
    openroad -no_init -no_splash -exit "$dir/syn/pnr_check.tcl" >"$dir/check.rpt" 2>&1
  local status=$?
  if [ $status -eq 0 ] && grep -q "^PASS $top\$" "$dir/check.rpt" && ! grep -q '^FAIL' "$dir/check.rpt"; then
    verdict=passes
    detail="PASS $top"
  elif [ -n "${later[$id]:-}" ]; then
    verdict=fails
    detail=
    while read -r pattern; do
      local line
      line=$(grep -m 1 -E "$pattern" "$dir/check.rpt")
      if [ -z "$line" ]; then
        verdict="fails elsewhere"
        line="no line matches $pattern"
      fi
      detail+="${detail:+; }$line"
    done <<<"${later[$id]}"
  else
    verdict=fails
    detail=$(grep -m 1 -E '^(FAIL|\[ERROR)' "$dir/check.rpt" || echo "exit status $status")
  fi
  printf '%s\t%s\t%s\n' "$id" "$verdict" "$detail" >"$dir/result.tsv"

  # Drop the copy of the layout to save disk
  rm -rf "$dir/results" "$dir/logs" "$dir/reports" "$dir/results.minutes" "$dir/rtl"
}

# Run syn/pnr.sh on a stand-in flow whose clean_all fails, leaves a final
# database or cleans, and whose finish target only leaves a mark and fails
run_clean_fault() {
  local id=$1 description=$2 mode=$3
  wanted "$id" || return
  ids+=" $id"
  local dir=$out/$id verdict detail
  local stand_in=$dir/flow stage=$dir/work/results/asap7/$top/64
  echo "pnr_check_faults: $id, $description"
  rm -rf "$dir"
  mkdir -p "$stand_in" "$stage"
  touch "$stage/6_final.odb" "$stage/2_1_floorplan.sdc"
  cat >"$stand_in/Makefile" <<'MAKE'
stage = $(WORK_HOME)/results/asap7/$(DESIGN_NAME)/$(FLOW_VARIANT)
clean_all:
ifeq ($(CLEAN_MODE),fail)
	@echo "cannot remove $(stage)"; exit 2
else ifeq ($(CLEAN_MODE),clean)
	rm -f $(stage)/*.odb
endif
finish:
	@touch $(WORK_HOME)/finish.started; exit 1
print-%:
	@echo "$*: "
MAKE
  CLEAN_MODE=$mode FLOW_HOME=$stand_in PNR_WORK=$dir/work UNITS=$unit GBF_ARRAY_ROWS=1 GBF_WIN_DEPTH= \
    PNR_STEP=all bash "$root/syn/pnr.sh" >"$dir/pnr.log" 2>&1
  detail=$(grep -m 1 -E '^pnr: .*(clean_all|flow failed)' "$dir/pnr.log" || echo "no clean or flow line")
  if [ -f "$dir/work/finish.started" ]; then
    verdict=passes
  else
    verdict=fails
  fi
  printf '%s\t%s\t%s\n' "$id" "$verdict" "$detail" >"$dir/result.tsv"
}

# Plant the deliberate test faults, each alone in its own copy of the layout
# and of the check. A fault given later lines must fail with a line that
# matches each of them, because an earlier rule of the check fails first.
sdc=results/6_final.sdc
ids=
declare -A later
two_clocks=0
grep -q '^create_clock -name lnk_clk ' "${source_dirs[0]}/6_final.sdc" && two_clocks=1
run_fault clean "unchanged copy" - -
run_fault route_log "5_2_route.log deleted" logs/5_2_route.log delete
run_fault drc_report "5_route_drc.rpt deleted" reports/5_route_drc.rpt delete
run_fault spef "6_final.spef deleted" results/6_final.spef delete
run_fault area "Design area line deleted" logs/6_report.log 're.sub(r"(?m)^Design area.*\n", "", text)'
run_fault area_comma "area written with a thousands comma" logs/6_report.log \
  're.sub(r"(?m)^Design area ([0-9]+)([0-9]{3})", r"Design area \1,\2", text)'
run_fault count_deleted "last DRT-0199 count deleted" logs/5_2_route.log \
  '"\n".join(lines[:last_index("DRT-0199")] + lines[last_index("DRT-0199") + 1:])'
run_fault end_deleted "DRT-0198 line deleted" logs/5_2_route.log 're.sub(r"(?m)^.*DRT-0198.*\n", "", text)'
run_fault count_none "last count written as none" logs/5_2_route.log \
  '"\n".join(lines[:last_index("DRT-0199")] + [re.sub(r"= [0-9]+", "= none", lines[last_index("DRT-0199")])] + lines[last_index("DRT-0199") + 1:])'
run_fault count_two "last count set to 2" logs/5_2_route.log \
  '"\n".join(lines[:last_index("DRT-0199")] + [re.sub(r"= [0-9]+", "= 2", lines[last_index("DRT-0199")])] + lines[last_index("DRT-0199") + 1:])'
run_fault drc_format "DRC report line in another format" reports/5_route_drc.rpt \
  'text + "Metal Spacing at (23.0580, 75.8530) on M3\n"'
run_fault output_max "maximum delay of the first output set to 3100 ps" $sdc \
  '"\n".join(lines[:first_index("^set_output_delay .* -max")] + [re.sub(r"^set_output_delay \S+", "set_output_delay 3100.0000", lines[first_index("^set_output_delay .* -max")])] + lines[first_index("^set_output_delay .* -max") + 1:])'
run_fault input_deleted "both delays of the first input deleted" $sdc \
  '"\n".join(line for line in lines if not line.endswith(port_of("^set_input_delay")))'
run_fault output_min "minimum delay of the first output deleted" $sdc \
  '"\n".join(lines[:first_index("^set_output_delay .* -min")] + lines[first_index("^set_output_delay .* -min") + 1:])'
run_fault period "clk period set to 3500 ps" $sdc 'text.replace("-period 3125.0000", "-period 3500.0000")'
run_fault clock "create_clock and set_propagated_clock deleted" $sdc \
  're.sub(r"(?m)^(create_clock|set_propagated_clock) .*\n", "", text)'
run_fault false_path "false path from the first input added" $sdc \
  'text + "set_false_path -from " + port_of("^set_input_delay") + "\n"'
run_fault crossing_same_clock "crossing bound from clk to clk added" $sdc \
  'text + "set_max_delay -ignore_clock_latency -from [get_clocks {clk}] -to [get_clocks {clk}] 2941\n"'
run_fault unclosed "input delay without its closing bracket added" $sdc \
  'text + "set_input_delay 10 -clock [get_clocks {clk}] [get_ports {clk}\n"'
run_fault reference_port "reference pin removed from both delays of the first input" $sdc \
  'on_port("^set_input_delay", lambda line: reference.sub("", line))'
run_fault reference_all "reference pin removed from every port delay" $sdc 'reference.sub("", text)'
run_fault reference_latest "reference moved to the latest register" $sdc \
  'reference.sub(lambda match: " -reference_pin [get_pins {" + latest + "}]", text)'
run_fault reference_two "reference of both delays of the first output moved to the latest register" $sdc \
  'on_port("^set_output_delay", lambda line: reference.sub(lambda match: " -reference_pin [get_pins {" + latest + "}]", line))'
run_fault reference_buffer "reference moved to a clock buffer input" $sdc \
  'reference.sub(lambda match: " -reference_pin [get_pins {" + buffer + "}]", text)'
run_fault delay_input_min "minimum delay of the first input set to 100 ps" $sdc \
  'replace_line(first_index("^set_input_delay .* -min"), lambda line: re.sub(r"^set_input_delay \S+", "set_input_delay 100.0000", line))'
run_fault delay_output_min "minimum delay of the first output set to 0 ps" $sdc \
  'replace_line(first_index("^set_output_delay .* -min"), lambda line: re.sub(r"^set_output_delay \S+", "set_output_delay 0.0000", line))'
run_fault delay_input_max "maximum delay of the first input set to 600 ps" $sdc \
  'replace_line(first_index("^set_input_delay .* -max"), lambda line: re.sub(r"^set_input_delay \S+", "set_input_delay 600.0000", line))'
run_fault reference_above "reference moved to the register with the earliest clock above the third quartile at WC" $sdc \
  'reference.sub(lambda match: " -reference_pin [get_pins {" + above + "}]", text)'
run_fault liberty_bc_slow "BC Liberty files set to the WC list" - - "$libs_wc" "$libs_wc"
run_fault liberty_wc_fast "first WC cell library swapped for its FF file" - - \
  "$(sed -E '0,/_SS_/s/_SS_/_FF_/' <<<"$libs_wc")" "$libs_bc"
run_fault liberty_macro "first macro library left out of the BC list" - - \
  "$libs_wc" "$(sed -E 's#[^ ]*/lib/NLDM/fake[^ ]*\.lib##' <<<"$libs_bc")"
run_fault hold_buffers "RSZ-0032 and RSZ-0064 lines deleted from 4_1_cts.log" logs/4_1_cts.log \
  're.sub(r"(?m)^.*RSZ-00(32|64).*\n", "", text)'
run_fault hold_comma "hold buffers of 5_1_grt.log written with a comma" logs/5_1_grt.log \
  're.sub(r"(?m)^(\[INFO RSZ-0032\] Inserted) ([0-9]+)", r"\1 1,\2", text)'
run_fault router_memory "Elapsed time line deleted from 5_2_route.log" logs/5_2_route.log \
  're.sub(r"(?m)^Elapsed time:.*\n", "", text)'
run_fault router_memory_unit "router peak memory written in MB" logs/5_2_route.log \
  're.sub(r"Peak memory: ([0-9]+)KB", r"Peak memory: \1MB", text)'
run_fault flow_minutes "flow minutes file deleted" results.minutes delete
run_fault hold_none "hold repair of 5_1_grt.log written as finding no violation (must pass)" logs/5_1_grt.log \
  're.sub(r"(?ms)^\[INFO RSZ-0046\].*?^\[INFO RSZ-0032\][^\n]*$", "[INFO RSZ-0033] No hold violations found.", text)'
run_fault liberty_none "WC Liberty list left empty" - - " " "$libs_bc"
run_fault liberty_unknown "Liberty file of no corner and no project macro added to the WC list" - - \
  "$libs_wc $flow_home/platforms/asap7/lib/NLDM/fakeram_512x8.lib" "$libs_bc"
run_fault liberty_no_cells "cell libraries left out of the WC list" - - \
  "$(tr ' ' '\n' <<<"$libs_wc" | grep -v _SS_ | tr '\n' ' ')" "$libs_bc"
run_fault liberty_families "first cell library left out of the BC list" - - \
  "$libs_wc" "$(sed -E 's#[^ ]*_FF_[^ ]*##' <<<"$libs_bc")"
run_fault route_error "router error line added to 5_2_route.log" logs/5_2_route.log \
  'text + "[ERROR DRT-0000] deliberate test fault\n"'
run_fault route_iterations "DRT-0195 lines deleted from 5_2_route.log" logs/5_2_route.log \
  're.sub(r"(?m)^.*DRT-0195.*\n", "", text)'
run_fault hold_repair "repair_timing command deleted from 4_1_cts.log" logs/4_1_cts.log \
  're.sub(r"(?m)^repair_timing .*\n", "", text)'
run_fault minutes_format "flow minutes written with a fraction" results.minutes 'text.strip() + ".5\n"'
run_fault drc_listed "one spacing violation added to 5_route_drc.rpt" reports/5_route_drc.rpt \
  'text + "violation type: Metal Spacing\n\tsrcs: net:_38729_ net:VDD\n\tbbox = (17.6580, 55.8730) - (17.6730, 55.8740) on Layer M3\n"'
run_fault spef_net "first net deleted from 6_final.spef" results/6_final.spef 'drop_first_net()'
run_fault spef_resistor "resistor into a load of the first net with two resistors deleted from 6_final.spef" \
  results/6_final.spef 'drop_load_resistor()'
run_fault clock_extra "virtual clock added" $sdc 'text + "create_clock -name spare -period 3125.0000\n"'
later[clock_later]=$'^FAIL [0-9]+ port delays have no clock\n^FAIL check_setup\n^FAIL no setup path at WC'
run_fault clock_later "create_clock and set_propagated_clock deleted, later lines" $sdc \
  're.sub(r"(?m)^(create_clock|set_propagated_clock) .*\n", "", text)'
run_fault delay_unclocked "clock and reference removed from both delays of the first input" $sdc \
  'on_port("^set_input_delay", lambda line: reference.sub("", re.sub(r" -clock \[get_clocks \{\S+\}\]", "", line)))'
run_fault share_range "hold_pct of constraint.sdc set to 1.02" syn/constraint.sdc \
  're.sub(r"(?m)^set hold_pct \S+", "set hold_pct 1.02", text)'
run_fault share_missing "hold_pct line deleted from constraint.sdc" syn/constraint.sdc \
  're.sub(r"(?m)^set hold_pct .*\n", "", text)'
run_fault arrival_missing "gbf_port_arrival of constraint.sdc renamed" syn/constraint.sdc \
  'text.replace("proc gbf_port_arrival ", "proc gbf_port_share ")'
if [ $two_clocks -eq 1 ]; then
  run_fault clock_virtual "lnk_clk taken off its port" $sdc \
    'text.replace("-period 2941.0000 [get_ports {lnk_clk}]", "-period 2941.0000")'
  run_fault group_added "asynchronous clock group added beside the crossing commands" $sdc \
    'text + "set_clock_groups -asynchronous -group [get_clocks {clk}] -group [get_clocks {lnk_clk}]\n"'
  later[group_back]='^FAIL no crossing path is timed at WC'
  run_fault group_back "crossing commands replaced by the asynchronous clock group" $sdc \
    're.sub(r"(?m)^set_(max_delay -ignore_clock_latency|false_path -hold)\\\n.*\\\n.*\n", "", text) + "set_clock_groups -asynchronous -group [get_clocks {clk}] -group [get_clocks {lnk_clk}]\n"'
  later[bound_one_way]='^FAIL [0-9]+ of [0-9]+ crossing endpoints are not timed against the crossing bound at WC'
  run_fault bound_one_way "crossing bound from lnk_clk to clk deleted" $sdc \
    're.sub(r"(?m)^set_max_delay -ignore_clock_latency" + crossing % ("lnk_clk", "clk") + r" \S+\n", "", text)'
  run_fault hold_deleted "false hold path from clk to lnk_clk deleted" $sdc \
    're.sub(r"(?m)^set_false_path -hold" + crossing % ("clk", "lnk_clk") + r"\n", "", text)'
  run_fault bound_loose "crossing bound from lnk_clk to clk set to 3125 ps" $sdc \
    're.sub(r"(?m)^(set_max_delay -ignore_clock_latency" + crossing % ("lnk_clk", "clk") + r") \S+$", r"\1 3125.0000", text)'
  later[bound_tight]='^FAIL crossing slack -'
  run_fault bound_tight "crossing bound from clk to lnk_clk set to 50 ps" $sdc \
    're.sub(r"(?m)^(set_max_delay -ignore_clock_latency" + crossing % ("clk", "lnk_clk") + r") \S+$", r"\1 50.0000", text)'
  later[clock_swapped]='^FAIL [0-9]+ ports have delays on none of the clocks'
  run_fault clock_swapped "both delays of the first lnk_data input moved to clk and its reference" $sdc \
    'on_port(r"^set_input_delay .*\[get_ports \{lnk_data", lambda line: reference.sub(lambda match: reference.search(lines[first_index("^set_output_delay")]).group(0), line.replace("[get_clocks {lnk_clk}]", "[get_clocks {clk}]")))'
  later[hold_slack]='^FAIL hold slack -'
  run_fault hold_slack "minimum delay of the first lnk_data input set to -1000 ps" $sdc \
    'on_port(r"^set_input_delay .*\[get_ports \{lnk_data", lambda line: re.sub(r"^set_input_delay \S+(?= .* -min )", "set_input_delay -1000.0000", line))'
else
  echo "pnr_check_faults: $top has one clock, so the faults of the crossings and of lnk_clk are left out"
fi
run_clean_fault clean_fail "clean_all of the flow fails" fail
run_clean_fault clean_left "clean_all leaves 6_final.odb in the results" keep
run_clean_fault clean_done "clean_all removes the databases (must pass the clean step)" clean

wait
for id in $ids; do
  cat "$out/$id/result.tsv" 2>/dev/null || printf "%s\t%s\t%s\n" "$id" "no result" -
done >"$results"

# The unchanged copy must pass and every fault must fail
echo "pnr_check_faults: results in ${results#"$root"/}"
column -t -s $'\t' "$results"
failed=0
while IFS=$'\t' read -r id verdict detail; do
  if [ "$id" = clean ] || [ "$id" = hold_none ] || [ "$id" = clean_done ]; then
    [ "$verdict" = passes ] || failed=1
  elif [ "$verdict" != fails ]; then
    failed=1
  fi
done <"$results"
if [ $failed -ne 0 ]; then
  echo "FAIL pnr_check_faults: the unchanged copy or a control fails, or a fault is not caught"
  exit 1
fi
echo "PASS pnr_check_faults"
