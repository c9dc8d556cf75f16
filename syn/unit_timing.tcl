# Setup timing of one synthesized unit

# Read the design at the slow corner
suppress_msg 1212
foreach lib $::env(GBF_LIBS) {
  read_liberty $lib
}
read_verilog $::env(GBF_NETLIST)
link_design $::env(GBF_TOP)
read_sdc $::env(GBF_SDC)

# Time data pins only. Resets are not buffered until placement, so their
# recovery checks mean nothing yet.
set sta_recovery_removal_checks_enabled 0

# Check the constraints
puts "== check_setup"
check_setup -verbose

# Report setup timing
puts "== report_checks"
report_checks -path_delay max -group_path_count 3 -fields {fanout capacitance slew} -digits 1
puts "== worst register to register path"
report_checks -path_delay max -from [all_registers] -to [all_registers] -fields {fanout capacitance slew} -digits 1
puts "== report_worst_slack"
report_worst_slack -max -digits 1
puts "== report_tns"
report_tns -max -digits 1

# Count the cells
set macros 0
foreach cell [get_cells *] {
  if {[string match fake* [get_property $cell ref_name]]} {
    incr macros
  }
}
puts "== cells [llength [get_cells *]] macros $macros"
