#!/usr/bin/env bash
# Clock checks on the layout stand-ins
set -uo pipefail
export TMPDIR=/tmp

root=$(cd "$(dirname "$0")/.." && pwd)
flow_home=${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}
work=${STANDIN_WORK:-$root/build/pnr_standin}
variant=${FLOW_VARIANT:-standin}
limit=${STANDIN_LIMIT:-1800}
step=${STANDIN_STEP:-all}
commit=$(git -C "$root" rev-parse --short HEAD)
tops=${STANDIN_TOPS:-gbf_standin_lnk gbf_standin_core}
declare -A clocks_of=([gbf_standin_lnk]="clk lnk_clk" [gbf_standin_core]="clk")
failed=0
mkdir -p "$work"
command -v python3 >/dev/null 2>&1 || { echo "FAIL pnr_standin: python3 not found on PATH"; exit 1; }

fail() {
  echo "FAIL pnr_standin: $*"
  failed=1
}

# Run the flow and the layout check on one stand-in
run_top() {
  local top=$1
  local files="$root/syn/standin/$top.v"
  local module
  for module in gbf_afifo gbf_rst_sync gbf_rst_cross gbf_sync2; do
    files+=" $root/rtl/common/$module.v"
  done
  local flow=(make -C "$flow_home" --no-print-directory DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work"
    FLOW_VARIANT="$variant" GBF_CHANNELS=64 NUM_CORES=1 DESIGN_NAME="$top" VERILOG_FILES="$files")
  local results=$work/results/asap7/$top/$variant
  local log=$work/$top.log report=$work/$top.check.rpt
  local start status

  # Lay out from synthesis to the final report
  if [ "$step" != check ]; then
    echo "pnr_standin: $top, flow log in ${log#"$root"/}, limit $limit s"
    start=$(date +%s)
    "${flow[@]}" clean_all >/dev/null 2>&1
    timeout -k 60 "$limit" "${flow[@]}" finish >"$log" 2>&1
    status=$?
    if [ $status -ne 0 ]; then
      fail "$top flow failed or ran past $limit s (exit $status)"
      grep -E -m 10 'ERROR|Error' "$log" | sed 's/^/  /'
      return
    fi
    echo "$((($(date +%s) - start + 30) / 60))" >"$results.minutes"
    echo "pnr_standin: $top, flow took $(cat "$results.minutes") min"
  fi

  # Check the final layout as syn/pnr.sh does
  libs_wc=$("${flow[@]}" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
  libs_bc=$("${flow[@]}" print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')
  export GBF_WC_LIBS=$libs_wc GBF_BC_LIBS=$libs_bc GBF_VARIANT=$variant GBF_COMMIT=$commit
  GBF_TOP=$top GBF_RESULTS=$results GBF_REPORTS=$work/reports/asap7/$top/$variant \
    GBF_LOGS=$work/logs/asap7/$top/$variant \
    openroad -no_init -no_splash -exit "$root/syn/pnr_check.tcl" >"$report" 2>&1
  status=$?
  grep -E '^(FAIL|\[ERROR|== (latency|reference|summary))' "$report" | sed 's/^/  /'
  if [ $status -ne 0 ] || ! grep -q "^PASS $top\$" "$report" || grep -q '^FAIL' "$report"; then
    fail "$top does not pass the layout check (${report#"$root"/})"
  fi
  grep -E '^(FAIL|\[ERROR)' "$report" | grep -v "^FAIL $top: " >"$work/$top.check.fails"

  # Require the latency and reference lines of every clock
  local clock corner references=""
  for clock in ${clocks_of[$top]}; do
    for corner in WC BC; do
      grep -q "^== latency $clock $corner registers [1-9]" "$report" ||
        fail "$top check gives no register latency of $clock at $corner"
      grep -q "^== latency $clock $corner macros 0\$" "$report" ||
        fail "$top check gives no macro line of $clock at $corner"
    done
    local pin
    pin=$(sed -n "s/^== reference $clock \(\S\+\) .*/\1/p" "$report")
    if [ -z "$pin" ]; then
      fail "$top check gives no reference of $clock"
    else
      references+=" $clock $pin"
    fi
  done

  # Read the port delays of every SDC from the clock tree on
  echo "pnr_standin: $top, port delays of the written SDC files"
  python3 - "$results" "$top" "${clocks_of[$top]}" "$references" <<'PY' || fail "$top SDC files"
import re, sys
results, top, clocks, references = sys.argv[1], sys.argv[2], sys.argv[3].split(), sys.argv[4].split()
expected_pins = dict(zip(references[0::2], references[1::2]))
delay = re.compile(r"^set_(input|output)_delay \S+ -clock \[get_clocks \{(\S+)\}\]"
                   r"(?: -(?:rise|fall|min|max|add_delay))*"
                   r"(?: -reference_pin \[get_pins \{(\S+)\}\])? \[get_ports \{([^}]+)\}\]$")
bound = re.compile(r"^set_max_delay -ignore_clock_latency -from \[get_clocks \{(\S+)\}\] -to \[get_clocks \{(\S+)\}\] (\S+)$")
hold = re.compile(r"^set_false_path -hold -from \[get_clocks \{(\S+)\}\] -to \[get_clocks \{(\S+)\}\]$")
crossing_bound = "2941.0000"
link_input = re.compile(r"^lnk_(rst_n|valid|ctrl|data)(\[|$)")
status = 0
for stage in ["4_cts", "5_1_grt", "5_route", "6_1_fill", "6_final"]:
    try:
        text = open(f"{results}/{stage}.sdc").read()
    except OSError as error:
        print(f"FAIL {stage}.sdc: {error}")
        status = 1
        continue
    pins, counts, crossings, problems = {}, {}, [], []
    for line in text.replace("\\\n", " ").split("\n"):
        line = " ".join(line.split())
        match = delay.match(line)
        if match:
            kind, clock, pin, port = match.groups()
            wanted = "lnk_clk" if kind == "input" and link_input.match(port) else "clk"
            if clock != wanted:
                problems.append(f"{port} is on {clock}, not {wanted}")
            if pin is None:
                problems.append(f"{port} has no reference pin")
            pins.setdefault(clock, set()).add(pin)
            counts[clock] = counts.get(clock, 0) + 1
        elif line.startswith(("set_max_delay", "set_false_path", "set_clock_groups")):
            match = bound.match(line) or hold.match(line)
            crossings.append(match.groups() if match else line)
    for clock in clocks:
        if pins.get(clock) != {expected_pins.get(clock)}:
            problems.append(f"delays of {clock} refer to {sorted(map(str, pins.get(clock, [])))}, "
                            f"not to the reference {expected_pins.get(clock)} of the check")
    if set(pins) - set(clocks):
        problems.append(f"delays on unexpected clocks {sorted(set(pins) - set(clocks))}")
    wanted_crossings = []
    if len(clocks) == 2:
        for pair in [("clk", "lnk_clk"), ("lnk_clk", "clk")]:
            wanted_crossings += [pair + (crossing_bound,), pair]
    if sorted(crossings, key=str) != sorted(wanted_crossings, key=str):
        problems.append(f"crossing exceptions {crossings}, not {wanted_crossings}")
    summary = ", ".join(f"{clock} {counts.get(clock, 0)} on {','.join(map(str, sorted(pins.get(clock, []), key=str)))}"
                        for clock in clocks)
    print(f"  {stage}.sdc: {summary}, {len(crossings)} crossing exceptions")
    for problem in problems[:10]:
        print(f"FAIL {stage}.sdc: {problem}")
    status |= bool(problems)
sys.exit(status)
PY

  # Rank each reference among the register sinks of its clock
  echo "pnr_standin: $top, reference pins ranked on the netlist"
  local probe
  probe=$(GBF_RESULTS=$results GBF_REFERENCES="$references" \
    openroad -no_init -no_splash -exit "$root/syn/standin/reference_probe.tcl" 2>&1)
  for clock in ${clocks_of[$top]}; do
    local line
    line=$(grep "^probe $clock pin " <<<"$probe")
    if [ -z "$line" ]; then
      fail "$top probe gives no rank of the $clock reference"
      echo "$probe" | tail -n 5 | sed 's/^/  /'
      continue
    fi
    echo "  $line"
    local fields
    read -r -a fields <<<"$line"
    local sinks=${fields[9]}
    [ "${fields[5]}" = 1 ] || fail "$top reference of $clock is not a register clock pin"
    [ "${fields[7]}" = "$clock" ] || fail "$top reference of $clock is clocked by ${fields[7]}"
    # Allow the check's 5 ps of drift from the median outside the middle half
    for index in 12 15 18 21; do
      local offset=${fields[26]}
      [ "$index" -gt 15 ] && offset=${fields[29]}
      if [ $((fields[index] * 4)) -gt $((sinks * 3)) ] &&
        awk -v offset="$offset" 'BEGIN { exit !(offset > 5 || offset < -5) }'; then
        fail "$top reference of $clock has ${fields[index]} of $sinks sinks ${fields[index - 2]} it at ${fields[index - 1]}, $offset ps from their median"
      fi
    done
    printf -v "latest_$clock" '%s' "${fields[23]}"
    printf -v "reference_$clock" '%s' "${fields[3]}"
  done
}

# Plant one fault in a copy of 6_final.sdc and require the check to fail
run_fault() {
  local top=$1 id=$2 description=$3 expression=$4
  local dir=$work/faults/$id source=$work/results/asap7/$top/$variant
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$source" "$dir/results"
  cp "$source.minutes" "$dir/results.minutes"
  cp -r "$work/logs/asap7/$top/$variant" "$dir/logs"
  cp -r "$work/reports/asap7/$top/$variant" "$dir/reports"
  if ! FAULT_CLK_PIN=$reference_clk FAULT_LNK_PIN=$reference_lnk_clk FAULT_LNK_LATEST=$latest_lnk_clk \
    python3 - "$dir/results/6_final.sdc" "$expression" <<'PY'; then
import os, re, sys
path, expression = sys.argv[1], sys.argv[2]
clk_pin, lnk_pin, lnk_latest = (os.environ[name] for name in ("FAULT_CLK_PIN", "FAULT_LNK_PIN", "FAULT_LNK_LATEST"))
text = open(path).read()
reference = re.compile(r" -reference_pin \[get_pins \{[^}]+\}\]")

def on_clock(clock, change, first_port=False):
    lines = text.split("\n")
    if not first_port:
        chosen = lambda line: True
    else:
        first = next(line for line in lines if f"-clock [get_clocks {{{clock}}}]" in line)
        port_text = re.search(r"\[get_ports \{[^}]+\}\]$", first).group(0)
        chosen = lambda line: line.endswith(port_text)
    return "\n".join(change(line) if f"-clock [get_clocks {{{clock}}}]" in line and chosen(line) else line
                     for line in lines)

def refer(pin):
    return lambda line: reference.sub(lambda match: " -reference_pin [get_pins {" + pin + "}]", line)

command = re.compile(r"(?m)^(set_\w+)(?:[^\n]*\\\n)*[^\n]*\n")

def on_command(names, within, change):
    return command.sub(lambda match: change(match.group(0)) if match.group(1) in names.split() and within in match.group(0)
                       else match.group(0), text)

def drop(names, within=""):
    return on_command(names, within, lambda found: "")

group = "set_clock_groups -name gbf_async -asynchronous -group [get_clocks {clk}] -group [get_clocks {lnk_clk}]\n"

new = eval(expression)
if new == text:
    sys.exit("the fault changes nothing")
open(path, "w").write(new)
PY
    fail "fault $id not planted"
    return
  fi
  GBF_TOP=$top GBF_RESULTS=$dir/results GBF_REPORTS=$dir/reports GBF_LOGS=$dir/logs \
    openroad -no_init -no_splash -exit "$root/syn/pnr_check.tcl" >"$dir/check.rpt" 2>&1
  local status=$? first
  first=$(grep -E '^(FAIL|\[ERROR)' "$dir/check.rpt" | grep -v "^FAIL $top: " |
    grep -v -x -F -f "$work/$top.check.fails" | head -n 1)
  if [ -z "$first" ]; then
    fail "fault $id ($description) gives no failure beyond those of the unchanged layout"
  else
    echo "  $id ($description): $first"
  fi
}

# Plant the faults of the two-clock stand-in
plant_faults() {
  if [ -z "${reference_clk:-}" ] || [ -z "${reference_lnk_clk:-}" ] || [ -z "${latest_lnk_clk:-}" ]; then
    fail "no reference pins for the faults"
    return
  fi
  echo "pnr_standin: gbf_standin_lnk, faults planted in copies of 6_final.sdc"
  run_fault gbf_standin_lnk lnk_on_clk_pin "lnk_clk delays refer to the clk reference pin" \
    'on_clock("lnk_clk", refer(clk_pin))'
  run_fault gbf_standin_lnk clk_on_lnk_pin "clk delays refer to the lnk_clk reference pin" \
    'on_clock("clk", refer(lnk_pin))'
  run_fault gbf_standin_lnk lnk_ideal "lnk_clk delays without a reference" \
    'on_clock("lnk_clk", lambda line: reference.sub("", line))'
  run_fault gbf_standin_lnk lnk_two_pins "first lnk_clk port refers to the latest lnk_clk register" \
    'on_clock("lnk_clk", refer(lnk_latest), first_port=True)'
  run_fault gbf_standin_lnk lnk_ports_on_clk "lnk_clk delays moved to clk and its reference pin" \
    'on_clock("lnk_clk", lambda line: refer(clk_pin)(line.replace("{lnk_clk}", "{clk}")))'
  run_fault gbf_standin_lnk bound_deleted "both crossing bounds deleted" 'drop("set_max_delay")'
  run_fault gbf_standin_lnk bound_one_way "crossing bound from lnk_clk to clk deleted" \
    'drop("set_max_delay", "-from [get_clocks {lnk_clk}]")'
  run_fault gbf_standin_lnk bound_loose "crossing bound from lnk_clk to clk loosened to one clk period" \
    'on_command("set_max_delay", "-from [get_clocks {lnk_clk}]", lambda found: found.replace(" 2941.0000", " 3125.0000"))'
  run_fault gbf_standin_lnk hold_deleted "false hold paths between the clocks deleted" 'drop("set_false_path")'
  run_fault gbf_standin_lnk group_back "crossing bounds and false hold paths replaced by the asynchronous clock group" \
    'drop("set_max_delay set_false_path") + group'
  run_fault gbf_standin_lnk group_added "asynchronous clock group added beside the crossing bounds" 'text + group'
}

for top in $tops; do
  run_top "$top"
  if [ "$top" = gbf_standin_lnk ]; then
    plant_faults
  fi
done

if [ $failed -ne 0 ]; then
  echo "FAIL pnr_standin"
  exit 1
fi
echo "PASS pnr_standin"
