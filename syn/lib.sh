# Flow lookups and netlist timing for the synthesis scripts
#
# The caller sets root to the repository and flow to the make command of
# the OpenROAD flow, with its work folder and build size.

# Print the slow-corner Liberty files of one design
flow_libs() {
  "${flow[@]}" DESIGN_NAME="$1" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p'
}

# Print the technology, cell and macro LEF files of one design
flow_lefs() {
  "${flow[@]}" DESIGN_NAME="$1" print-TECH_LEF print-SC_LEF print-ADDITIONAL_LEFS |
    sed -n 's/^[A-Z_]*LEFS*: //p' | tr '\n' ' '
}

# Time one netlist at the slow corner, given the top module, the netlist,
# the report, a limit in seconds (0 for none) and the timing script. The
# function returns 2 when the limit stopped OpenROAD, 1 when the report
# lacks a figure, and leaves the figures in the timing_* variables.
time_netlist() {
  local top=$1 netlist=$2 report=$3 limit=$4 script=${5:-$root/syn/unit_timing.tcl}
  local libs lefs status threads=()

  libs=$(flow_libs "$top")
  lefs=$(flow_lefs "$top")
  [ -n "${TIMING_THREADS:-}" ] && threads=(-threads "$TIMING_THREADS")
  GBF_LIBS=$libs GBF_LEFS=$lefs GBF_NETLIST=$netlist GBF_TOP=$top GBF_SDC=$root/syn/constraint.sdc \
    timeout -k 60 "$limit" openroad -no_init -no_splash "${threads[@]}" -exit "$script" >"$report" 2>&1
  status=$?
  timing_status=$status
  if [ $status -eq 124 ] || [ $status -eq 137 ]; then
    return 2
  fi

  # Read the figures back from the report
  timing_cells=
  timing_macros=
  read -r timing_cells timing_macros < <(sed -n 's/^== cells \([0-9]*\) macros \([0-9]*\)$/\1 \2/p' "$report")
  timing_area=$(sed -n 's/^== area \([0-9.]*\)$/\1/p' "$report")
  timing_unconstrained=$(sed -n 's/^== ports without delay \([0-9]*\)$/\1/p' "$report")
  timing_path=$(sed -n 's/^== worst path //p' "$report")
  timing_wns=$(awk '/^== report_worst_slack/ { getline; print $NF }' "$report")
  timing_tns=$(awk '/^== report_tns/ { getline; print $NF }' "$report")
  timing_crossings=$(sed -n 's/^== crossings //p' "$report")
  timing_crossing=$(sed -n 's/^== worst crossing path //p' "$report")
  if [ -z "$timing_cells" ] || ! [[ $timing_wns =~ ^-?[0-9.]+$ ]] || ! [[ $timing_tns =~ ^-?[0-9.]+$ ]]; then
    return 1
  fi
  return 0
}

# Tell whether a report is short of a figure or shows an OpenROAD error, an
# unclocked register or an unconstrained endpoint
timing_incomplete() {
  [ "$timing_status" -ne 0 ] || [ -z "$timing_area" ] || [ -z "$timing_unconstrained" ] ||
    [ -z "$timing_path" ] || grep -q -E '^(Error|Warning: .*(unclocked|unconstrained|no clock))' "$1"
}

# Tell whether a slack in ps is negative
slack_negative() {
  awk -v slack="$1" 'BEGIN { exit !(slack < 0) }'
}

# Print why the crossings of a timing report fail, or nothing when they
# pass or the design has one clock
crossing_problem() {
  local endpoints unbounded slack
  if [ "$timing_crossings" = "none, one clock" ]; then
    return
  fi
  if ! [[ $timing_crossings =~ ^endpoints\ ([0-9]+)\ unbounded\ ([0-9]+)$ ]]; then
    echo "no single crossing count (== crossings) in the report"
    return
  fi
  endpoints=${BASH_REMATCH[1]}
  unbounded=${BASH_REMATCH[2]}
  slack=${timing_crossing##* }
  if [ "$endpoints" -eq 0 ]; then
    echo "no path between the clocks is timed"
  elif [ "$unbounded" -ne 0 ]; then
    echo "$unbounded of $endpoints crossing endpoints are not timed against the crossing bound"
  elif [ -z "$timing_crossing" ] || [ "$(wc -l <<<"$timing_crossing")" -ne 1 ] || ! [[ $slack =~ ^-?[0-9.]+$ ]]; then
    echo "no single worst crossing path (== worst crossing path) in the report"
  elif slack_negative "$slack"; then
    echo "crossing slack $slack ps, $timing_crossing"
  fi
}
