# Setup timing of one synthesized unit

# Read the design at the slow corner
suppress_msg 1212
set repair [expr {[info exists ::env(GBF_LEFS)] && $::env(GBF_LEFS) ne ""}]
if {$repair} {
  foreach lef $::env(GBF_LEFS) {
    read_lef $lef
  }
}
foreach lib $::env(GBF_LIBS) {
  read_liberty $lib
}
read_verilog $::env(GBF_NETLIST)
link_design $::env(GBF_TOP)
read_sdc $::env(GBF_SDC)

# Time data pins only. Resets are not buffered until placement, so their
# recovery checks mean nothing yet.
set sta_recovery_removal_checks_enabled 0

# Buffer and size the nets in OpenROAD before timing. Yosys leaves every net
# on one driver, such as a reset synchronizer merged across ports or the
# write mask bit shared by all window macros of a port, and without
# placement only the gain-based mode of repair_design inserts buffers.
if {$repair} {
  puts "== worst slack before repair [format %.1f [expr {[sta::worst_slack_cmd max] * 1e12}]]"
  repair_design -pre_placement
}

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

# Count the cells and sum their area
set macros 0
set area 0.0
set cell_area [dict create]
foreach cell [get_cells *] {
  set ref [get_property $cell ref_name]
  if {![dict exists $cell_area $ref]} {
    dict set cell_area $ref [get_property [$cell liberty_cell] area]
  }
  set area [expr {$area + [dict get $cell_area $ref]}]
  if {[string match fake* $ref]} {
    incr macros
  }
}
puts "== cells [llength [get_cells *]] macros $macros"
puts "== area [format %.1f $area]"

# Count the ports without a delay, from the constraints as written back
set sdc_file [file join $::env(TMPDIR) "gbf_timing_[pid].sdc"]
write_sdc -no_timestamp $sdc_file
set channel [open $sdc_file r]
set constrained [dict create]
foreach line [split [read $channel] "\n"] {
  if {[regexp {^set_(input|output)_delay .*\[get_ports \{(.*)\}\]} $line -> kind ports]} {
    foreach port $ports {
      dict set constrained $port 1
    }
  }
}
close $channel
file delete $sdc_file
set missing 0
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  if {![dict exists $constrained [get_full_name $port]]} {
    puts "no delay on port [get_full_name $port]"
    incr missing
  }
}
puts "== ports without delay $missing"

# Describe the worst setup path. The path lists its pins from the endpoint
# back, and a register launch starts at the clock port and the clock pin.
set worst [lindex [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack] 0]
set pins [lreverse [[$worst path] pins]]
set first 0
if {[llength $pins] > 2 && [get_property [lindex $pins 1] is_register_clock]} {
  set first 2
}
set levels 0
foreach pin [lrange $pins [expr {$first + 1}] end] {
  if {![$pin is_top_level_port] && [$pin is_driver]} {
    incr levels
  }
}
set start [get_full_name [lindex $pins [expr {$first == 0 ? 0 : 1}]]]
set slack [format %.1f [expr {[$worst slack] * 1e12}]]
puts "== worst path from $start to [get_full_name [$worst pin]] slack $slack levels $levels"

# Describe the worst path between the two clocks. Each endpoint of the other
# clock must be timed against the crossing bound of constraint.sdc, not
# against the clock edges or not at all.
if {[llength [get_clocks -quiet {clk lnk_clk}]] == 2} {
  set endpoints 0
  set unbounded 0
  set crossing ""
  foreach {from to} {clk lnk_clk lnk_clk clk} {
    set paths [find_timing_paths -path_delay max -from [get_clocks $from] -to [get_clocks $to] \
      -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
    foreach path $paths {
      if {![$path is_path_delay]} {
        incr unbounded
      }
    }
    incr endpoints [llength $paths]
    if {[llength $paths] > 0} {
      set path [lindex $paths 0]
      set slack [expr {[$path slack] * 1e12}]
      puts [format "== crossing %s to %s endpoints %d slack %.1f at %s" $from $to [llength $paths] $slack \
        [get_full_name [$path pin]]]
      if {$crossing eq "" || $slack < [lindex $crossing 0]} {
        set crossing [list $slack $from $to [get_full_name [$path pin]]]
      }
    }
  }
  puts "== crossings endpoints $endpoints unbounded $unbounded"
  if {$crossing ne ""} {
    lassign $crossing slack from to end
    puts [format "== worst crossing path from %s to %s at %s slack %.1f" $from $to $end $slack]
    report_checks -path_delay max -from [get_clocks $from] -to [get_pins $end] -fields {fanout capacitance slew} -digits 1
  }
} else {
  puts "== crossings none, one clock"
}
