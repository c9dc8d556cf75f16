# Layout checks of one unit

set top $::env(GBF_TOP)
set results $::env(GBF_RESULTS)
set reports $::env(GBF_REPORTS)
set logs $::env(GBF_LOGS)
set failures {}

proc fail {message} {
  global failures
  puts "FAIL $message"
  lappend failures $message
}

# Read a whole file, or fail when it is missing
proc slurp {path} {
  if {![file readable $path]} {
    fail "missing report $path"
    return ""
  }
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

# Check every file of the flow
foreach path [list $logs/5_2_route.log $reports/5_route_drc.rpt $logs/6_report.log \
    $results/6_final.odb $results/6_final.spef $results/6_final.sdc] {
  if {![file readable $path]} {
    fail "missing report $path"
  }
}
if {[llength $failures] > 0} {
  exit 1
}

# Take the violation count of the last router iteration
set drc ""
foreach line [split [slurp $logs/5_2_route.log] "\n"] {
  if {[regexp {Number of violations = } $line]} {
    if {![regexp {Number of violations = ([0-9]+)\.?\s*$} $line -> drc]} {
      fail "cannot parse router line: $line"
    }
  }
}
if {$drc eq ""} {
  fail "no violation count in 5_2_route.log"
  set drc -
} elseif {$drc != 0} {
  fail "detailed router left $drc DRC violations"
}

# Count the violations in the router report as well
set listed [regexp -all -line {^\s*violation type:} [slurp $reports/5_route_drc.rpt]]
if {$listed != 0} {
  fail "5_route_drc.rpt lists $listed violations"
}
foreach line [split [slurp $reports/5_route_drc.rpt] "\n"] {
  if {[regexp {violation type:\s*(.*)$} $line -> type]} {
    puts "drc $type"
  }
}

# Take the area and utilization of the final report
set area ""
foreach line [split [slurp $logs/6_report.log] "\n"] {
  if {[regexp {^Design area} $line]} {
    if {![regexp {^Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization\.?\s*$} $line -> area utilization]} {
      fail "cannot parse area line: $line"
    }
  }
}
if {$area eq ""} {
  fail "no design area in 6_report.log"
  set area -
  set utilization -
}

# Read the routed design at both corners
suppress_msg 1212 1111 1140
define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(GBF_${corner}_LIBS) {
    read_liberty -corner $corner $lib
  }
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]
foreach corner {WC BC} {
  read_spef -corner $corner $results/6_final.spef
}

# Count cells, macros and nets without wires
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[$master isFiller] || $type eq "CORE_WELLTAP" || [string match ENDCAP* $type]} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
}
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    if {$unrouted < 10} {
      puts "unrouted [$net getName]"
    }
    incr unrouted
  }
}
if {$unrouted != 0} {
  fail "$unrouted nets are not routed"
}

# Check that every port has a minimum and a maximum delay
set sdc_file [file join [expr {[info exists ::env(TMPDIR)] ? $::env(TMPDIR) : "/tmp"}] "gbf_pnr_[pid].sdc"]
write_sdc -no_timestamp $sdc_file
set delays [dict create]
foreach line [split [slurp $sdc_file] "\n"] {
  if {[regexp {^set_(input|output)_delay .*\[get_ports \{(.*)\}\]} $line -> kind ports]} {
    foreach bound {min max} {
      if {[regexp -- "-$bound\\M" $line] || ![regexp -- {-(min|max)\M} $line]} {
        foreach port $ports {
          dict set delays "$port $bound" 1
        }
      }
    }
  }
}
file delete $sdc_file
set missing 0
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  foreach bound {min max} {
    if {![dict exists $delays "[get_full_name $port] $bound"]} {
      puts "no $bound delay on port [get_full_name $port]"
      incr missing
    }
  }
}
if {$missing != 0} {
  fail "$missing port delays are missing"
}

# Time setup and hold at each corner
set slacks {}
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    puts "== $corner $check"
    report_checks -scenes $corner -path_delay $delay -group_path_count 1 -digits 1 -fields {fanout slew}
    set paths [find_timing_paths -scenes $corner -path_delay $delay -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      fail "no $check path at $corner"
      lappend slacks -
      continue
    }
    set slack [format %.1f [expr {[[lindex $paths 0] slack] * 1e12}]]
    if {$slack < 0} {
      fail "$check slack $slack ps at $corner"
    }
    lappend slacks $slack
  }
}

puts [format "== summary %s cells %s macros %s area %s utilization %s wc %s %s bc %s %s drc %s unrouted %s" \
  $top $cells $macros $area $utilization {*}$slacks $drc $unrouted]
if {[llength $failures] > 0} {
  puts "FAIL $top: [llength $failures] checks failed"
  exit 1
}
puts "PASS $top"
