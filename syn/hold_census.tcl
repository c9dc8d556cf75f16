# Hold census of a synthesized unit

# Take the thresholds in ps, where none leaves a group out
set thresholds [dict create input 70 macro 70 output 70]
foreach {group variable} {input GBF_HOLD_INPUT macro GBF_HOLD_MACRO output GBF_HOLD_OUTPUT} {
  if {[info exists ::env($variable)]} {
    set value $::env($variable)
    if {$value ne "none" && ![string is double -strict $value]} {
      puts "Error: $variable must be a number of ps or none"
      exit 1
    }
    dict set thresholds $group $value
  }
}
set sdc_file [file join [file dirname [file normalize [info script]]] constraint.sdc]
if {[info exists ::env(GBF_SDC)]} {
  set sdc_file $::env(GBF_SDC)
}

# One buffer fixed about 18 ps of this shortfall in the layouts of gbf_hlth
# and gbf_cmp, and the flow stops its repair at 20% of the instances, which
# end up about 1.15 times the synthesized cells.
set ps_per_buffer 18.0
set instance_growth 1.15

# Check the design settings
foreach variable {GBF_LIBS GBF_NETLIST GBF_TOP} {
  if {![info exists ::env($variable)] || $::env($variable) eq ""} {
    puts "Error: $variable is not set"
    exit 1
  }
}

# Read the netlist at the fast corner
suppress_msg 1212
foreach lib $::env(GBF_LIBS) {
  read_liberty $lib
}
read_verilog $::env(GBF_NETLIST)
link_design $::env(GBF_TOP)
read_sdc $sdc_file
puts "== unit $::env(GBF_TOP) thresholds $thresholds"

# Leave out recovery and removal, because the resets are not buffered yet
set sta_recovery_removal_checks_enabled 0

# Count the cells and collect the macro input pins
set cells [get_cells *]
set macros [get_cells -quiet -filter "ref_name =~ fake*" *]
set macro_pins {}
if {[llength $macros] > 0} {
  set macro_pins [get_pins -of_objects $macros -filter "direction == input"]
}
puts "== cells [llength $cells] macros [llength $macros] macro input pins [llength $macro_pins]"

# Keep the worst path of each endpoint and the largest shortfall of each
# startpoint
proc census {group paths threshold} {
  global shortfall
  set endpoints [dict create]
  set startpoints [dict create]
  foreach path $paths {
    set slack [get_property $path slack]
    set endpoint [get_full_name [get_property $path endpoint]]
    set startpoint [get_full_name [get_property $path startpoint]]
    if {![dict exists $endpoints $endpoint] || $slack < [dict get $endpoints $endpoint]} {
      dict set endpoints $endpoint $slack
    }
    set short [expr {$threshold - $slack}]
    if {![dict exists $startpoints $startpoint] || $short > [dict get $startpoints $startpoint]} {
      dict set startpoints $startpoint $short
    }
    if {![dict exists $shortfall $startpoint] || $short > [dict get $shortfall $startpoint]} {
      dict set shortfall $startpoint $short
    }
  }
  set total 0.0
  dict for {startpoint short} $startpoints {
    set total [expr {$total + $short}]
  }
  puts "== $group endpoints [dict size $endpoints] startpoints [dict size $startpoints]\
    shortfall [format %.1f [expr {$total / 1000.0}]] ns"
}
set shortfall [dict create]

# List the short paths of each group
foreach group {input macro output} {
  set threshold [dict get $thresholds $group]
  if {$threshold eq "none"} {
    puts "== $group left out"
    continue
  }
  set arguments [list -path_delay min -slack_max $threshold \
    -endpoint_path_count 1 -group_path_count 1000000]
  switch $group {
    input {
      lappend arguments -from [all_inputs -no_clocks]
    }
    macro {
      lappend arguments -from [all_registers] -to $macro_pins
    }
    output {
      lappend arguments -from [all_registers] -to [all_outputs]
    }
  }
  if {$group eq "macro" && [llength $macro_pins] == 0} {
    puts "== macro endpoints 0 startpoints 0 shortfall 0.0 ns"
    continue
  }
  puts "finding $group hold paths under $threshold ps"
  census $group [find_timing_paths {*}$arguments] $threshold
}

# Sum the shortfall and estimate the buffers
set total 0.0
dict for {startpoint short} $shortfall {
  set total [expr {$total + $short}]
}
set buffers [expr {round($total / $ps_per_buffer)}]
set share [expr {100.0 * $buffers / ($instance_growth * [llength $cells])}]
puts "== shortfall [format %.1f [expr {$total / 1000.0}]] ns"
puts "== buffers $buffers of the instances [format %.1f $share]%"
puts "== end of census"
