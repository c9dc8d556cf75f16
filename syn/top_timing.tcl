# Setup timing of the whole top level

# Time the netlist as a unit
source [file join [file dirname [info script]] unit_timing.tcl]

# Name the unit instance that holds a pin. Yosys flattens the hierarchy
# into instance names joined by dots, so the unit is the first part. A
# register that Yosys left without its name belongs to no unit.
proc unit_of {pin} {
  set name [get_full_name $pin]
  if {[regexp {^\\?([^./\\]+)[.\\]} $name -> unit]} {
    return $unit
  }
  return ""
}

# Sort the launch and capture pins by unit. The macros carry their own
# setup checks, so their clock and data pins count as registers too.
set launch [dict create]
set capture [dict create]
set outside {}
proc sort_pin {kind pin} {
  upvar $kind pins
  set unit [unit_of $pin]
  if {$unit eq ""} {
    lappend ::outside [get_full_name [$pin instance]]
  } else {
    dict lappend pins $unit $pin
  }
}
foreach pin [all_registers -clock_pins] {
  sort_pin launch $pin
}
foreach pin [all_registers -data_pins] {
  sort_pin capture $pin
}
foreach cell [get_cells -quiet -filter "ref_name =~ fake*" *] {
  foreach pin [get_pins -of_objects $cell] {
    if {[get_property $pin is_register_clock]} {
      sort_pin launch $pin
    } elseif {[get_property $pin direction] eq "input"} {
      sort_pin capture $pin
    }
  }
}
set units [lsort -unique [concat [dict keys $launch] [dict keys $capture]]]
puts "== units [join $units { }]"
set outside [lsort -unique $outside]
puts "== registers outside the units [llength $outside] [join [lrange $outside 0 9] { }]"

# Find the worst path that leaves each unit for another one. A path object
# lives only until the next search, so keep the pins at its ends.
set worst_slack ""
foreach unit [dict keys $launch] {
  set targets {}
  dict for {other pins} $capture {
    if {$other ne $unit} {
      lappend targets {*}$pins
    }
  }
  if {[llength $targets] == 0} {
    continue
  }
  set path [lindex [find_timing_paths -path_delay max -from [dict get $launch $unit] -to $targets \
    -group_path_count 1 -sort_by_slack] 0]
  if {$path eq ""} {
    puts "== unit $unit drives no other unit"
    continue
  }
  set slack [expr {[$path slack] * 1e12}]
  set end [$path pin]
  set pins [lreverse [[$path path] pins]]
  set start [lindex $pins 0]
  if {[llength $pins] > 2 && [get_property [lindex $pins 1] is_register_clock]} {
    set start [lindex $pins 1]
  }
  puts "== unit $unit to [unit_of $end] slack [format %.1f $slack] from [get_full_name $start]\
    to [get_full_name $end]"
  if {$worst_slack eq "" || $slack < $worst_slack} {
    set worst_slack $slack
    set worst_start $start
    set worst_end $end
  }
}

# Report the worst path between two units
if {$worst_slack eq ""} {
  puts "== no path between units"
} else {
  puts "== worst unit path from [get_full_name $worst_start] ([unit_of $worst_start]) to\
    [get_full_name $worst_end] ([unit_of $worst_end]) slack [format %.1f $worst_slack]"
  report_checks -path_delay max -from $worst_start -to $worst_end -fields {fanout capacitance slew} -digits 1
}

# Mark the end, so that a report cut short fails
puts "== end of report"
